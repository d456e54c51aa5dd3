// Scalar quantization of one coefficient group per cycle. Each coefficient
// leaves as its clipped magnitude, the sign of the coefficient and the
// rounding remainder (delta) that sign hiding needs.
module jr_xfm_quant
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                               i_valid,
    input jr_blk_cmd_t                        i_cmd,
    input logic signed [15:0][XFM_FULL_W-1:0] i_coef,

    input logic                              i_pre_valid,
    input jr_blk_cmd_t                       i_pre_cmd,
    input logic        [15:0]                i_pre_sign,
    input logic        [15:0][XFM_ABS_W-1:0] i_pre_abs,
    input jr_qstep_t                         i_pre_step,

    output logic                                o_valid,
    output jr_blk_cmd_t                         o_cmd,
    output logic        [15:0]                  o_sign,
    output logic        [15:0][  XFM_MAG_W-1:0] o_mag,
    output logic signed [15:0][XFM_DELTA_W-1:0] o_delta,

    output logic o_idle
);
  localparam int ABS_W = XFM_ABS_W;
  localparam int SCALE_W = XFM_SCALE_W;
  localparam int PROD_W = ABS_W + SCALE_W;
  localparam int LEVEL_W = PROD_W - 14;

  logic        [        3:0]                  bd;
  logic        [        5:0]                  qp;
  jr_qstep_t                                  step;
  jr_blk_cmd_t                                mul_cmd;
  logic        [       15:0]                  mul_sign;
  logic        [       15:0][      ABS_W-1:0] mul_abs;
  logic        [SCALE_W-1:0]                  mul_scale;
  logic        [        4:0]                  mul_qbits;

  logic                                       abs_valid_r;
  jr_blk_cmd_t                                abs_cmd_r;
  logic        [       15:0]                  abs_sign_r;
  logic        [       15:0][      ABS_W-1:0] abs_r;
  logic        [SCALE_W-1:0]                  abs_scale_r;
  logic        [        4:0]                  abs_qbits_r;

  logic                                       prod_valid_r;
  jr_blk_cmd_t                                prod_cmd_r;
  logic        [       15:0]                  prod_sign_r;
  logic        [       15:0][     PROD_W-1:0] prod_r;
  logic        [        4:0]                  prod_qbits_r;


  logic                                       out_valid_r;
  jr_blk_cmd_t                                out_cmd_r;
  logic        [       15:0]                  out_sign_r;
  logic        [       15:0][  XFM_MAG_W-1:0] mag_nxt;
  logic        [       15:0][  XFM_MAG_W-1:0] mag_r;
  logic        [       15:0][XFM_DELTA_W-1:0] delta_nxt;
  logic        [       15:0][XFM_DELTA_W-1:0] delta_r;

  // Step size of the block
  always_comb begin
    bd   = bit_depth(i_cfg.fmt_p010, BIT_DEPTH);
    qp   = qp_prime(i_cmd.qp, i_cmd.comp, i_cfg.cb_qp_offset, i_cfg.cr_qp_offset, bd);
    step = quant_step(qp, i_cmd.log2_size, bd);
  end

  // Magnitudes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
    end else begin
      abs_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      abs_cmd_r   <= i_cmd;
      abs_scale_r <= step.scale;
      abs_qbits_r <= step.qbits;
      for (int e = 0; e < 16; e++) begin
        abs_sign_r[e] <= i_coef[e][XFM_FULL_W-1];
        abs_r[e] <= i_coef[e][XFM_FULL_W-1] ? ABS_W'(-$signed(i_coef[e])) : ABS_W'(i_coef[e]);
      end
    end
  end

  // Scaled magnitudes. Magnitudes that arrive ready from the direct 4x4
  // path join here.
  always_comb begin
    if (i_pre_valid) begin
      mul_cmd   = i_pre_cmd;
      mul_sign  = i_pre_sign;
      mul_abs   = i_pre_abs;
      mul_scale = i_pre_step.scale;
      mul_qbits = i_pre_step.qbits;
    end else begin
      mul_cmd   = abs_cmd_r;
      mul_sign  = abs_sign_r;
      mul_abs   = abs_r;
      mul_scale = abs_scale_r;
      mul_qbits = abs_qbits_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= abs_valid_r || i_pre_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abs_valid_r || i_pre_valid) begin
      prod_cmd_r   <= mul_cmd;
      prod_sign_r  <= mul_sign;
      prod_qbits_r <= mul_qbits;
      for (int e = 0; e < 16; e++) begin
        prod_r[e] <= PROD_W'(mul_abs[e]) * PROD_W'(mul_scale);
      end
    end
  end

  // Levels, clipped magnitudes and remainders. The remainder t - (level <<
  // qbits) is the low part of t, less one step when the rounding carried
  // into the level, so it needs no second multiply-back.
  always_comb begin
    logic [PROD_W:0] offset;
    logic [PROD_W:0] rounded;
    logic [PROD_W:0] low;
    logic [PROD_W:0] low_rounded;
    logic [LEVEL_W-1:0] level;
    logic carry;
    for (int e = 0; e < 16; e++) begin
      offset       = (PROD_W + 1)'(i_cfg.quant_offset) << (prod_qbits_r - 5'd9);
      rounded      = {1'b0, prod_r[e]} + offset;
      level        = LEVEL_W'(rounded >> prod_qbits_r);
      low          = {1'b0, prod_r[e]} & (((PROD_W + 1)'(1) << prod_qbits_r) - (PROD_W + 1)'(1));
      low_rounded  = low + offset;
      carry        = (low_rounded >> prod_qbits_r) != '0;
      delta_nxt[e] = {carry ? 2'b11 : 2'b00, 8'(low >> (prod_qbits_r - 5'd8))};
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
  assign o_idle  = !abs_valid_r && !prod_valid_r && !out_valid_r;

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(abs_valid_r && i_pre_valid));
`endif

endmodule
