// Scalar quantization of one coefficient group per cycle in two stages. The
// signed coefficient is scaled first, next to the rounding terms of its
// step, and the rounding and shift follow. Each coefficient leaves as
// its clipped magnitude, its sign and the rounding remainder (delta) that
// sign hiding needs.
module jr_xfm_quant
  import jr_pkg::*;
  import jr_xfm_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                               i_valid,
    input jr_blk_cmd_t                        i_cmd,
    input logic signed [15:0][XFM_FULL_W-1:0] i_coef,
    input jr_qstep_t                          i_step,

    input logic                               i_pre_valid,
    input jr_blk_cmd_t                        i_pre_cmd,
    input logic signed [15:0][XFM_FULL_W-1:0] i_pre_coef,
    input jr_qstep_t                          i_pre_step,

    output logic                                o_valid,
    output jr_blk_cmd_t                         o_cmd,
    output logic        [15:0]                  o_sign,
    output logic        [15:0][  XFM_MAG_W-1:0] o_mag,
    output logic signed [15:0][XFM_DELTA_W-1:0] o_delta,

    output logic o_idle
);
  localparam int PROD_W = XFM_FULL_W + XFM_SCALE_W;
  localparam int LEVEL_W = PROD_W - 14;

  jr_blk_cmd_t                         mul_cmd;
  logic signed [15:0][ XFM_FULL_W-1:0] mul_coef;
  jr_qstep_t                           mul_step;

  logic                                prod_valid_r;
  jr_blk_cmd_t                         prod_cmd_r;
  logic        [15:0]                  prod_sign_r;
  logic signed [15:0][     PROD_W-1:0] prod_r;
  logic        [ 4:0]                  prod_qbits_r;
  logic        [ 4:0]                  prod_delta_shift_r;
  logic        [     PROD_W-1:0]       prod_mask_r;
  logic        [     PROD_W-1:0]       prod_delta_mask_r;
  logic        [     PROD_W-1:0]       prod_offset_r;
  logic        [     PROD_W-1:0]       prod_room_r;

  logic                                out_valid_r;
  jr_blk_cmd_t                         out_cmd_r;
  logic        [15:0]                  out_sign_r;
  logic        [15:0][  XFM_MAG_W-1:0] mag_nxt;
  logic        [15:0][  XFM_MAG_W-1:0] mag_r;
  logic        [15:0][XFM_DELTA_W-1:0] delta_nxt;
  logic        [15:0][XFM_DELTA_W-1:0] delta_r;

  // Scaled coefficients. Blocks of the direct 4x4 path join here. Both
  // sources clear their coefficients and step outside their block's cycle,
  // so the two are ORed.
  always_comb begin
    mul_cmd  = i_pre_valid ? i_pre_cmd : i_cmd;
    mul_coef = i_coef | i_pre_coef;
    mul_step = jr_qstep_t'(i_step | i_pre_step);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= i_valid || i_pre_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid || i_pre_valid) begin
      prod_cmd_r         <= mul_cmd;
      prod_qbits_r       <= mul_step.qbits;
      prod_delta_shift_r <= mul_step.qbits - 5'd8;
      prod_mask_r        <= (PROD_W'(1) << mul_step.qbits) - PROD_W'(1);
      prod_delta_mask_r  <= (PROD_W'(1) << (mul_step.qbits - 5'd8)) - PROD_W'(1);
      prod_offset_r      <= PROD_W'(i_cfg.quant_offset) << (mul_step.qbits - 5'd9);
      prod_room_r        <= (PROD_W'(1) << mul_step.qbits) -
          (PROD_W'(i_cfg.quant_offset) << (mul_step.qbits - 5'd9));
      for (int e = 0; e < 16; e++) begin
        prod_sign_r[e] <= mul_coef[e][XFM_FULL_W-1];
        prod_r[e]      <= PROD_W'($signed(mul_coef[e])) * $signed({1'b0, mul_step.scale});
      end
    end
  end

  // Levels, clipped magnitudes and remainders, without negating the product
  // c * scale. The level of t = |c| * scale is (t + offset) >> qbits, and the
  // offset is below one step, so the rounding carries into the level exactly
  // when the low part of t reaches the step less the offset (prod_room_r).
  // For a negative c the low part of t is the step less that of the product,
  // or zero, so the compares turn around, and the level and the remainder's
  // bits come from the complemented product plus one where its low part is
  // zero. The remainder is the low part of t, less one step when the
  // rounding carried.
  always_comb begin
    logic [PROD_W-1:0] low;
    logic [LEVEL_W-1:0] base;
    logic [LEVEL_W-1:0] level;
    logic [7:0] rest;
    logic carry;
    logic carry_in;
    for (int e = 0; e < 16; e++) begin
      low = prod_r[e] & prod_mask_r;
      if (prod_sign_r[e]) begin
        carry    = low != '0 && low <= prod_offset_r;
        carry_in = low <= prod_offset_r;
        base     = ~LEVEL_W'($signed(prod_r[e]) >>> prod_qbits_r);
        rest     = 8'(~prod_r[e] >> prod_delta_shift_r) +
            8'((prod_r[e] & prod_delta_mask_r) == '0);
      end else begin
        carry    = low >= prod_room_r;
        carry_in = carry;
        base     = LEVEL_W'(prod_r[e] >> prod_qbits_r);
        rest     = 8'(prod_r[e] >> prod_delta_shift_r);
      end
      level        = base + LEVEL_W'(carry_in);
      delta_nxt[e] = {carry ? 2'b11 : 2'b00, rest};
      if (prod_sign_r[e]) begin
        mag_nxt[e] = (level > LEVEL_W'(32768)) ? 16'd32768 : XFM_MAG_W'(level);
      end else begin
        mag_nxt[e] = (level > LEVEL_W'(32767)) ? 16'd32767 : XFM_MAG_W'(level);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      out_cmd_r  <= prod_cmd_r;
      out_sign_r <= prod_sign_r;
      mag_r      <= mag_nxt;
      delta_r    <= delta_nxt;
    end
  end

  assign o_valid = out_valid_r;
  assign o_cmd   = out_cmd_r;
  assign o_sign  = out_sign_r;
  assign o_mag   = mag_r;
  assign o_delta = delta_r;
  assign o_idle  = !prod_valid_r && !out_valid_r;

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_pre_valid));
`endif

endmodule
