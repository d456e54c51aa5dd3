// Neighbour buffers of the reconstruction: the edges of the current CTU's
// blocks, the committed left column, corner and top line. The top line sits in
// a single-port RAM of one word per CTU column (64 luma, 32 Cb and 32 Cr
// samples); the words above the current CTU and above its right neighbour are
// copied into flops at CTU start, so a TU's references are one edge-store read.
module jr_recon_nb
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_ctu_start,
    input logic [CTU_COORD_W-1:0] i_ctu_x,
    input logic                   i_commit,

    // Reconstructed blocks of the reconstruction pass
    input logic                       i_wr_en,
    input logic [ 1:0]                i_wr_comp,
    input logic [ 3:0]                i_wr_bx,
    input logic [ 3:0]                i_wr_by,
    input logic [15:0][BIT_DEPTH-1:0] i_wr_blk,

    // Reference read, NB_LAT cycles
    input  logic                               i_rd_en,
    input  logic [         1:0]                i_rd_comp,
    input  logic [         3:0]                i_rd_x4,
    input  logic [         3:0]                i_rd_y4,
    output logic [  REF_SIDE:0][BIT_DEPTH-1:0] o_top,
    output logic [REF_SIDE-1:0][BIT_DEPTH-1:0] o_left,

    output logic o_busy
);

  localparam int LINE_WORDS = MAX_PIC_WIDTH / CTB_SIZE;
  localparam int LINE_ADDR_W = $clog2(LINE_WORDS);
  localparam int LINE_W = EDGE_SAMPLES * BIT_DEPTH;

  typedef logic [EDGE_SAMPLES-1:0][BIT_DEPTH-1:0] edge_t;

  logic [REF_SIDE:0][BIT_DEPTH-1:0] store_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] store_left;

  edge_t pending_bottom_r;
  edge_t pending_right_r;
  edge_t left_col_r;
  logic [2:0][BIT_DEPTH-1:0] corner_r;
  edge_t line_cur_r;
  edge_t line_next_r;

  logic [CTU_COORD_W-1:0] ctu_x_r;
  logic load_next_r;
  logic write_pending_r;
  logic [LINE_ADDR_W-1:0] write_addr_r;
  logic line_write;
  logic line_bypass;
  logic bypass_r;
  edge_t line_word;
  logic line_en;
  logic line_we;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [LINE_W-1:0] line_q;
  logic got_cur_r;
  logic got_next_r;

  logic rd_valid_r;
  logic [1:0] rd_comp_r;
  logic [3:0] rd_x4_r;
  logic [3:0] rd_y4_r;

  function automatic int comp_base(input logic [1:0] comp);
    return (comp == COMP_Y) ? 0 : ((comp == COMP_CB) ? 64 : 96);
  endfunction

  // Edges of the blocks inside the CTU
  jr_pred_edge_store #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_edges (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (i_wr_en),
      .i_wr_comp(i_wr_comp),
      .i_wr_bx  (i_wr_bx),
      .i_wr_by  (i_wr_by),
      .i_wr_blk (i_wr_blk),
      .i_rd_en  (i_rd_en),
      .i_rd_comp(i_rd_comp),
      .i_rd_bx  (i_rd_x4),
      .i_rd_by  (i_rd_y4),
      .o_top    (store_top),
      .o_left   (store_left)
  );

  // Bottom row and right column of the CTU, committed later
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      logic [3:0] last;
      int base;
      last = (i_wr_comp == COMP_Y) ? 4'd15 : 4'd7;
      base = comp_base(i_wr_comp);
      if (i_wr_by == last) begin
        for (int c = 0; c < 4; c++) begin
          pending_bottom_r[base+int'(i_wr_bx)*4+c] <= i_wr_blk[12+c];
        end
      end
      if (i_wr_bx == last) begin
        for (int r = 0; r < 4; r++) begin
          pending_right_r[base+int'(i_wr_by)*4+r] <= i_wr_blk[r*4+3];
        end
      end
    end
  end

  // Commit: left column and corner for the next CTU
  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      left_col_r  <= pending_right_r;
      corner_r[0] <= line_cur_r[63];
      corner_r[1] <= line_cur_r[95];
      corner_r[2] <= line_cur_r[127];
    end
  end

  // Top-line RAM. The word above a new CTU is read in the cycle of its CTU
  // start and the word above its right neighbour in the next one; the commit
  // write waits behind these reads. A read of the word still waiting to be
  // written takes the pending row instead, which covers pictures one or two
  // CTUs wide.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_x_r <= '0;
      load_next_r <= 1'b0;
      write_pending_r <= 1'b0;
      write_addr_r <= '0;
      got_cur_r <= 1'b0;
      got_next_r <= 1'b0;
      bypass_r <= 1'b0;
    end else begin
      if (i_ctu_start) begin
        ctu_x_r <= i_ctu_x;
      end
      load_next_r <= i_ctu_start && (int'(i_ctu_x) + 1 < LINE_WORDS);
      if (i_commit) begin
        write_pending_r <= 1'b1;
        write_addr_r <= LINE_ADDR_W'(ctu_x_r);
      end else if (line_write) begin
        write_pending_r <= 1'b0;
      end
      got_cur_r  <= i_ctu_start;
      got_next_r <= load_next_r;
      bypass_r   <= line_bypass;
    end
  end

  always_comb begin
    line_write = write_pending_r && !i_ctu_start && !load_next_r;
    line_en = i_ctu_start || load_next_r || line_write;
    line_we = line_write;
    if (i_ctu_start) begin
      line_addr = LINE_ADDR_W'(i_ctu_x);
    end else if (load_next_r) begin
      line_addr = LINE_ADDR_W'(ctu_x_r + 1'b1);
    end else begin
      line_addr = write_addr_r;
    end
    line_bypass = (i_ctu_start || load_next_r) &&
        ((i_commit && line_addr == LINE_ADDR_W'(ctu_x_r)) ||
         (write_pending_r && line_addr == write_addr_r));
  end

  jr_ram_sp #(
      .DEPTH(LINE_WORDS),
      .WIDTH(LINE_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_en   (line_en),
      .i_we   (line_we),
      .i_addr (line_addr),
      .i_wdata(pending_bottom_r),
      .o_rdata(line_q)
  );

  assign line_word = bypass_r ? pending_bottom_r : edge_t'(line_q);

  always_ff @(posedge i_clk) begin
    if (got_cur_r) begin
      line_cur_r <= line_word;
    end
    if (got_next_r) begin
      line_next_r <= line_word;
    end
  end

  assign o_busy = load_next_r || got_cur_r || got_next_r || write_pending_r;

  // Reference read: edge store inside the CTU, committed data outside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_comp_r <= '0;
      rd_x4_r <= '0;
      rd_y4_r <= '0;
    end else begin
      rd_valid_r <= i_rd_en;
      if (i_rd_en) begin
        rd_comp_r <= i_rd_comp;
        rd_x4_r   <= i_rd_x4;
        rd_y4_r   <= i_rd_y4;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] comp;
    int base;
    int width;
    int x0;
    int y0;
    comp = rd_comp_r;
    base = comp_base(comp);
    width = (comp == COMP_Y) ? 64 : 32;
    x0 = int'(rd_x4_r) * 4;
    y0 = int'(rd_y4_r) * 4;
    if (rd_valid_r) begin
      if (rd_y4_r != '0) begin
        o_top <= store_top;
        if (rd_x4_r == '0) begin
          o_top[0] <= left_col_r[base+y0-1];
        end
      end else begin
        o_top[0] <= (rd_x4_r == '0) ? corner_r[comp] : line_cur_r[base+x0-1];
        for (int i = 0; i < REF_SIDE; i++) begin
          if (x0 + i < width) begin
            o_top[i+1] <= line_cur_r[base+x0+i];
          end else if (x0 + i < 2 * width) begin
            o_top[i+1] <= line_next_r[base+x0+i-width];
          end else begin
            o_top[i+1] <= '0;
          end
        end
      end
      if (rd_x4_r != '0) begin
        o_left <= store_left;
      end else begin
        for (int j = 0; j < REF_SIDE; j++) begin
          o_left[j] <= (y0 + j < width) ? left_col_r[base+y0+j] : '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_commit_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !i_wr_en);

  a_read_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && (rd_y4_r == '0) |-> !load_next_r && !got_cur_r && !got_next_r);
`endif

endmodule
