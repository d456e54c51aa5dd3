// Range and outstanding-bit bounds of jr_cabac_bac under any legal op stream
module jr_cabac_bac_props
  import jr_pkg::*;
  import jr_cabac_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input jr_bin_op_t  i_op,
    input jr_ctx_set_t i_init_ctx,
    input logic        i_tok_ready
);

  // Bits of one segment: the per-CTU limit of a 64x64 CTU times 4,096 CTUs
  localparam logic [31:0] SEG_BITS_MAX = 32'd102400 * 32'd4096;
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_MAX = {OUTSTANDING_W{1'b1}} - OUTSTANDING_W'(LIT_W);

  logic                          ready;
  jr_ctx_set_t                   ctx;
  logic                          ctu_done;
  logic        [           31:0] ctu_bits;
  logic        [           23:0] ctu_bins;
  logic        [FRAME_TAG_W-1:0] ctu_tag;
  logic        [ CTU_ADDR_W-1:0] ctu_addr;
  logic                          tok_valid;
  jr_tok_t                       tok;
  logic                          empty;

  jr_cabac_bac #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_bac (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .o_ready    (ready),
      .i_op       (i_op),
      .i_init_ctx (i_init_ctx),
      .o_ctx      (ctx),
      .o_ctu_done (ctu_done),
      .o_ctu_bits (ctu_bits),
      .o_ctu_bins (ctu_bins),
      .o_ctu_tag  (ctu_tag),
      .o_ctu_addr (ctu_addr),
      .o_tok_valid(tok_valid),
      .i_tok_ready(i_tok_ready),
      .o_tok      (tok),
      .o_empty    (empty)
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

  // Legal ops
  always_comb begin
    assume (i_op.op inside {OP_BINS, OP_TERM, OP_SEG_START, OP_SEG_END, OP_FRAME_END});
    assume (i_op.byp_count <= BYPASS_CNT_W'(BYPASS_MAX));
    assume (i_op.ctx < CTX_IDX_W'(NUM_CTX));
  end

  // Bits coded since the last flush
  // Counted where stage E takes them. A legal segment stays within SEG_BITS_MAX,
  // which bounds the outstanding run below its counter width.
  logic [31:0] seg_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_bits_r <= '0;
    end else if (u_bac.e_valid_r) begin
      seg_bits_r <= u_bac.e_flush_r ? '0 : seg_bits_r + 32'(u_bac.e_shift_r);
    end
  end

  always_comb begin
    assume (seg_bits_r <= SEG_BITS_MAX);
  end

  // Range after every renormalisation
  a_range_bounds :
  assert property (@(posedge i_clk) !i_rst_n || (u_bac.range_r >= 9'd256 && u_bac.range_r <= 9'd510));

  // Outstanding bits
  a_outstanding_seg :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_bac.outstanding_r) <= seg_bits_r);
  a_outstanding_bound :
  assert property (@(posedge i_clk) !i_rst_n || u_bac.outstanding_r < OUTSTANDING_MAX);

  // Packet FIFO room for every op in the pipeline
  logic [3:0] in_flight;

  assign in_flight = 4'(u_bac.a_valid_r) + 4'(u_bac.b_valid_r) + 4'(u_bac.c_valid_r) +
      4'(u_bac.d_valid_r) + 4'(u_bac.e_valid_r);

  a_fifo_room :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_bac.fifo_count) + 32'(in_flight) <= FIFO_DEPTH);
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !(u_bac.e_push && u_bac.fifo_full));
endmodule
