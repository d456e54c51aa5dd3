// CABAC context initialisation (H.265 clause 9.3.2.2, initType 0)
//
// A start pulse latches the slice QP and walks the init-value table a few
// contexts per cycle. Each lane takes one cycle for the slope product and one
// for the clip and state split, then writes its state into the output set.
// The set is complete in the cycle after o_busy falls and holds until the next
// start.
module jr_ctx_init
  import jr_pkg::*;
  import jr_ctx_init_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic        [QP_W-1:0] i_qp,
    output logic                   o_busy,
    output jr_ctx_set_t            o_ctx
);

  localparam int GROUPS = (NUM_CTX + LANES - 1) / LANES;
  localparam int GROUP_W = $clog2(GROUPS + 1);
  localparam int INDEX_W = GROUP_W + $clog2(LANES);
  localparam int QP_MAX = 51;

  typedef logic signed [12:0] product_t;
  typedef logic signed [7:0] offset_t;

  logic [QP_W-1:0] qp_r;
  logic [GROUP_W-1:0] group_r;
  logic walk_r;

  logic stage_valid_r;
  logic [GROUP_W-1:0] stage_group_r;
  product_t [LANES-1:0] stage_product_r;
  offset_t [LANES-1:0] stage_offset_r;

  jr_ctx_set_t ctx_r;

  // Group walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r  <= 1'b0;
      group_r <= '0;
      qp_r    <= '0;
    end else if (i_start) begin
      walk_r  <= 1'b1;
      group_r <= '0;
      qp_r    <= (i_qp > QP_W'(QP_MAX)) ? QP_W'(QP_MAX) : i_qp;
    end else if (walk_r) begin
      group_r <= group_r + 1'b1;
      if (group_r == GROUP_W'(GROUPS - 1)) begin
        walk_r <= 1'b0;
      end
    end
  end

  // Slope products
  product_t [LANES-1:0] product;
  offset_t  [LANES-1:0] offset;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [INDEX_W-1:0] index;
      logic [7:0] value;
      logic signed [7:0] slope;
      index = INDEX_W'(group_r) * INDEX_W'(LANES) + INDEX_W'(lane);
      value = (index <= INDEX_W'(NUM_CTX - 1)) ? CTX_INIT_VALUE[index] : 8'd154;
      slope = 8'(signed'({4'd0, value[7:4]}) * 5 - 45);
      offset[lane] = 8'(signed'({1'b0, value[3:0], 3'd0}) - 16);
      product[lane] = 13'(slope) * signed'({7'd0, qp_r});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= walk_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_r) begin
      stage_group_r   <= group_r;
      stage_product_r <= product;
      stage_offset_r  <= offset;
    end
  end

  // Clip and split into valMps and pStateIdx
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
    end else if (stage_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [INDEX_W-1:0] index;
        logic signed [12:0] pre;
        logic [6:0] state;
        index = INDEX_W'(stage_group_r) * INDEX_W'(LANES) + INDEX_W'(lane);
        pre   = (stage_product_r[lane] >>> 4) + 13'(stage_offset_r[lane]);
        if (pre < 13'sd1) begin
          pre = 13'sd1;
        end else if (pre > 13'sd126) begin
          pre = 13'sd126;
        end
        if (pre <= 13'sd63) begin
          state = {1'b0, 6'(13'sd63 - pre)};
        end else begin
          state = {1'b1, 6'(pre - 13'sd64)};
        end
        if (index <= INDEX_W'(NUM_CTX - 1)) begin
          ctx_r[index] <= state;
        end
      end
    end
  end

  assign o_busy = walk_r | stage_valid_r;
  assign o_ctx  = ctx_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
