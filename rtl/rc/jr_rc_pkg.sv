// Rate control constants and arithmetic helpers
package jr_rc_pkg;
  import jr_pkg::*;

  localparam int SUM_W = 32;
  localparam int DIFF_W = 14;
  localparam int OFFSET_W = 10;
  localparam int Q4_W = 14;
  localparam int PRODUCT_W = 29;
  localparam int LG_W = 12;
  localparam int QP_MAX = 51;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;
  localparam int BUDGET_W = 16;
  localparam int STAGE3_CYCLES = 6400;
  localparam int SAO_DECISION_CYCLES = 1200;
  localparam int CTU_START_CYCLES = 3;

  function automatic logic [SUM_W-1:0] add_sat(input logic [SUM_W-1:0] a,
                                               input logic [SUM_W-1:0] b);
    logic [SUM_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[SUM_W] ? SUM_MAX : sum[SUM_W-1:0];
  endfunction

  function automatic logic [SUM_W-1:0] min_u32(input logic [SUM_W-1:0] a,
                                               input logic [SUM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic signed [DIFF_W-1:0] lg_diff(input logic [LG_W-1:0] a,
                                                       input logic [LG_W-1:0] b);
    return $signed(DIFF_W'(a)) - $signed(DIFF_W'(b));
  endfunction

  function automatic logic signed [DIFF_W-1:0] clip_s(input logic signed [DIFF_W-1:0] value,
                                                      input logic signed [DIFF_W-1:0] lo,
                                                      input logic signed [DIFF_W-1:0] hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  function automatic logic [4:0] leading_one(input logic [SUM_W-1:0] value);
    logic [4:0] position;
    position = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) position = 5'(i);
    end
    return position;
  endfunction
  // The seven bits below the leading one, zero-filled on the right

  function automatic logic [6:0] mantissa(input logic [SUM_W-1:0] value);
    return 7'((value << (5'd31 - leading_one(value))) >> 24);
  endfunction
  // v = b * 2^(D / 128), with the integer part of D from -4 to 3

  function automatic logic [SUM_W-1:0] virtual_bits(input logic [PRODUCT_W-1:0] product,
                                                    input logic signed [OFFSET_W-1:0] offset);
    logic signed [2:0] whole;
    logic [SUM_W+2:0] wide;
    whole = 3'(offset >>> 7);
    wide  = (SUM_W + 3)'(product);
    if (whole >= 0) begin
      wide = (wide << whole) >> 8;
    end else begin
      wide = wide >> (8 - int'(whole));
    end
    return wide[SUM_W-1:0];
  endfunction
  // QP change that halves the frame size, in 1/16 QP

  function automatic logic [8:0] slope_q4(input logic [QP_W-1:0] qp);
    if (qp < 6'd12) return 9'd288;
    if (qp < 6'd22) return 9'd256;
    if (qp < 6'd32) return 9'd208;
    if (qp < 6'd37) return 9'd176;
    if (qp < 6'd42) return 9'd144;
    return 9'd96;
  endfunction

  function automatic logic [QP_W-1:0] coder_floor(input logic signed [DIFF_W-1:0] excess);
    logic [DIFF_W+3:0] scaled;
    if (excess <= 0) return '0;
    scaled = (DIFF_W + 4)'(excess) * 10 + 127;
    scaled = scaled >> 7;
    return (scaled > (DIFF_W + 4)'(QP_MAX)) ? QP_W'(QP_MAX) : QP_W'(scaled);
  endfunction

  // Coder budget of a job whose register is 0. The worst-case SAO syntax comes
  // off, because jr_lf decides it after stage 2 has counted the CTU. Each type
  // bin carries a string of its second bin, four offsets and a band tail (4 signs
  // and 5 bins of position), and the chroma string holds Cb and Cr.
  function automatic logic [BUDGET_W-1:0] coder_budget(input logic [BUDGET_W-1:0] job_budget,
                                                       input logic p010, input logic sao_luma,
                                                       input logic sao_chroma);
    int sao;
    if (job_budget != '0) return job_budget;
    sao = (sao_luma || sao_chroma) ? 2 : 0;
    if (sao_luma) sao += p010 ? 1 + 33 : 1 + 9;
    if (sao_chroma) sao += p010 ? 1 + 66 : 1 + 18;
    return BUDGET_W'(STAGE3_CYCLES - SAO_DECISION_CYCLES - CTU_START_CYCLES - sao);
  endfunction

  function automatic logic [3:0] dither_index(input logic [1:0] qg_depth, input logic [3:0] addr,
                                              input logic [3:0] qg);
    case (qg_depth)
      2'd0: return addr[3:0];
      2'd1: return {addr[1:0], qg[1:0]};
      default: return qg;
    endcase
  endfunction

  function automatic logic [3:0] dither(input logic [3:0] index);
    case (index)
      4'd0: return 4'd15;
      4'd1: return 4'd7;
      4'd2: return 4'd11;
      4'd3: return 4'd3;
      4'd4: return 4'd13;
      4'd5: return 4'd5;
      4'd6: return 4'd9;
      4'd7: return 4'd1;
      4'd8: return 4'd14;
      4'd9: return 4'd6;
      4'd10: return 4'd10;
      4'd11: return 4'd2;
      4'd12: return 4'd12;
      4'd13: return 4'd4;
      4'd14: return 4'd8;
      default: return 4'd0;
    endcase
  endfunction

  function automatic logic [QP_W-1:0] window_qp(
      input logic signed [Q4_W-1:0] sum, input logic [QP_W-1:0] floor_qp, input logic [QP_W-1:0] lo,
      input logic [QP_W-1:0] hi);
    logic signed [Q4_W-1:0] qp;
    qp = sum >>> 4;
    if (qp < $signed(Q4_W'(floor_qp))) qp = $signed(Q4_W'(floor_qp));
    if (qp < $signed(Q4_W'(lo))) qp = $signed(Q4_W'(lo));
    if (qp > $signed(Q4_W'(hi))) qp = $signed(Q4_W'(hi));
    return QP_W'(qp);
  endfunction

endpackage
