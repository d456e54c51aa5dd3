// Types, widths and helpers shared by the decision-pass modules
package jr_rdo_dec_pkg;
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rate_pkg::*;
  import jr_lambda_pkg::*;

  localparam int COST_W = 44;
  localparam int RATE_W = 32;
  localparam int LAMBDA_FULL_W = LAMBDA_W + 4;
  localparam int EVAL_DEPTH = 64;
  localparam int EVAL_COUNT_W = $clog2(EVAL_DEPTH + 1);
  localparam int RES_DEPTH = 64;
  localparam int CHROMA_STEPS = 5;

  // Up to four 64x64 candidates shared in each of four quadrants, 64 blocks each
  localparam int REUSE_W = 11;

  // Most probable modes added to a PU's candidates where its rough list lacks them, the
  // first MPM only and never in the 64x64 list
  localparam int MPM_CAND = 1;

  // Work limit of one CTU, planned before its decision pass starts
  typedef struct packed {
    logic       mpm_keep;
    logic [2:0] cand_keep;
    logic       drop64_unshared;
  } work_plan_t;

  typedef enum logic [2:0] {
    LVL_4,
    LVL_8,
    LVL_16,
    LVL_32,
    LVL_64
  } level_e;

  typedef struct packed {
    logic              chroma;
    logic [2:0]        level;
    logic [7:0]        pu;
    logic [MODE_W-1:0] mode;
    logic [3:0]        slot;
    logic [1:0]        ctx;
    logic              first_of_pu;
    logic              last_of_pu;
    logic              is32;
    logic              in64;
    logic [1:0]        k64;
    logic [QP_W-1:0]   qp;
    logic [QP_W-1:0]   pu_qp;
    logic [1:0]        quad;
    logic [2:0]        cmode;
    logic [1:0]        comp;
    logic [1:0]        tu;
    logic              last_tu;
    logic              last_mode;
    logic [1:0]        cu_log2m3;
    logic              cu_nxn;
    logic [5:0]        cu_z8;
  } eval_t;

  // Common helpers
  function automatic logic [RATE_W-1:0] bin_cost(input logic [CTX_STATE_W-1:0] state,
                                                 input logic bin);
    return RATE_W'(BITS_Q15[state[5:0]][bin!=state[6]]);
  endfunction

  // The BD shift follows the stream's bit depth, so an 8-bit job in a 10-bit build is unshifted
  function automatic logic [LAMBDA_FULL_W-1:0] lambda_of(input logic [QP_W-1:0] qp,
                                                         input logic bd10);
    return LAMBDA_FULL_W'(lambda_q8(LAMBDA_QP_W'(qp))) << (bd10 ? 4 : 0);
  endfunction

  // QP of the quantization group holding 16x16 block (x16, y16)
  function automatic logic [QP_W-1:0] qp_at(input logic [QG_PER_CTU-1:0][QP_W-1:0] qps,
                                            input logic [1:0] depth, input logic [1:0] x16,
                                            input logic [1:0] y16);
    logic [1:0] mask;
    logic [1:0] qx;
    logic [1:0] qy;
    mask = 2'(3'd4 >> depth) - 2'd1;
    qx   = x16 & ~mask;
    qy   = y16 & ~mask;
    return qps[{qy[1], qx[1], qy[0], qx[0]}];
  endfunction

  // MPM syntax rate of a mode given its neighbours (H.265 clause 8.4.2), from the two
  // bin costs of prev_intra_luma_pred_flag
  function automatic logic [RATE_W-1:0] mode_rate(
      input logic [MODE_W-1:0] a, input logic [MODE_W-1:0] b, input logic [MODE_W-1:0] mode,
      input logic [1:0][RATE_W-1:0] flag_cost);
    logic [2:0][MODE_W-1:0] mpm;
    logic hit;
    logic [1:0] index;
    if (a == b) begin
      if (a < MODE_W'(2)) begin
        mpm = {MODE_W'(MODE_VER), MODE_W'(MODE_DC), MODE_W'(MODE_PLANAR)};
      end else begin
        mpm[0] = a;
        mpm[1] = MODE_W'(2) + MODE_W'((a + MODE_W'(29)) & MODE_W'(31));
        mpm[2] = MODE_W'(2) + MODE_W'((a - MODE_W'(1)) & MODE_W'(31));
      end
    end else begin
      mpm[0] = a;
      mpm[1] = b;
      if (a != MODE_W'(MODE_PLANAR) && b != MODE_W'(MODE_PLANAR)) mpm[2] = MODE_W'(MODE_PLANAR);
      else if (a != MODE_W'(MODE_DC) && b != MODE_W'(MODE_DC)) mpm[2] = MODE_W'(MODE_DC);
      else mpm[2] = MODE_W'(MODE_VER);
    end
    hit   = 1'b0;
    index = '0;
    for (int i = 2; i >= 0; i--) begin
      if (mpm[i] == mode) begin
        hit   = 1'b1;
        index = 2'(i);
      end
    end
    if (!hit) return flag_cost[0] + RATE_W'(5 * 32768);
    return flag_cost[1] + ((index == 2'd0) ? RATE_W'(32768) : RATE_W'(2 * 32768));
  endfunction

  // Geometry of a PU by level and CTU-wide z index, in 4x4 units
  function automatic logic [7:0] z4_of(input logic [2:0] level, input logic [7:0] pu);
    case (level)
      3'(LVL_4):  return pu;
      3'(LVL_8):  return {pu[5:0], 2'b00};
      3'(LVL_16): return {pu[3:0], 4'b0000};
      3'(LVL_32): return {pu[1:0], 6'b000000};
      default:    return '0;
    endcase
  endfunction

  function automatic logic [3:0] x4_of(input logic [7:0] z4);
    return {z4[6], z4[4], z4[2], z4[0]};
  endfunction

  function automatic logic [3:0] y4_of(input logic [7:0] z4);
    return {z4[7], z4[5], z4[3], z4[1]};
  endfunction

  // PU of a level by its index inside the quadrant, and whether it is evaluated
  function automatic logic [7:0] pu_z_of(input logic [2:0] level, input logic [1:0] quad,
                                         input logic [5:0] index);
    case (level)
      3'(LVL_4):  return {quad, index};
      3'(LVL_8):  return {2'b00, quad, index[3:0]};
      3'(LVL_16): return {4'b0000, quad, index[1:0]};
      default:    return {6'd0, quad};
    endcase
  endfunction

  function automatic logic pu_inside_of(input logic [2:0] level, input logic [7:0] z,
                                        input logic [3:0] lim_x, input logic [3:0] lim_y);
    logic [7:0] z4;
    logic [3:0] size8;
    z4 = z4_of(level, z);
    size8 = (level == 3'(LVL_4)) ? 4'd1 : (4'd1 << (level - 3'd1));
    return ({1'b0, x4_of(z4) [3:1]} + size8 <= lim_x) && ({1'b0, y4_of(z4) [3:1]} + size8 <= lim_y);
  endfunction

  function automatic logic [PU_IDX_W-1:0] pu_index(input logic [2:0] level, input logic [7:0] z);
    case (level)
      3'(LVL_4):  return PU_IDX_W'(z);
      3'(LVL_8):  return PU_IDX_W'(256) + PU_IDX_W'(z);
      3'(LVL_16): return PU_IDX_W'(320) + PU_IDX_W'(z);
      default:    return PU_IDX_W'(336) + PU_IDX_W'(z);
    endcase
  endfunction

  // Best mode of the PU at 4x4 position z4 on a level
  function automatic logic [MODE_W-1:0] map_at(
      input logic [2:0] level, input logic [7:0] z4, input logic [255:0][MODE_W-1:0] m4,
      input logic [63:0][MODE_W-1:0] m8, input logic [15:0][MODE_W-1:0] m16,
      input logic [3:0][MODE_W-1:0] m32);
    case (level)
      3'(LVL_4):  return m4[z4];
      3'(LVL_8):  return m8[z4[7:2]];
      3'(LVL_16): return m16[z4[7:4]];
      default:    return m32[z4[7:6]];
    endcase
  endfunction

  // Lambda times a Q15 rate, back to cost units. A full rate goes through as two
  // half products in one stage and their sum in the next, because one 25x32 multiply
  // with its sum does not fit a 2.5 ns cycle.
  localparam int RATE_HALF_W = RATE_W / 2;
  localparam int PRODUCT_HALF_W = LAMBDA_FULL_W + RATE_HALF_W;
  localparam int RATE_SHIFT = 19;

  // Single-bin and mode rates stay below 2^20 (at most 187,989 plus five bypass bins)
  localparam int SMALL_RATE_W = 20;

  function automatic logic [PRODUCT_HALF_W-1:0] product_half(
      input logic [LAMBDA_FULL_W-1:0] lambda, input logic [RATE_HALF_W-1:0] rate_half);
    return PRODUCT_HALF_W'(lambda) * PRODUCT_HALF_W'(rate_half);
  endfunction

  // SSE part plus the rate part; the SSE part is a whole cost, so it is added above the cut
  function automatic logic [COST_W-1:0] cost_of(input logic [COST_W-1:0] sse16,
                                                input logic [PRODUCT_HALF_W-1:0] lo,
                                                input logic [PRODUCT_HALF_W-1:0] hi);
    logic [COST_W+RATE_SHIFT:0] total;
    total = (COST_W + RATE_SHIFT + 1)'(lo) + ((COST_W + RATE_SHIFT + 1)'(hi) << RATE_HALF_W) +
        ((COST_W + RATE_SHIFT + 1)'(sse16) << RATE_SHIFT);
    return COST_W'(total >> RATE_SHIFT);
  endfunction

  function automatic logic [COST_W-1:0] scale_small(input logic [LAMBDA_FULL_W-1:0] lambda,
                                                    input logic [SMALL_RATE_W-1:0] rate);
    logic [LAMBDA_FULL_W+SMALL_RATE_W-1:0] product;
    product = (LAMBDA_FULL_W + SMALL_RATE_W)'(lambda) * (LAMBDA_FULL_W + SMALL_RATE_W)'(rate);
    return COST_W'(product >> RATE_SHIFT);
  endfunction
endpackage
