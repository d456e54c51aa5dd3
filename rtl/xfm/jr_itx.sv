// One lane of the inverse path: dequantization and inverse transform, one
// 4x4 block per cycle, for the TB sizes of the lane. Levels are scaled (flat,
// m = 16), then a column pass and a row pass of the inverse transform give
// the residual in raster order of 4x4 blocks. In the small lane a 4x4 TB
// that finds both passes empty, with nothing older in the other lane, takes
// a direct two-stage path instead.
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

    // Nothing older is in the other lane or held behind the lanes, so a
    // direct block leaves in time
    input logic i_direct_ok,

    output logic                     o_valid,
    output jr_blk_cmd_t              o_cmd,
    output logic signed [15:0][15:0] o_resid,

    // Input block takes the direct path and leaves ITX_DIRECT_LAT cycles later
    output logic o_direct,

    output logic o_idle
);
  localparam int SCALED_W = COEF_W + 11;
  localparam bit DIRECT = lane_min_log2(LANE) == 2;

  logic        [ 3:0]               bd;
  logic        [ 5:0]               qp;
  logic        [ 3:0]               per;
  logic        [ 2:0]               rem;
  logic        [ 6:0]               level_scale;
  logic        [ 4:0]               bd_shift;

  logic                             scale_valid_r;
  jr_blk_cmd_t                      scale_cmd_r;
  logic signed [15:0][SCALED_W-1:0] scaled_r;
  logic        [ 3:0]               scale_per_r;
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
  logic signed [15:0][SCALED_W-1:0] fast_scaled_r;
  logic        [ 3:0]               fast_per_r;
  logic        [ 4:0]               fast_shift_r;
  logic signed [15:0][        15:0] fast_deq;
  logic signed [15:0][SCALED_W-1:0] scaled_nxt;
  logic                             fast_valid;
  jr_blk_cmd_t                      fast_cmd;
  logic signed [15:0][        15:0] fast_data;
  logic                             fast_idle;
  logic                             row_valid;
  jr_blk_cmd_t                      row_cmd;
  logic signed [15:0][        15:0] row_data;
  jr_qstep_t                        unused_col_step;
  jr_qstep_t                        unused_row_step;

  // Step size of the block, H.265 clause 8.6.2 and 8.6.3 with m = 16
  always_comb begin
    logic [11:0] qp_x43;
    bd     = bit_depth(i_cfg.fmt_p010, 10);
    qp     = qp_prime(i_cmd.qp, i_cmd.comp, i_cfg.cb_qp_offset, i_cfg.cr_qp_offset, bd);
    qp_x43 = 12'({6'd0, qp} * 12'd43);
    per    = 4'(qp_x43 >> 8);
    rem    = 3'(qp - 6'(per * 4'd6));
    case (rem)
      3'd0: level_scale = 7'd40;
      3'd1: level_scale = 7'd45;
      3'd2: level_scale = 7'd51;
      3'd3: level_scale = 7'd57;
      3'd4: level_scale = 7'd64;
      default: level_scale = 7'd72;
    endcase
    bd_shift = 5'(bd) + 5'(i_cmd.log2_size) - 5'd5;
  end

  // A 4x4 TU that will find both passes empty takes the direct path, with
  // its own registers so that each path only sees its own groups
  assign fast_in = DIRECT && i_valid && i_cmd.log2_size == 3'd2 && col_idle && row_idle &&
      !scale_valid_r && i_direct_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
      fast_in_r     <= 1'b0;
    end else begin
      scale_valid_r <= i_valid && !fast_in;
      fast_in_r     <= fast_in;
    end
  end

  always_comb begin
    for (int e = 0; e < 16; e++) begin
      scaled_nxt[e] = SCALED_W'($signed(i_lvl[e])) * SCALED_W'({level_scale, 4'd0});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && !fast_in) begin
      scale_cmd_r   <= i_cmd;
      scale_per_r   <= per;
      scale_shift_r <= bd_shift;
      scaled_r      <= scaled_nxt;
    end
    if (fast_in) begin
      fast_cmd_r    <= i_cmd;
      fast_per_r    <= per;
      fast_shift_r  <= bd_shift;
      fast_scaled_r <= scaled_nxt;
    end
  end

  function automatic logic signed [15:0][15:0] dequant(
      input logic signed [15:0][SCALED_W-1:0] scaled, input logic [3:0] shift_left,
      input logic [4:0] shift_right);
    logic signed [15:0][15:0] result;
    logic signed [SCALED_W+10:0] value;
    logic signed [SCALED_W+10:0] round;
    round = 1;
    round = round <<< (shift_right - 5'd1);
    for (int e = 0; e < 16; e++) begin
      value = (SCALED_W + 11)'($signed(scaled[e]));
      value = ((value <<< shift_left) + round) >>> shift_right;
      if (value > 32767) begin
        value = 32767;
      end else if (value < -32768) begin
        value = -32768;
      end
      result[e] = 16'(value);
    end
    return result;
  endfunction

  assign deq_nxt  = dequant(scaled_r, scale_per_r, scale_shift_r);
  assign fast_deq = dequant(fast_scaled_r, fast_per_r, fast_shift_r);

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

  assign o_idle = !scale_valid_r && !fast_in_r && col_idle && row_idle && fast_idle;

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_valid && fast_valid));
  a_direct_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_direct |-> ##ITX_DIRECT_LAT fast_valid);
  a_lane_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> tb_lane(i_cmd.log2_size) == jr_lane_t'(LANE));
`endif

endmodule
