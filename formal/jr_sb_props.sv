// Answers of jr_sb against a reference board kept from the inputs
module jr_sb_props #(
    parameter  int DIM   = 4,
    localparam int POS_W = $clog2(DIM),
    localparam int LIM_W = POS_W + 1,
    localparam int CNT_W = 2 * POS_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LIM_W-1:0] i_limit_x,
    input logic [LIM_W-1:0] i_limit_y,
    input logic             i_clear,

    input logic [POS_W-1:0] i_chk_x,
    input logic [POS_W-1:0] i_chk_y,
    input logic [      2:0] i_chk_log2n,

    input logic             i_issue,
    input logic [POS_W-1:0] i_issue_x,
    input logic [POS_W-1:0] i_issue_y,
    input logic [      2:0] i_issue_log2n,

    input logic             i_done,
    input logic [POS_W-1:0] i_done_x,
    input logic [POS_W-1:0] i_done_y
);

  logic ready;
  logic busy;

  jr_sb #(
      .DIM(DIM)
  ) u_sb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_limit_x    (i_limit_x),
      .i_limit_y    (i_limit_y),
      .i_clear      (i_clear),
      .i_chk_x      (i_chk_x),
      .i_chk_y      (i_chk_y),
      .i_chk_log2n  (i_chk_log2n),
      .o_ready      (ready),
      .i_issue      (i_issue),
      .i_issue_x    (i_issue_x),
      .i_issue_y    (i_issue_y),
      .i_issue_log2n(i_issue_log2n),
      .i_done       (i_done),
      .i_done_x     (i_done_x),
      .i_done_y     (i_done_y),
      .o_busy       (busy)
  );

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Block a comes before block b in z-scan when, at the coarsest level where
  // their quadrants differ, a sits in the earlier quadrant
  function automatic logic z_before(input int ax, input int ay, input int bx, input int by);
    for (int level = POS_W - 1; level >= 0; level--) begin
      if (((ax >> level) & 1) != ((bx >> level) & 1) || ((ay >> level) & 1) != ((by >> level) & 1)) begin
        return (((ay >> level) & 1) * 2 + ((ax >> level) & 1)) < (((by >> level) & 1) * 2 + ((bx >> level) & 1));
      end
    end
    return 1'b0;
  endfunction

  // Whether the prediction of a TU reads block (c, r) inside the CTU
  function automatic logic reads(input int x, input int y, input int n, input int c, input int r,
                                 input int lim_x, input int lim_y);
    logic left;
    logic top;
    logic below_left;
    logic above_right;
    left = (x > 0) && (c == x - 1) && (r >= y - 1) && (r < y + n);
    top = (y > 0) && (r == y - 1) && (c >= x) && (c < x + n);
    below_left = (x > 0) && (c == x - 1) && (r >= y + n) && (r < y + 2 * n) &&
        (y + n < DIM) && z_before(x - 1, y + n, x, y);
    above_right = (y > 0) && (r == y - 1) && (c >= x + n) && (c < x + 2 * n) &&
        (x + n < DIM) && z_before(x + n, y - 1, x, y);
    return (left || top || below_left || above_right) && (c < lim_x) && (r < lim_y);
  endfunction

  // Legal TU: square, aligned to its size and inside the CTU
  function automatic logic legal_tu(input int x, input int y, input int log2n);
    int n;
    n = 1 << log2n;
    return (log2n <= POS_W) && (x % n == 0) && (y % n == 0) && (x + n <= DIM) && (y + n <= DIM);
  endfunction

  // Reference board
  logic [  DIM-1:0][DIM-1:0] ref_issued_r;
  logic [  DIM-1:0][DIM-1:0] ref_done_r;
  logic [  DIM-1:0][DIM-1:0] issue_area;
  logic [CNT_W-1:0]          ref_open;
  logic                      ref_ready;
  logic                      issue_reads_done;
  logic                      issue_area_free;

  always_comb begin
    ref_open = '0;
    ref_ready = 1'b1;
    issue_reads_done = 1'b1;
    issue_area = '0;
    for (int r = 0; r < DIM; r++) begin
      for (int c = 0; c < DIM; c++) begin
        ref_open += CNT_W'(ref_issued_r[r][c] && !ref_done_r[r][c]);
        if (reads(
                int'(i_chk_x),
                int'(i_chk_y),
                1 << i_chk_log2n,
                c,
                r,
                int'(i_limit_x),
                int'(i_limit_y)
            ) && !ref_done_r[r][c]) begin
          ref_ready = 1'b0;
        end
        if (reads(
                int'(i_issue_x),
                int'(i_issue_y),
                1 << i_issue_log2n,
                c,
                r,
                int'(i_limit_x),
                int'(i_limit_y)
            ) && !ref_done_r[r][c]) begin
          issue_reads_done = 1'b0;
        end
        issue_area[r][c] = (c >= int'(i_issue_x)) && (c < int'(i_issue_x) + (1 << i_issue_log2n)) &&
            (r >= int'(i_issue_y)) && (r < int'(i_issue_y) + (1 << i_issue_log2n));
      end
    end
    issue_area_free = ((issue_area & ref_issued_r) == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ref_issued_r <= '0;
      ref_done_r   <= '0;
    end else begin
      if (i_issue) begin
        ref_issued_r <= ref_issued_r | issue_area;
      end
      if (i_done) begin
        ref_done_r[i_done_y][i_done_x] <= 1'b1;
      end
    end
  end

  // Caller rules
  // A TU is issued once between clears, only after a ready answer for that
  // same TU, and each of its blocks is reported done once. Clears come only
  // while the board is idle, and the picture limits change only with a clear.
  logic [LIM_W-1:0] limit_x_r;
  logic [LIM_W-1:0] limit_y_r;

  always_ff @(posedge i_clk) begin
    limit_x_r <= i_limit_x;
    limit_y_r <= i_limit_y;
  end

  always_comb begin
    assume (i_limit_x >= LIM_W'(1) && i_limit_x <= LIM_W'(DIM));
    assume (i_limit_y >= LIM_W'(1) && i_limit_y <= LIM_W'(DIM));
    if (!first_r && !i_clear) begin
      assume (i_limit_x == limit_x_r && i_limit_y == limit_y_r);
    end
    assume (legal_tu(int'(i_chk_x), int'(i_chk_y), int'(i_chk_log2n)));
    if (i_issue) begin
      assume (legal_tu(int'(i_issue_x), int'(i_issue_y), int'(i_issue_log2n)));
      assume (i_chk_x == i_issue_x && i_chk_y == i_issue_y && i_chk_log2n == i_issue_log2n);
      assume (ready);
      assume (issue_area_free);
    end
    if (i_done) begin
      assume (ref_issued_r[i_done_y][i_done_x] && !ref_done_r[i_done_y][i_done_x]);
    end
    if (i_clear) begin
      assume (!busy && !i_issue && !i_done);
    end
  end

  // Ready never lets a prediction read a block that is not reconstructed
  a_ready_safe :
  assert property (@(posedge i_clk) !i_rst_n || !ready || ref_ready);
  a_read_ready :
  assert property (@(posedge i_clk) !i_rst_n || !i_issue || issue_reads_done);

  // Busy while any issued block waits for reconstruction
  a_busy :
  assert property (@(posedge i_clk) !i_rst_n || busy == (ref_open != '0));

  // Board state
  a_board_done :
  assert property (@(posedge i_clk) !i_rst_n || u_sb.done_r == ref_done_r);
  a_board_issued :
  assert property (@(posedge i_clk) !i_rst_n || u_sb.issued_r == ref_issued_r);
  a_done_issued :
  assert property (@(posedge i_clk) !i_rst_n || (u_sb.done_r & ~u_sb.issued_r) == '0);
  a_pending_count :
  assert property (@(posedge i_clk) !i_rst_n || u_sb.pending_r == ref_open);
endmodule
