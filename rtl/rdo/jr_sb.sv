// Neighbour-availability scoreboard for one component of the CTU, at 4x4 granularity.
// A TU asks with its origin and size, and we answer ready when every 4x4 block its
// prediction reads inside the CTU (left column with below-left, top row with
// above-left and above-right, per the z-scan rule and the picture edge) is
// reconstructed. References outside the CTU come from committed CTUs and never wait.
module jr_sb #(
    parameter  int DIM   = 16,
    localparam int POS_W = $clog2(DIM),
    localparam int LIM_W = POS_W + 1,
    localparam int CNT_W = 2 * POS_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Blocks inside the picture
    input logic [LIM_W-1:0] i_limit_x,
    input logic [LIM_W-1:0] i_limit_y,
    input logic             i_clear,

    // Query, answered in the same cycle
    input  logic [POS_W-1:0] i_chk_x,
    input  logic [POS_W-1:0] i_chk_y,
    input  logic [      2:0] i_chk_log2n,
    output logic             o_ready,

    // Issue marks the TU area as in flight
    input logic             i_issue,
    input logic [POS_W-1:0] i_issue_x,
    input logic [POS_W-1:0] i_issue_y,
    input logic [      2:0] i_issue_log2n,

    // One reconstructed 4x4 block
    input logic             i_done,
    input logic [POS_W-1:0] i_done_x,
    input logic [POS_W-1:0] i_done_y,

    output logic o_busy
);

  logic [DIM-1:0][DIM-1:0] done_r;
  logic [DIM-1:0][DIM-1:0] issued_r;
  logic [CNT_W-1:0] pending_r;

  // Z-order of a block position
  function automatic logic [2*POS_W-1:0] zpos(input logic [POS_W-1:0] x, input logic [POS_W-1:0] y);
    logic [2*POS_W-1:0] z;
    for (int b = 0; b < POS_W; b++) begin
      z[2*b]   = x[b];
      z[2*b+1] = y[b];
    end
    return z;
  endfunction

  // Blocks a TU at (x, y) of 2^log2n blocks must see reconstructed
  function automatic logic [DIM-1:0][DIM-1:0] need_map(
      input logic [POS_W-1:0] x, input logic [POS_W-1:0] y, input logic [2:0] log2n,
      input logic [LIM_W-1:0] lim_x, input logic [LIM_W-1:0] lim_y);
    logic [DIM-1:0][DIM-1:0] need;
    int n;
    int xi;
    int yi;
    logic below_left;
    logic above_right;
    n = 1 << log2n;
    xi = int'(x);
    yi = int'(y);
    need = '0;
    below_left = (yi + n < DIM) && (xi > 0) && (zpos(POS_W'(xi - 1), POS_W'(yi + n)) < zpos(x, y));
    above_right = (xi + n < DIM) && (yi > 0) && (zpos(POS_W'(xi + n), POS_W'(yi - 1)) < zpos(x, y));
    for (int r = 0; r < DIM; r++) begin
      for (int c = 0; c < DIM; c++) begin
        if (c == xi - 1 && r >= yi - 1 && (r < yi + n || (below_left && r < yi + 2 * n))) begin
          need[r][c] = 1'b1;
        end
        if (r == yi - 1 && c >= xi && (c < xi + n || (above_right && c < xi + 2 * n))) begin
          need[r][c] = 1'b1;
        end
        if (c >= int'(lim_x) || r >= int'(lim_y)) begin
          need[r][c] = 1'b0;
        end
      end
    end
    return need;
  endfunction

  // Area of a TU
  function automatic logic [DIM-1:0][DIM-1:0] area_map(
      input logic [POS_W-1:0] x, input logic [POS_W-1:0] y, input logic [2:0] log2n);
    logic [DIM-1:0][DIM-1:0] area;
    area = '0;
    for (int r = 0; r < DIM; r++) begin
      for (int c = 0; c < DIM; c++) begin
        area[r][c] = (c >= int'(x)) && (c < int'(x) + (1 << log2n)) &&
            (r >= int'(y)) && (r < int'(y) + (1 << log2n));
      end
    end
    return area;
  endfunction

  // Ready check
  logic [DIM-1:0][DIM-1:0] chk_need;

  always_comb begin
    chk_need = need_map(i_chk_x, i_chk_y, i_chk_log2n, i_limit_x, i_limit_y);
    o_ready  = ((chk_need & ~done_r) == '0);
  end

  // State
  logic [DIM-1:0][DIM-1:0] issue_area;
  logic [CNT_W-1:0] issue_blocks;

  always_comb begin
    issue_area   = i_issue ? area_map(i_issue_x, i_issue_y, i_issue_log2n) : '0;
    issue_blocks = i_issue ? CNT_W'(1 << (2 * i_issue_log2n)) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r    <= '0;
      issued_r  <= '0;
      pending_r <= '0;
    end else if (i_clear) begin
      done_r    <= '0;
      issued_r  <= '0;
      pending_r <= '0;
    end else if (i_issue || i_done) begin
      issued_r <= issued_r | issue_area;
      if (i_done) begin
        done_r[i_done_y][i_done_x] <= 1'b1;
      end
      pending_r <= pending_r + issue_blocks - CNT_W'(i_done);
    end
  end

  assign o_busy = (pending_r != '0);

`ifndef SYNTHESIS
  // No prediction reads a neighbour before it is reconstructed
  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> ((need_map(
      i_issue_x, i_issue_y, i_issue_log2n, i_limit_x, i_limit_y
  ) & ~done_r) == '0))
  else $error("jr_sb: TU issued before its neighbours were reconstructed");

  // Each position is written once between clears, so no read sees an overwritten one
  a_issue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> ((area_map(
      i_issue_x, i_issue_y, i_issue_log2n
  ) & issued_r) == '0))
  else $error("jr_sb: TU area issued twice");
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> (issued_r[i_done_y][i_done_x] && !done_r[i_done_y][i_done_x]))
  else $error("jr_sb: block reconstructed twice or never issued");

  // A clear while blocks are in flight would let their readers see the next contents
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> (!o_busy && !i_issue && !i_done))
  else $error("jr_sb: clear with blocks in flight");

  // Invariants for a proof of the board alone: done blocks were issued, and the
  // pending count is exactly the blocks issued and not yet done
  logic [CNT_W-1:0] open_blocks;

  always_comb begin
    open_blocks = '0;
    for (int r = 0; r < DIM; r++) begin
      for (int c = 0; c < DIM; c++) open_blocks += CNT_W'(issued_r[r][c] && !done_r[r][c]);
    end
  end

  a_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_r & ~issued_r) == '0)
  else $error("jr_sb: done block that was never issued");
  a_pending_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r == open_blocks)
  else $error("jr_sb: pending count out of step with the board");

  a_issue_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> (int'(i_issue_x) + (1 << i_issue_log2n) <= DIM && int'(i_issue_y) + (1 << i_issue_log2n) <= DIM))
  else $error("jr_sb: TU outside the CTU");
`endif
endmodule
