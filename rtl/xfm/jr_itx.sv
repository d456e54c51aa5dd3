// One lane of the inverse path: dequantization and inverse transform, one
// 4x4 block per cycle, for the TB sizes of the lane. Levels are scaled (flat,
// m = 16), then a column pass and a row pass of the inverse transform give
// the residual in raster order of 4x4 blocks. In the small lane a 4x4 TB that
// jr_itx_lanes sends direct, decided a cycle ahead while both passes were
// empty, takes a two-stage path instead.
module jr_itx
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int LANE = LANE_SMALL
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                           i_valid,
    input jr_blk_cmd_t                    i_cmd,
    input logic        [15:0][COEF_W-1:0] i_lvl,

    // The input block takes the direct path
    input logic i_direct,

    output logic                     o_valid,
    output jr_blk_cmd_t              o_cmd,
    output logic signed [15:0][15:0] o_resid,

    // Input block takes the direct path and leaves ITX_DIRECT_LAT cycles later
    output logic o_direct,

    // Nothing is in the scale stage or the passes
    output logic o_empty,

    output logic o_idle
);
  localparam int SCALED_W = COEF_W + 11;
  localparam int PRODUCT_W = SCALED_W - 4;
  localparam int SHIFTED_W = SCALED_W + 11;
  localparam bit DIRECT = lane_min_log2(LANE) == 2;

  logic        [ 3:0]               bd;
  logic        [ 5:0]               qp;
  logic        [ 3:0]               per;
  logic        [ 2:0]               rem;
  logic        [ 5:0]               rem_hot;
  logic        [ 4:0]               bd_shift;

  logic                             scale_valid_r;
  jr_blk_cmd_t                      scale_cmd_r;
  logic signed [15:0][SHIFTED_W-1:0] scaled_r;
  logic        [ 4:0]               scale_shift_r;
  logic signed [15:0][        15:0] deq_nxt;


  logic                             col_valid;
  jr_blk_cmd_t                      col_cmd;
  logic signed [15:0][        15:0] col_data;
  logic                             col_idle;
  logic                             row_idle;

  logic                             fast_in;
  logic                             fast_in_r;
  jr_blk_cmd_t                      fast_cmd_r;
  logic signed [15:0][SHIFTED_W-1:0] fast_scaled_r;
  logic                             fast_bd10_r;
  logic signed [15:0][        15:0] fast_deq;
  logic signed [15:0][SHIFTED_W-1:0] scaled_nxt;
  logic                             fast_valid;
  jr_blk_cmd_t                      fast_cmd;
  logic signed [15:0][        15:0] fast_data;
  logic                             fast_idle;
  logic                             row_valid;
  jr_blk_cmd_t                      row_cmd;
  logic signed [15:0][        15:0] row_data;
  jr_qstep_t                        unused_col_step;
  jr_qstep_t                        unused_row_step;

  // QP split by table, H.265 clause 8.6.2 and 8.6.3 with m = 16
  function automatic logic [63:0][6:0] qp_split_table();
    logic [63:0][6:0] table_value;
    for (int q = 0; q < 64; q++) begin
      table_value[q] = {4'(q / 6), 3'(q % 6)};
    end
    return table_value;
  endfunction

  localparam logic [63:0][6:0] QP_SPLIT = qp_split_table();

  always_comb begin
    bd = bit_depth(i_cfg.fmt_p010, 10);
    qp = qp_prime(i_cmd.qp, i_cmd.comp, i_cfg.cb_qp_offset, i_cfg.cr_qp_offset, bd);
    {per, rem} = QP_SPLIT[qp];
    rem_hot = 6'(6'd1 << rem);
    bd_shift = 5'(bd) + 5'(i_cmd.log2_size) - 5'd5;
  end

  assign fast_in = DIRECT && i_valid && i_direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
      fast_in_r     <= 1'b0;
    end else begin
      scale_valid_r <= i_valid && !fast_in;
      fast_in_r     <= fast_in;
    end
  end

  // The six levelScale products as shift-adds, picked by the remainder. Only
  // the level enters the adders, so they run beside the QP split. The shift
  // by qP / 6 is taken here too, which leaves the direct path's first stage
  // only the rounding shift.
  always_comb begin
    for (int e = 0; e < 16; e++) begin
      logic signed [PRODUCT_W-1:0] level;
      logic signed [5:0][PRODUCT_W-1:0] product;
      logic signed [SCALED_W-1:0] scaled;
      level = PRODUCT_W'($signed(i_lvl[e]));
      product[0] = (level <<< 5) + (level <<< 3);
      product[1] = (level <<< 5) + (level <<< 3) + (level <<< 2) + level;
      product[2] = (level <<< 5) + (level <<< 4) + (level <<< 1) + level;
      product[3] = (level <<< 6) - (level <<< 3) + level;
      product[4] = level <<< 6;
      product[5] = (level <<< 6) + (level <<< 3);
      scaled = '0;
      for (int k = 0; k < 6; k++) begin
        scaled = scaled | (rem_hot[k] ? {product[k], 4'd0} : '0);
      end
      scaled_nxt[e] = SHIFTED_W'(scaled) <<< per;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && !fast_in) begin
      scale_cmd_r   <= i_cmd;
      scale_shift_r <= bd_shift;
      scaled_r      <= scaled_nxt;
    end
    if (fast_in) begin
      fast_cmd_r    <= i_cmd;
      fast_bd10_r   <= bd == 4'd10;
      fast_scaled_r <= scaled_nxt;
    end
  end

  function automatic logic signed [15:0][15:0] dequant(
      input logic signed [15:0][SHIFTED_W-1:0] scaled, input logic [4:0] shift_right);
    logic signed [15:0][15:0] result;
    logic signed [SHIFTED_W-1:0] value;
    logic signed [SHIFTED_W-1:0] round;
    round = 1;
    round = round <<< (shift_right - 5'd1);
    for (int e = 0; e < 16; e++) begin
      value = ($signed(scaled[e]) + round) >>> shift_right;
      if (value > 32767) begin
        value = 32767;
      end else if (value < -32768) begin
        value = -32768;
      end
      result[e] = 16'(value);
    end
    return result;
  endfunction

  assign deq_nxt  = dequant(scaled_r, scale_shift_r);
  // A 4x4 TB shifts by 7 at 10 bits and by 5 at 8 bits, so the direct path
  // picks between two fixed shifts rather than taking a shifter
  assign fast_deq = fast_bd10_r ? dequant(fast_scaled_r, 5'd7) : dequant(fast_scaled_r, 5'd5);

  jr_xfm_pass #(
      .PASS     (PASS_INV_COL),
      .LANE     (LANE),
      .BIT_DEPTH(10),
      .IN_W     (16),
      .OUT_W    (16),
      .DEPTH    (lane_col_depth(LANE)),
      .OUT_REG  (1'b0)
  ) u_col (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg),
      .i_valid(scale_valid_r),
      .i_cmd  (scale_cmd_r),
      .i_data (deq_nxt),
      .o_valid(col_valid),
      .o_cmd  (col_cmd),
      .o_data (col_data),
      .o_step (unused_col_step),
      .o_idle (col_idle)
  );

  jr_xfm_pass #(
      .PASS     (PASS_INV_ROW),
      .LANE     (LANE),
      .BIT_DEPTH(10),
      .IN_W     (16),
      .OUT_W    (16),
      .DEPTH    (lane_row_depth(LANE))
  ) u_row (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg),
      .i_valid(col_valid),
      .i_cmd  (col_cmd),
      .i_data (col_data),
      .o_valid(row_valid),
      .o_cmd  (row_cmd),
      .o_data (row_data),
      .o_step (unused_row_step),
      .o_idle (row_idle)
  );

  if (DIRECT) begin : g_direct
    jr_xfm_fast4 #(
        .INVERSE  (1'b1),
        .BIT_DEPTH(10),
        .IN_W     (16),
        .MID_W    (16),
        .OUT_W    (16)
    ) u_fast (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_cfg  (i_cfg),
        .i_valid(fast_in_r),
        .i_cmd  (fast_cmd_r),
        .i_data (fast_deq),
        .o_valid(fast_valid),
        .o_cmd  (fast_cmd),
        .o_data (fast_data),
        .o_idle (fast_idle)
    );
  end else begin : g_no_direct
    logic unused_fast;
    assign unused_fast = ^{fast_cmd_r, fast_deq};
    assign fast_valid  = 1'b0;
    assign fast_cmd    = '0;
    assign fast_data   = '0;
    assign fast_idle   = 1'b1;
  end

  assign o_valid = row_valid || fast_valid;
  assign o_cmd = fast_valid ? fast_cmd : row_cmd;
  assign o_resid = fast_valid ? fast_data : row_data;

  assign o_direct = fast_in;
  assign o_empty  = !scale_valid_r && col_idle && row_idle;

  assign o_idle = !scale_valid_r && !fast_in_r && col_idle && row_idle && fast_idle;

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_valid && fast_valid));
  a_direct_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fast_in |-> i_cmd.log2_size == 3'd2 && !scale_valid_r && col_idle && row_idle);
  a_direct_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_direct |-> ##ITX_DIRECT_LAT fast_valid);
  a_lane_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> tb_lane(i_cmd.log2_size) == jr_lane_t'(LANE));
`endif

endmodule
