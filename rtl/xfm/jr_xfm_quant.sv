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

    output logic                                o_valid,
    output jr_blk_cmd_t                         o_cmd,
    output logic        [15:0]                  o_sign,
    output logic        [15:0][  XFM_MAG_W-1:0] o_mag,
    output logic signed [15:0][XFM_DELTA_W-1:0] o_delta,

    output logic o_idle
);
  localparam int ABS_W = XFM_FULL_W - 1;
  localparam int SCALE_W = 15;
  localparam int PROD_W = ABS_W + SCALE_W;
  localparam int LEVEL_W = PROD_W - 14;

  logic        [        3:0]                  bd;
  logic        [        5:0]                  qp;
  logic        [        3:0]                  per;
  logic        [        2:0]                  rem;
  logic        [SCALE_W-1:0]                  scale;
  logic        [        4:0]                  qbits;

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
    logic [11:0] qp_x43;
    bd     = bit_depth(i_cfg.fmt_p010, BIT_DEPTH);
    qp     = qp_prime(i_cmd.qp, i_cmd.comp, i_cfg.cb_qp_offset, i_cfg.cr_qp_offset, bd);
    qp_x43 = 12'({6'd0, qp} * 12'd43);
    per    = 4'(qp_x43 >> 8);
    rem    = 3'(qp - 6'(per * 4'd6));
    case (rem)
      3'd0: scale = 15'd26214;
      3'd1: scale = 15'd23302;
      3'd2: scale = 15'd20560;
      3'd3: scale = 15'd18396;
      3'd4: scale = 15'd16384;
      default: scale = 15'd14564;
    endcase
    qbits = 5'd14 + 5'(per) + 5'd15 - 5'(bd) - 5'(i_cmd.log2_size);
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
      abs_scale_r <= scale;
      abs_qbits_r <= qbits;
      for (int e = 0; e < 16; e++) begin
        abs_sign_r[e] <= i_coef[e][XFM_FULL_W-1];
        abs_r[e] <= i_coef[e][XFM_FULL_W-1] ? ABS_W'(-$signed(i_coef[e])) : ABS_W'(i_coef[e]);
      end
    end
  end

  // Scaled magnitudes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= abs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abs_valid_r) begin
      prod_cmd_r   <= abs_cmd_r;
      prod_sign_r  <= abs_sign_r;
      prod_qbits_r <= abs_qbits_r;
      for (int e = 0; e < 16; e++) begin
        prod_r[e] <= PROD_W'(abs_r[e]) * PROD_W'(abs_scale_r);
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

endmodule
