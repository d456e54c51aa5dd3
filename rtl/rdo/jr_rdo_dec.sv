// Fine decision pass. We issue every rough candidate of every PU of a quadrant as a
// decision-pass TU, level by level from 4x4 to 32x32 (the 32x32 level also runs the
// 64x64 candidates), and score the results in issue order as J = SSE << 4 plus
// lambda times the estimated rate. The mode rate of a PU uses the best modes already
// chosen for its left and above PUs of the same size, so results of one PU wait two
// cycles for the previous PU to settle. After the luma partition is known we run the
// five chroma modes of every CU and keep the cheapest.
module jr_rdo_dec
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rate_pkg::*;
  import jr_lambda_pkg::*;
#(
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTU setup
    input logic                                     i_start,
    input jr_ctx_set_t                              i_ctx,
    input logic                                     i_sdh_en,
    input logic                                     i_ts_en,
    input logic                                     i_bd10,
    input logic        [           3:0]             i_lim8_x,
    input logic        [           3:0]             i_lim8_y,
    input logic        [           1:0]             i_qg_depth,
    input logic        [QG_PER_CTU-1:0][  QP_W-1:0] i_qg_qp,
    input logic                                     i_left_avail,
    input logic                                     i_above_avail,
    input logic        [          15:0][MODE_W-1:0] i_left_modes,
    input logic        [           7:0][       1:0] i_left_depth,
    input logic        [           7:0][       1:0] i_above_depth,

    // Rough candidates
    output logic                            o_cand_rd_en,
    output logic [PU_IDX_W-1:0]             o_cand_rd_pu,
    input  logic [RDO_CAND-1:0][MODE_W-1:0] i_cand_rd_modes,

    // Decision-pass commands and their results
    output logic                           o_cmd_valid,
    output jr_blk_cmd_t                    o_cmd,
    input  logic                           i_cg_valid,
    input  jr_blk_cmd_t                    i_cg_cmd,
    input  logic        [15:0][COEF_W-1:0] i_cg_lvl,
    input  logic                           i_tu_done_valid,
    input  jr_blk_cmd_t                    i_tu_done_cmd,
    input  logic        [31:0]             i_tu_sse,

    // Decision
    output logic                          o_done,
    output logic [       3:0]             o_quad_ready,
    output logic                          o_win64,
    output logic                          o_mid_tu,
    input  logic                          i_walk_busy,
    output logic [      20:0]             o_split,
    output logic [      63:0]             o_nxn,
    output logic [     255:0][MODE_W-1:0] o_map4,
    output logic [      63:0][MODE_W-1:0] o_map8,
    output logic [      15:0][MODE_W-1:0] o_map16,
    output logic [       3:0][MODE_W-1:0] o_map32,
    output logic [MODE_W-1:0]             o_mode64,
    output logic [      63:0][       2:0] o_chroma_pm
);

  localparam int COST_W = 44;
  localparam int RATE_W = 32;
  localparam int LAMBDA_FULL_W = LAMBDA_W + 4;
  localparam int EVAL_DEPTH = 64;
  localparam int RES_DEPTH = 64;
  localparam int CHROMA_STEPS = 5;
  // Evaluation slots of a PU, padded to the slot counter's range
  localparam int SLOTS = 8;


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

  // MPM syntax rate of a mode given its neighbours (H.265 clause 8.4.2)
  function automatic logic [RATE_W-1:0] mode_rate(
      input logic [MODE_W-1:0] a, input logic [MODE_W-1:0] b, input logic [MODE_W-1:0] mode,
      input logic [CTX_STATE_W-1:0] state);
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
    if (!hit) return bin_cost(state, 1'b0) + RATE_W'(5 * 32768);
    return bin_cost(state, 1'b1) + ((index == 2'd0) ? RATE_W'(32768) : RATE_W'(2 * 32768));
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

  //--------------------------------------------------------------------------
  // Issue side
  //--------------------------------------------------------------------------
  typedef enum logic [3:0] {
    I_IDLE,
    I_CAND64,
    I_CAND64_WAIT,
    I_FIND,
    I_CAND,
    I_EVAL,
    I_BLK,
    I_LUMA_WAIT,
    I_CQ_WAIT,
    I_CFIND,
    I_CEVAL,
    I_CBLK,
    I_CHROMA_WAIT
  } issue_state_e;

  issue_state_e                                        istate_r;
  logic         [                     1:0]             chroma_q_r;
  logic                                                chroma_all_r;
  logic         [                     9:0]             luma_pending_r;
  logic                                                luma_issue;
  logic                                                luma_retire;
  logic         [                    20:0]             split_r;
  logic         [                     3:0]             quad_issue_done_r;
  logic         [                     3:0][       9:0] quad_pending_r;
  logic         [                     1:0]             quad_r;
  logic         [                     2:0]             level_r;
  logic         [                     5:0]             index_r;
  logic         [            RDO_CAND-1:0][MODE_W-1:0] cand_r;
  logic         [            RDO_CAND-1:0][MODE_W-1:0] cand64_r;
  logic         [                     2:0]             slot_r;
  logic         [                     5:0]             blk_r;
  logic                                                inside64;
  logic                                                eval_push;
  eval_t                                               eval_in;
  logic                                                eval_full;
  logic         [$clog2(EVAL_DEPTH+1)-1:0]             eval_count;
  logic                                                luma_done_r;
  logic                                                chroma_done_r;

  // Current PU
  logic         [                     7:0]             pu_z;
  logic         [                     7:0]             pu_z4;
  logic         [                     3:0]             pu_x4;
  logic         [                     3:0]             pu_y4;
  logic         [                     2:0]             pu_log2n;
  logic         [                     5:0]             pu_count;
  logic                                                pu_inside;
  logic         [                QP_W-1:0]             pu_qp;
  logic         [                QP_W-1:0]             qp0;
  logic                                                same_qp;
  logic         [                     7:0]             nxt_z;
  logic                                                nxt_inside;
  logic                                                cand_live_r;
  logic         [            RDO_CAND-1:0][MODE_W-1:0] cand_cur;
  logic                                                pref;

  // Candidates read ahead for the next PU arrive straight from the store
  assign cand_cur = cand_live_r ? i_cand_rd_modes : cand_r;

  always_comb begin
    inside64 = (i_lim8_x == 4'd8) && (i_lim8_y == 4'd8);
    case (level_r)
      3'(LVL_4):  pu_count = 6'd63;
      3'(LVL_8):  pu_count = 6'd15;
      3'(LVL_16): pu_count = 6'd3;
      default:    pu_count = 6'd0;
    endcase
    pu_z = pu_z_of(level_r, quad_r, index_r);
    nxt_z = pu_z_of(level_r, quad_r, index_r + 6'd1);
    pu_z4 = z4_of(level_r, pu_z);
    pu_x4 = x4_of(pu_z4);
    pu_y4 = y4_of(pu_z4);
    pu_log2n = level_r;
    // A PU is evaluated when its whole block lies inside the picture (8x8 for 4x4 PUs)
    pu_inside = pu_inside_of(level_r, pu_z, i_lim8_x, i_lim8_y);
    nxt_inside = pu_inside_of(level_r, nxt_z, i_lim8_x, i_lim8_y);
    pu_qp = qp_at(i_qg_qp, i_qg_depth, pu_x4[3:2], pu_y4[3:2]);
    qp0 = i_qg_qp[0];
    same_qp = (pu_qp == qp0);
  end

  // Evaluation list of the current PU: its candidates, then at 32x32 the 64x64 ones
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0][MODE_W-1:0] slot_mode;
  logic [SLOTS-1:0] slot_is32;
  logic [SLOTS-1:0] slot_in64;
  logic [SLOTS-1:0][1:0] slot_k64;
  logic [SLOTS-1:0] slot_qp0;
  logic [2:0] slot_last;
  logic [2:0] slot_next;

  // A 64x64 candidate already run as a 32x32 candidate at the same QP is shared
  logic [RDO_CAND-1:0] slot_dup;

  always_comb begin
    slot_dup = '0;
    for (int j = 0; j < RDO_CAND; j++) begin
      for (int k = 0; k < RDO_CAND; k++) begin
        if (same_qp && cand_cur[k] == cand64_r[j]) slot_dup[j] = 1'b1;
      end
    end
  end

  always_comb begin
    slot_valid = '0;
    slot_mode  = '0;
    slot_is32  = '0;
    slot_in64  = '0;
    slot_k64   = '0;
    slot_qp0   = '0;
    for (int k = 0; k < RDO_CAND; k++) begin
      slot_valid[k] = 1'b1;
      slot_mode[k]  = cand_cur[k];
      slot_is32[k]  = 1'b1;
      if (level_r == 3'(LVL_32) && inside64 && same_qp) begin
        for (int j = RDO_CAND - 1; j >= 0; j--) begin
          if (cand64_r[j] == cand_cur[k]) begin
            slot_in64[k] = 1'b1;
            slot_k64[k]  = 2'(j);
          end
        end
      end
    end
    if (level_r == 3'(LVL_32) && inside64) begin
      for (int j = 0; j < RDO_CAND; j++) begin
        slot_valid[RDO_CAND+j] = !slot_dup[j];
        slot_mode[RDO_CAND+j]  = cand64_r[j];
        slot_in64[RDO_CAND+j]  = 1'b1;
        slot_k64[RDO_CAND+j]   = 2'(j);
        slot_qp0[RDO_CAND+j]   = 1'b1;
      end
    end
    slot_last = '0;
    for (int s = 0; s < 2 * RDO_CAND; s++) begin
      if (slot_valid[s]) slot_last = 3'(s);
    end
    slot_next = slot_r + 3'd1;
    for (int s = 2 * RDO_CAND - 1; s >= 0; s--) begin
      if (s > int'(slot_r) && slot_valid[s]) slot_next = 3'(s);
    end
  end

  // Chroma walk over the decided CUs
  logic [       5:0] cz8_r;
  logic [       1:0] clog2m3;
  logic              cskip;
  logic [       1:0] cu_log2m3_r;
  logic              cu_nxn_r;
  logic [       5:0] cu_z8_r;
  logic [       2:0] cmode_r;
  logic [       1:0] ccomp_r;
  logic [       1:0] ctu_r;
  logic [MODE_W-1:0] cluma;
  logic [MODE_W-1:0] cmode_resolved;
  logic [       6:0] cz8_next;
  logic [       2:0] cx8;
  logic [       2:0] cy8;
  logic [       3:0] ctu_x4;
  logic [       3:0] ctu_y4;
  logic [       2:0] ctu_log2;
  logic              c_last_tu;
  logic [  QP_W-1:0] cu_qp;

  always_comb begin
    cx8   = {cz8_r[4], cz8_r[2], cz8_r[0]};
    cy8   = {cz8_r[5], cz8_r[3], cz8_r[1]};
    cskip = 1'b0;
    if (!o_split[0]) begin
      clog2m3 = 2'd3;
    end else if (!o_split[1+cz8_r[5:4]]) begin
      clog2m3 = 2'd2;
    end else if (!o_split[5+cz8_r[5:2]]) begin
      clog2m3 = 2'd1;
    end else begin
      clog2m3 = 2'd0;
      cskip   = ({1'b0, cx8} >= i_lim8_x) || ({1'b0, cy8} >= i_lim8_y);
    end
    cz8_next = {1'b0, cz8_r} + (7'd1 << (2 * cu_log2m3_r));

    // Luma mode of the CU, for DM and the substitution
    case (cu_log2m3_r)
      2'd3: cluma = o_mode64;
      2'd2: cluma = o_map32[cu_z8_r[5:4]];
      2'd1: cluma = o_map16[cu_z8_r[5:2]];
      default: cluma = cu_nxn_r ? o_map4[{cu_z8_r, 2'b00}] : o_map8[cu_z8_r];
    endcase
    case (cmode_r)
      3'd1: cmode_resolved = MODE_W'(MODE_PLANAR);
      3'd2: cmode_resolved = MODE_W'(MODE_VER);
      3'd3: cmode_resolved = MODE_W'(MODE_HOR);
      3'd4: cmode_resolved = MODE_W'(MODE_DC);
      default: cmode_resolved = cluma;
    endcase
    if (cmode_r != 3'd0 && cmode_resolved == cluma) cmode_resolved = MODE_W'(MODE_DIAG);

    ctu_log2 = (cu_log2m3_r == 2'd3) ? 3'd4 : (cu_nxn_r ? 3'd2 : 3'(cu_log2m3_r) + 3'd2);
    ctu_x4 = {1'b0, cu_z8_r[4], cu_z8_r[2], cu_z8_r[0]} + ((cu_log2m3_r == 2'd3) ? {1'b0, ctu_r[0], 2'b00} : 4'd0);
    ctu_y4 = {1'b0, cu_z8_r[5], cu_z8_r[3], cu_z8_r[1]} + ((cu_log2m3_r == 2'd3) ? {1'b0, ctu_r[1], 2'b00} : 4'd0);
    c_last_tu = (ccomp_r == COMP_CR) && (cu_log2m3_r != 2'd3 || ctu_r == 2'd3);
    cu_qp = qp_at(i_qg_qp, i_qg_depth, {cu_z8_r[4], cu_z8_r[2]}, {cu_z8_r[5], cu_z8_r[3]});
  end

  // Commands
  jr_blk_cmd_t       cmd_cur;
  logic        [5:0] cmd_last_blk;
  logic              issue_blk;
  logic              issue_first;

  always_comb begin
    cmd_cur = '0;
    cmd_cur.recon = 1'b0;
    if (istate_r == I_CEVAL || istate_r == I_CBLK) begin
      cmd_cur.comp      = ccomp_r;
      cmd_cur.log2_size = ctu_log2;
      cmd_cur.x4        = ctu_x4;
      cmd_cur.y4        = ctu_y4;
      cmd_cur.mode      = cmode_resolved;
      cmd_cur.qp        = cu_qp;
    end else begin
      cmd_cur.comp      = COMP_Y;
      cmd_cur.log2_size = pu_log2n + 3'd2;
      cmd_cur.x4        = pu_x4;
      cmd_cur.y4        = pu_y4;
      cmd_cur.mode      = slot_mode[slot_r];
      cmd_cur.qp        = slot_qp0[slot_r] ? qp0 : pu_qp;
    end
    cmd_cur.blk = blk_r;
    cmd_last_blk = 6'((7'd1 << (2 * (cmd_cur.log2_size - 3'd2))) - 7'd1);
    issue_first = (istate_r == I_EVAL || istate_r == I_CEVAL) && !eval_full && !i_walk_busy &&
        (eval_count < ($clog2(EVAL_DEPTH + 1))'(EVAL_DEPTH - 4));
    issue_blk = issue_first || istate_r == I_BLK || istate_r == I_CBLK;
  end

  always_comb begin
    eval_push = issue_first;
    eval_in   = '0;
    if (istate_r == I_CEVAL) begin
      eval_in.chroma    = 1'b1;
      eval_in.cmode     = cmode_r;
      eval_in.comp      = ccomp_r;
      eval_in.tu        = ctu_r;
      eval_in.last_tu   = c_last_tu;
      eval_in.last_mode = c_last_tu && (cmode_r == 3'(CHROMA_STEPS - 1));
      eval_in.cu_log2m3 = cu_log2m3_r;
      eval_in.cu_nxn    = cu_nxn_r;
      eval_in.cu_z8     = cu_z8_r;
      eval_in.qp        = cu_qp;
      eval_in.mode      = cmode_resolved;
      eval_in.quad      = chroma_all_r ? 2'd0 : chroma_q_r;
    end else begin
      eval_in.level       = level_r;
      eval_in.pu          = pu_z;
      eval_in.mode        = slot_mode[slot_r];
      eval_in.first_of_pu = (slot_r == '0);
      eval_in.last_of_pu  = (slot_r == slot_last);
      eval_in.is32        = slot_is32[slot_r];
      eval_in.in64        = slot_in64[slot_r];
      eval_in.k64         = slot_k64[slot_r];
      eval_in.qp          = slot_qp0[slot_r] ? qp0 : pu_qp;
      eval_in.pu_qp       = pu_qp;
      eval_in.quad        = quad_r;
    end
  end

  logic rd_cand;

  always_comb begin
    rd_cand = 1'b0;
    o_cand_rd_pu = '0;
    if (istate_r == I_CAND64) begin
      rd_cand = 1'b1;
      o_cand_rd_pu = PU_IDX_W'(340);
    end else if (istate_r == I_FIND && pu_inside) begin
      rd_cand = 1'b1;
      o_cand_rd_pu = pu_index(level_r, pu_z);
    end else if (pref) begin
      rd_cand = 1'b1;
      o_cand_rd_pu = pu_index(level_r, nxt_z);
    end
  end

  assign o_cand_rd_en = rd_cand;

  // After a chroma walk: the next luma quadrant, the last decisions, or the end
  issue_state_e after_chroma;
  logic         resume_luma;

  logic         chroma_walk_end;

  always_comb begin
    chroma_walk_end = 1'b0;
    if (istate_r == I_CFIND && cskip) begin
      chroma_walk_end = chroma_all_r ? cz8_r == 6'd63 : cz8_r[3:0] == 4'd15;
    end
    if ((istate_r == I_CEVAL || istate_r == I_CBLK) && issue_blk && blk_r == cmd_last_blk && c_last_tu &&
        cmode_r == 3'(CHROMA_STEPS - 1)) begin
      chroma_walk_end = cz8_next[6] || (!chroma_all_r && cz8_next[5:4] != chroma_q_r);
    end
  end

  always_comb begin
    resume_luma = 1'b0;
    if (chroma_all_r || chroma_q_r == 2'd3) begin
      after_chroma = I_CHROMA_WAIT;
    end else if (quad_r == 2'd3) begin
      after_chroma = I_LUMA_WAIT;
    end else begin
      after_chroma = I_FIND;
      resume_luma  = 1'b1;
    end
  end

  // Next PU or level inside the quadrant, then the next quadrant
  logic pu_advance;
  logic pu_wrap;

  always_comb begin
    pu_advance = (istate_r == I_FIND && !pu_inside) ||
        ((istate_r == I_EVAL || istate_r == I_BLK) && issue_blk && blk_r == cmd_last_blk &&
         slot_r == slot_last);
    pu_wrap = (index_r == pu_count);
    pref = pu_advance && (istate_r == I_EVAL || istate_r == I_BLK) && !pu_wrap && nxt_inside;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      istate_r <= I_IDLE;
      quad_r   <= '0;
      level_r  <= '0;
      index_r  <= '0;
      slot_r   <= '0;
      blk_r    <= '0;
      cz8_r    <= '0;
      cmode_r  <= '0;
      ccomp_r  <= '0;
      ctu_r    <= '0;
      chroma_q_r   <= '0;
      chroma_all_r <= 1'b0;
    end else if (i_start) begin
      istate_r     <= I_CAND64;
      chroma_q_r   <= '0;
      chroma_all_r <= 1'b0;
      quad_r       <= '0;
      level_r      <= 3'(LVL_4);
      index_r      <= '0;
      slot_r       <= '0;
      blk_r        <= '0;
    end else begin
      case (istate_r)
        I_CAND64:      istate_r <= I_CAND64_WAIT;
        I_CAND64_WAIT: istate_r <= I_FIND;
        I_FIND:        if (pu_inside) istate_r <= I_CAND;
        I_CAND:        istate_r <= I_EVAL;
        I_EVAL, I_BLK: begin
          if (issue_blk) begin
            if (blk_r == cmd_last_blk) begin
              blk_r    <= '0;
              slot_r   <= slot_next;
              istate_r <= I_EVAL;
            end else begin
              blk_r    <= blk_r + 1'b1;
              istate_r <= I_BLK;
            end
          end
        end
        I_LUMA_WAIT: begin
          if (luma_done_r) begin
            istate_r     <= I_CFIND;
            chroma_all_r <= !split_r[0];
            chroma_q_r   <= 2'd3;
            cz8_r        <= split_r[0] ? 6'd48 : 6'd0;
          end
        end
        I_CQ_WAIT: begin
          if (quad_issue_done_r[chroma_q_r] && quad_pending_r[chroma_q_r] == '0) begin
            istate_r <= I_CFIND;
            cz8_r    <= {chroma_q_r, 4'd0};
          end
        end
        I_CFIND: begin
          if (cskip) begin
            cz8_r <= cz8_r + 1'b1;
            if (chroma_all_r ? cz8_r == 6'd63 : cz8_r[3:0] == 4'd15) istate_r <= after_chroma;
          end else begin
            istate_r <= I_CEVAL;
            cmode_r  <= '0;
            ccomp_r  <= COMP_CB;
            ctu_r    <= '0;
          end
        end
        I_CEVAL, I_CBLK: begin
          if (issue_blk) begin
            if (blk_r == cmd_last_blk) begin
              blk_r    <= '0;
              istate_r <= I_CEVAL;
              if (c_last_tu) begin
                ccomp_r <= COMP_CB;
                ctu_r   <= '0;
                if (cmode_r == 3'(CHROMA_STEPS - 1)) begin
                  cz8_r <= cz8_next[5:0];
                  istate_r <= (cz8_next[6] || (!chroma_all_r && cz8_next[5:4] != chroma_q_r)) ?
                      after_chroma : I_CFIND;
                end else begin
                  cmode_r <= cmode_r + 1'b1;
                end
              end else if (cu_log2m3_r == 2'd3) begin
                if (ctu_r == 2'd3) begin
                  ccomp_r <= COMP_CR;
                  ctu_r   <= '0;
                end else begin
                  ctu_r <= ctu_r + 1'b1;
                end
              end else begin
                ccomp_r <= COMP_CR;
              end
            end else begin
              blk_r    <= blk_r + 1'b1;
              istate_r <= I_CBLK;
            end
          end
        end
        I_CHROMA_WAIT: if (chroma_done_r) istate_r <= I_IDLE;
        default:       ;
      endcase

      // Back to luma after the chroma of the previous quadrant
      if (chroma_walk_end && resume_luma) begin
        quad_r  <= quad_r + 1'b1;
        level_r <= 3'(LVL_4);
        index_r <= '0;
      end

      // PU, level and quadrant walk
      if (pu_advance) begin
        slot_r <= '0;
        if (!pu_wrap) begin
          index_r  <= index_r + 1'b1;
          istate_r <= pref ? I_EVAL : I_FIND;
        end else begin
          index_r <= '0;
          if (level_r != 3'(LVL_32)) begin
            level_r  <= level_r + 1'b1;
            istate_r <= I_FIND;
          end else if (quad_r == 2'd0) begin
            level_r  <= 3'(LVL_4);
            quad_r   <= quad_r + 1'b1;
            istate_r <= I_FIND;
          end else begin
            // Chroma of the previous quadrant goes between the luma quadrants
            chroma_q_r <= quad_r - 2'd1;
            istate_r   <= I_CQ_WAIT;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (istate_r == I_CAND64_WAIT) begin
      cand64_r <= i_cand_rd_modes;
    end
    if (istate_r == I_CAND || cand_live_r) begin
      cand_r <= i_cand_rd_modes;
    end
    if (istate_r == I_CFIND && !cskip) begin
      cu_log2m3_r <= clog2m3;
      cu_nxn_r    <= (clog2m3 == 2'd0) && o_nxn[cz8_r];
      cu_z8_r     <= cz8_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_live_r <= 1'b0;
    end else begin
      cand_live_r <= pref;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cmd_valid <= 1'b0;
    end else begin
      o_cmd_valid <= issue_blk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_blk) begin
      o_cmd <= cmd_cur;
    end
  end

  //--------------------------------------------------------------------------
  // Results: rate and SSE of each evaluation, in issue order
  //--------------------------------------------------------------------------
  logic              rate_valid;
  logic              rate_recon;
  logic              rate_cbf;
  logic [RATE_W-1:0] rate_bits;

  jr_rate u_rate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (i_ctx),
      .i_sdh_en  (i_sdh_en),
      .i_ts_en   (i_ts_en),
      .i_cg_valid(i_cg_valid),
      .i_cg_cmd  (i_cg_cmd),
      .i_cg_lvl  (i_cg_lvl),
      .o_valid   (rate_valid),
      .o_tag     (),
      .o_recon   (rate_recon),
      .o_cbf     (rate_cbf),
      .o_bits    (rate_bits)
  );

  eval_t            eval_head;
  logic             eval_empty;
  logic  [RATE_W:0] rate_head;
  logic             rate_empty;
  logic             rate_full;
  logic  [    31:0] sse_head;
  logic             sse_empty;
  logic             sse_full;
  logic             take;

  jr_fifo #(
      .DEPTH(EVAL_DEPTH),
      .WIDTH($bits(eval_t))
  ) u_eval_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (eval_push),
      .i_data (eval_in),
      .o_full (eval_full),
      .i_pop  (take),
      .o_data (eval_head),
      .o_empty(eval_empty),
      .o_count(eval_count)
  );

  jr_fifo #(
      .DEPTH(RES_DEPTH),
      .WIDTH(RATE_W + 1)
  ) u_rate_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rate_valid && !rate_recon),
      .i_data ({rate_cbf, rate_bits}),
      .o_full (rate_full),
      .i_pop  (take),
      .o_data (rate_head),
      .o_empty(rate_empty),
      .o_count()
  );

  jr_fifo #(
      .DEPTH(RES_DEPTH),
      .WIDTH(32)
  ) u_sse_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_tu_done_valid && !i_tu_done_cmd.recon),
      .i_data (i_tu_sse),
      .o_full (sse_full),
      .i_pop  (take),
      .o_data (sse_head),
      .o_empty(sse_empty),
      .o_count()
  );

  // Stage A: rates of one evaluation. A PU end in B or C holds the next PU back,
  // because its mode rate reads the best modes that C writes.
  logic               a_busy;
  logic               b_valid_r;
  logic               c_valid_r;
  eval_t              b_eval_r;
  eval_t              c_eval_r;

  // Only the PU just before in z-order can still be open, and only as a left or
  // above neighbour. In C its best mode is forwarded, in B the PU waits a cycle.
  logic  [MODE_W-1:0] c_best_mode;
  logic  [       7:0] a_left_pu;
  logic  [       7:0] a_above_pu;
  logic               a_has_left;
  logic               a_has_above;
  logic               b_open;
  logic               c_open;
  logic               fwd_left;
  logic               fwd_above;

  always_comb begin
    a_left_pu = 8'(zorder16(
      x4_of(
        z4_of(eval_head.level, eval_head.pu)
      ) - 4'd1,
      y4_of(
        z4_of(eval_head.level, eval_head.pu))
    ) >> (2 * eval_head.level));
    a_above_pu = 8'(zorder16(
      x4_of(
        z4_of(eval_head.level, eval_head.pu)
      ),
      y4_of(
        z4_of(eval_head.level, eval_head.pu)) - 4'd1
    ) >> (2 * eval_head.level));
    a_has_left = (x4_of(z4_of(eval_head.level, eval_head.pu)) != '0);
    a_has_above = (y4_of(z4_of(eval_head.level, eval_head.pu)) != '0);
    b_open = b_valid_r && b_eval_r.last_of_pu && !b_eval_r.chroma && !eval_head.chroma &&
        b_eval_r.level == eval_head.level && b_eval_r.level != 3'(LVL_64);
    c_open = c_valid_r && c_eval_r.last_of_pu && !c_eval_r.chroma && !eval_head.chroma &&
        c_eval_r.level == eval_head.level && c_eval_r.level != 3'(LVL_64);
    a_busy = b_open && ((a_has_left && b_eval_r.pu == a_left_pu) || (a_has_above && b_eval_r.pu == a_above_pu));
    fwd_left = c_open && a_has_left && c_eval_r.pu == a_left_pu;
    fwd_above = c_open && a_has_above && c_eval_r.pu == a_above_pu;
  end

  assign take = !eval_empty && !rate_empty && !sse_empty && !a_busy;

  // Decided state
  logic [     255:0][MODE_W-1:0] map4_r;
  logic [      63:0][MODE_W-1:0] map8_r;
  logic [      15:0][MODE_W-1:0] map16_r;
  logic [       3:0][MODE_W-1:0] map32_r;

  logic [MODE_W-1:0]             a_left;
  logic [MODE_W-1:0]             a_above;
  logic [       7:0]             a_z4;
  logic [       3:0]             a_x4;
  logic [       3:0]             a_y4;
  logic [       7:0]             a_left_z4;
  logic [       7:0]             a_above_z4;
  logic [RATE_W-1:0]             a_resid;
  logic                          a_cbf;
  logic [RATE_W-1:0]             a_rate_main;
  logic [RATE_W-1:0]             a_rate64;
  logic [RATE_W-1:0]             a_rate_struct0;
  logic [RATE_W-1:0]             a_rate_struct1;
  logic [RATE_W-1:0]             a_mode64;
  logic [       1:0]             a_depth;
  logic [       1:0]             a_split_ctx;
  logic [       7:0]             cbf_mask_r;
  logic [       7:0]             a_cbf_mask;
  logic [RATE_W-1:0]             racc_r;
  logic [RATE_W-1:0]             a_racc;
  logic [RATE_W-1:0]             a_cbf_chroma;
  logic [RATE_W-1:0]             a_cmode_rate;
  logic [       1:0]             a_split_ctx_64;
  logic [COST_W-1:0]             s64_split0_r;
  logic [COST_W-1:0]             s64_split1_r;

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

  always_comb begin
    a_z4 = z4_of(eval_head.level, eval_head.pu);
    a_x4 = x4_of(a_z4);
    a_y4 = y4_of(a_z4);
    a_left_z4 = zorder16(a_x4 - 4'd1, a_y4);
    a_above_z4 = zorder16(a_x4, a_y4 - 4'd1);
    if (fwd_left) begin
      a_left = c_best_mode;
    end else if (a_x4 != '0) begin
      a_left = map_at(eval_head.level, a_left_z4, map4_r, map8_r, map16_r, map32_r);
    end else begin
      a_left = i_left_avail ? i_left_modes[a_y4] : MODE_W'(MODE_DC);
    end
    a_above = fwd_above ? c_best_mode : (a_y4 != '0) ?
        map_at(eval_head.level, a_above_z4, map4_r, map8_r, map16_r, map32_r) : MODE_W'(MODE_DC);
    a_resid = rate_head[RATE_W-1:0];
    a_cbf = rate_head[RATE_W];

    // Split flag context: only neighbours outside the CTU can be deeper
    a_depth = (eval_head.level == 3'(LVL_32)) ? 2'd1 : 2'd2;
    a_split_ctx = '0;
    if (a_x4 == '0 && i_left_avail && i_left_depth[a_y4[3:1]] > a_depth) a_split_ctx += 2'd1;
    if (a_y4 == '0 && i_above_avail && i_above_depth[a_x4[3:1]] > a_depth) a_split_ctx += 2'd1;

    a_rate_main = a_resid +
        bin_cost(i_ctx[CTX_CBF_LUMA+((eval_head.level==3'(LVL_4))?0 : 1)], a_cbf) +
        mode_rate(a_left, a_above, eval_head.mode, i_ctx[CTX_PREV_INTRA]);

    // Structure rates, kept apart from the candidate and converted on their own
    a_rate_struct0 = '0;
    a_rate_struct1 = '0;
    case (eval_head.level)
      3'(LVL_8): begin
        a_rate_struct0 = bin_cost(i_ctx[CTX_PART_MODE], 1'b1);
        a_rate_struct1 = bin_cost(i_ctx[CTX_PART_MODE], 1'b0);
      end
      3'(LVL_16), 3'(LVL_32): begin
        a_rate_struct0 = bin_cost(i_ctx[CTX_SPLIT_CU+int'(a_split_ctx)], 1'b0);
        a_rate_struct1 = bin_cost(i_ctx[CTX_SPLIT_CU+int'(a_split_ctx)], 1'b1);
      end
      default: ;
    endcase

    // 64x64 share of a quadrant; the mode rate is converted once for the whole CU
    a_mode64 = mode_rate(
      i_left_avail ? i_left_modes[0] : MODE_W'(MODE_DC),
      MODE_W'(MODE_DC),
      eval_head.mode,
      i_ctx[CTX_PREV_INTRA]
    );
    a_rate64 = a_resid + bin_cost(i_ctx[CTX_CBF_LUMA], a_cbf);

    // Chroma: residual rates add up over the TUs of one mode
    a_racc = (eval_head.comp == COMP_CB && eval_head.tu == 2'd0 ? '0 : racc_r) + a_resid;
    a_cbf_mask = (eval_head.comp == COMP_CB && eval_head.tu == 2'd0) ? '0 : cbf_mask_r;
    a_cbf_mask[{eval_head.comp==COMP_CR, eval_head.tu}] = a_cbf;
    if (eval_head.cu_log2m3 == 2'd3) begin
      a_cbf_chroma = bin_cost(i_ctx[CTX_CBF_CHROMA], a_cbf_mask[3:0] != '0) +
          bin_cost(i_ctx[CTX_CBF_CHROMA], a_cbf_mask[7:4] != '0);
      for (int t = 0; t < 4; t++) begin
        if (a_cbf_mask[3:0] != '0) a_cbf_chroma += bin_cost(i_ctx[CTX_CBF_CHROMA+1], a_cbf_mask[t]);
        if (a_cbf_mask[7:4] != '0)
          a_cbf_chroma += bin_cost(i_ctx[CTX_CBF_CHROMA+1], a_cbf_mask[4+t]);
      end
    end else begin
      a_cbf_chroma = bin_cost(i_ctx[CTX_CBF_CHROMA], a_cbf_mask[0]) +
          bin_cost(i_ctx[CTX_CBF_CHROMA], a_cbf_mask[4]);
    end
    a_cmode_rate = (eval_head.cmode == 3'd0) ? bin_cost(i_ctx[CTX_CHROMA_MODE], 1'b0) :
        bin_cost(i_ctx[CTX_CHROMA_MODE], 1'b1) + RATE_W'(2 * 32768);
    if (eval_head.chroma) begin
      a_rate_main = a_racc + a_cbf_chroma + a_cmode_rate;
    end
  end

  // Split context of the 64x64 node: depth 0, left and above CTUs
  always_comb begin
    a_split_ctx_64 = '0;
    if (i_left_avail && i_left_depth[0] != 2'd0) a_split_ctx_64 += 2'd1;
    if (i_above_avail && i_above_depth[0] != 2'd0) a_split_ctx_64 += 2'd1;
  end

  always_ff @(posedge i_clk) begin
    if (take && eval_head.chroma) begin
      racc_r     <= a_racc;
      cbf_mask_r <= a_cbf_mask;
    end
  end

  // Stage B: lambda products
  logic [       RATE_W-1:0] b_rate_main_r;
  logic [       RATE_W-1:0] b_rate64_r;
  logic [       RATE_W-1:0] b_rate_mode64_r;
  logic [       RATE_W-1:0] b_rate_s0_r;
  logic [       RATE_W-1:0] b_rate_s1_r;
  logic [       RATE_W-1:0] b_rate_s64_0_r;
  logic [       RATE_W-1:0] b_rate_s64_1_r;
  logic [             31:0] b_sse_r;
  logic [LAMBDA_FULL_W-1:0] b_lambda_r;
  logic [LAMBDA_FULL_W-1:0] b_lambda0_r;
  logic [LAMBDA_FULL_W-1:0] b_lambda_pu_r;
  logic [       COST_W-1:0] b_sse_acc_r;
  logic [       COST_W-1:0] sse_acc_r;
  logic [       COST_W-1:0] a_sse_acc;

  always_comb begin
    a_sse_acc = ((eval_head.comp == COMP_CB && eval_head.tu == 2'd0) ? '0 : sse_acc_r) + COST_W'(sse_head);
  end

  always_ff @(posedge i_clk) begin
    if (take && eval_head.chroma) begin
      sse_acc_r <= a_sse_acc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      b_eval_r        <= eval_head;
      b_rate_main_r   <= a_rate_main;
      b_rate64_r      <= a_rate64;
      b_rate_mode64_r <= a_mode64;
      b_rate_s0_r     <= a_rate_struct0;
      b_rate_s1_r     <= a_rate_struct1;
      b_rate_s64_0_r  <= bin_cost(i_ctx[CTX_SPLIT_CU+int'(a_split_ctx_64)], 1'b0);
      b_rate_s64_1_r  <= bin_cost(i_ctx[CTX_SPLIT_CU+int'(a_split_ctx_64)], 1'b1);
      b_sse_r         <= sse_head;
      b_sse_acc_r     <= a_sse_acc;
      b_lambda_r      <= lambda_of(eval_head.qp, i_bd10);
      b_lambda0_r     <= lambda_of(qp0, i_bd10);
      b_lambda_pu_r   <= lambda_of(eval_head.pu_qp, i_bd10);
    end
  end

  // Stage C: costs and decisions
  logic [COST_W-1:0] c_j_r;
  logic [COST_W-1:0] c_j64_r;
  logic [COST_W-1:0] c_m64_r;
  logic [COST_W-1:0] c_s0_r;
  logic [COST_W-1:0] c_s1_r;
  logic [COST_W-1:0] c_s64_0_r;
  logic [COST_W-1:0] c_s64_1_r;
  logic [COST_W-1:0] b_j;
  logic [COST_W-1:0] b_j64;

  function automatic logic [COST_W-1:0] scale(input logic [LAMBDA_FULL_W-1:0] lambda,
                                              input logic [RATE_W-1:0] rate);
    logic [LAMBDA_FULL_W+RATE_W-1:0] product;
    product = LAMBDA_FULL_W'(lambda) * (LAMBDA_FULL_W + RATE_W)'(rate);
    return COST_W'(product >> 19);
  endfunction

  always_comb begin
    b_j = (b_eval_r.chroma ? (b_sse_acc_r << 4) : (COST_W'(b_sse_r) << 4)) +
        scale(b_lambda_r, b_rate_main_r);
    b_j64 = (COST_W'(b_sse_r) << 4) + scale(b_lambda0_r, b_rate64_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_eval_r <= b_eval_r;
      c_j_r    <= b_j;
      c_j64_r  <= b_j64;
      c_m64_r   <= scale(b_lambda0_r, b_rate_mode64_r);
      c_s0_r    <= scale(b_lambda_pu_r, b_rate_s0_r);
      c_s1_r    <= scale(b_lambda_pu_r, b_rate_s1_r);
      c_s64_0_r <= scale(b_lambda0_r, b_rate_s64_0_r);
      c_s64_1_r <= scale(b_lambda0_r, b_rate_s64_1_r);
    end
  end

  // PU best, children sums and level decisions
  logic [  COST_W-1:0]             best_cost_r;
  logic [  MODE_W-1:0]             best_mode_r;
  logic [  COST_W-1:0]             c_best_cost;
  logic [        63:0][COST_W-1:0] sum4_r;
  logic [        63:0][COST_W-1:0] cost8_r;
  logic [        15:0][COST_W-1:0] cost16_r;
  logic [         3:0][COST_W-1:0] cost32_r;
  logic [RDO_CAND-1:0][COST_W-1:0] part64_r;
  logic [RDO_CAND-1:0][MODE_W-1:0] mode64_r;
  logic [         5:0]             c_z8;
  logic [         3:0]             c_z16;
  logic [         1:0]             c_q;
  logic [  COST_W-1:0]             c_children;
  logic [  COST_W-1:0]             c_whole;
  logic                            c_take_split;
  logic [         7:0]             c_z4;

  always_comb begin
    c_best_cost = best_cost_r;
    c_best_mode = best_mode_r;
    if (c_eval_r.is32 || c_eval_r.level != 3'(LVL_32)) begin
      if (c_eval_r.first_of_pu || c_j_r < best_cost_r) begin
        c_best_cost = c_j_r;
        c_best_mode = c_eval_r.mode;
      end
    end
    c_z4  = z4_of(c_eval_r.level, c_eval_r.pu);
    c_z8  = c_z4[7:2];
    c_z16 = c_z4[7:4];
    c_q   = c_z4[7:6];
    case (c_eval_r.level)
      3'(LVL_8): c_children = sum4_r[c_z8];
      3'(LVL_16):
      c_children = cost8_r[{c_z16, 2'd0}] + cost8_r[{c_z16, 2'd1}] + cost8_r[{c_z16, 2'd2}] +
          cost8_r[{c_z16, 2'd3}];
      default:
      c_children = cost16_r[{c_q, 2'd0}] + cost16_r[{c_q, 2'd1}] + cost16_r[{c_q, 2'd2}] +
          cost16_r[{c_q, 2'd3}];
    endcase
    // NxN and a split need strictly lower, so ties stay unsplit
    c_whole = c_best_cost + c_s0_r;
    c_take_split = (c_children + c_s1_r) < c_whole;
  end

  // Chroma best
  logic [COST_W-1:0]      cbest_cost_r;
  logic [       2:0]      cbest_mode_r;

  // Per-level bookkeeping; a crossing node is split and a node outside is never read
  logic [      63:0]      nxn_r;
  logic [MODE_W-1:0]      mode64_best_r;
  logic [      63:0][2:0] chroma_pm_r;

  logic [COST_W-1:0]      best64;
  logic [       1:0]      best64_k;
  logic [COST_W-1:0]      quads_sum;

  always_comb begin
    best64   = part64_r[0];
    best64_k = '0;
    for (int k = 1; k < RDO_CAND; k++) begin
      if (part64_r[k] < best64) begin
        best64   = part64_r[k];
        best64_k = 2'(k);
      end
    end
    quads_sum = cost32_r[0] + cost32_r[1] + cost32_r[2] + cost32_r[3];
  end

  // Implicit splits of the CTU
  logic [20:0] edge_split;

  always_comb begin
    edge_split[0] = !(i_lim8_x == 4'd8 && i_lim8_y == 4'd8);
    for (int q = 0; q < 4; q++) begin
      edge_split[1+q] = !((4 * (q % 2) + 4 <= int'(i_lim8_x)) && (4 * (q / 2) + 4 <= int'(i_lim8_y)));
    end
    for (int i = 0; i < 16; i++) begin
      edge_split[5+i] = !((4 * ((i >> 2) & 1) + 2 * (i & 1) + 2 <= int'(i_lim8_x)) &&
          (4 * ((i >> 3) & 1) + 2 * ((i >> 1) & 1) + 2 <= int'(i_lim8_y)));
    end
  end

  // Evaluations outstanding per quadrant; a quadrant is ready for reconstruction
  // once its chroma walk has been issued and every chroma evaluation of it is back
  logic [3:0][9:0] chroma_pend_r;
  logic [3:0]      chroma_walked_r;
  logic [3:0]      quad_ready_r;
  logic            chroma_issue;
  logic            chroma_retire;
  logic            win64;

  assign chroma_issue  = eval_push && eval_in.chroma;
  assign chroma_retire = c_valid_r && c_eval_r.chroma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_issue_done_r <= '0;
      quad_pending_r    <= '0;
      chroma_pend_r     <= '0;
      chroma_walked_r   <= '0;
      quad_ready_r      <= '0;
      o_win64           <= 1'b0;
    end else begin
      o_win64 <= win64;
      if (i_start) begin
        quad_issue_done_r <= '0;
        chroma_walked_r   <= '0;
        quad_ready_r      <= '0;
      end else if (win64) begin
        chroma_walked_r <= '0;
        quad_ready_r    <= '0;
      end else begin
        if (pu_advance && pu_wrap && level_r == 3'(LVL_32)) quad_issue_done_r[quad_r] <= 1'b1;
        if (chroma_walk_end) begin
          if (chroma_all_r) chroma_walked_r <= 4'b1111;
          else chroma_walked_r[chroma_q_r] <= 1'b1;
        end
        if (chroma_all_r) begin
          if (chroma_walked_r == 4'b1111 && chroma_pend_r == '0) quad_ready_r <= 4'b1111;
        end else begin
          for (int q = 0; q < 4; q++) begin
            if (chroma_walked_r[q] && chroma_pend_r[q] == '0) quad_ready_r[q] <= 1'b1;
          end
        end
      end
      for (int q = 0; q < 4; q++) begin
        if ((luma_issue && eval_in.quad == 2'(q)) != (luma_retire && c_eval_r.quad == 2'(q))) begin
          quad_pending_r[q] <= (luma_issue && eval_in.quad == 2'(q)) ? quad_pending_r[q] + 1'b1 :
              quad_pending_r[q] - 1'b1;
        end
        if ((chroma_issue && eval_in.quad == 2'(q)) != (chroma_retire && c_eval_r.quad == 2'(q))) begin
          chroma_pend_r[q] <= (chroma_issue && eval_in.quad == 2'(q)) ? chroma_pend_r[q] + 1'b1 :
              chroma_pend_r[q] - 1'b1;
        end
      end
    end
  end

  assign o_quad_ready = quad_ready_r;
  assign o_mid_tu = (istate_r == I_BLK) || (istate_r == I_CBLK);

  assign win64 = (istate_r == I_LUMA_WAIT) && luma_pending_r == '0 && !luma_issue && !luma_done_r &&
      !edge_split[0] && (best64 + s64_split0_r <= quads_sum + s64_split1_r);

  // Luma evaluations still outstanding

  assign luma_issue = eval_push && !eval_in.chroma;
  assign luma_retire = c_valid_r && !c_eval_r.chroma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_pending_r <= '0;
    end else if (luma_issue != luma_retire) begin
      luma_pending_r <= luma_issue ? luma_pending_r + 1'b1 : luma_pending_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_done_r   <= 1'b0;
      chroma_done_r <= 1'b0;
      o_done        <= 1'b0;
      split_r       <= '0;
      nxn_r         <= '0;
    end else if (i_start) begin
      luma_done_r   <= 1'b0;
      chroma_done_r <= 1'b0;
      o_done        <= 1'b0;
      split_r       <= edge_split | 21'd1;
      nxn_r         <= '0;
    end else begin
      // Luma is settled once every evaluation has retired after the walk ended
      if (istate_r == I_LUMA_WAIT && luma_pending_r == '0 && !luma_issue && !luma_done_r) begin
        luma_done_r <= 1'b1;
        // A tie goes to the 64x64 CU
        if (win64) begin
          split_r <= '0;
        end
      end
      if (istate_r == I_CHROMA_WAIT && !b_valid_r && !c_valid_r && eval_empty) begin
        chroma_done_r <= 1'b1;
        o_done <= 1'b1;
      end
      if (c_valid_r && !c_eval_r.chroma && c_eval_r.last_of_pu) begin
        case (c_eval_r.level)
          3'(LVL_8): if (c_take_split) nxn_r[c_z8] <= 1'b1;
          3'(LVL_16): split_r[5+c_z16] <= c_take_split;
          3'(LVL_32): begin
            split_r[1+c_q] <= c_take_split;
            // Nodes inside a CU carry no split
            if (!c_take_split) begin
              for (int i = 0; i < 4; i++) split_r[5+4*c_q+i] <= 1'b0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && !c_eval_r.chroma) begin
      best_cost_r <= c_best_cost;
      best_mode_r <= c_best_mode;
      if (c_eval_r.in64) begin
        part64_r[c_eval_r.k64] <= (c_eval_r.pu[1:0] == 2'd0 ? c_m64_r : part64_r[c_eval_r.k64]) +
            c_j64_r;
        mode64_r[c_eval_r.k64] <= c_eval_r.mode;
        s64_split0_r <= c_s64_0_r;
        s64_split1_r <= c_s64_1_r;
      end
      if (c_eval_r.last_of_pu) begin
        case (c_eval_r.level)
          3'(LVL_4): begin
            map4_r[c_z4] <= c_best_mode;
            sum4_r[c_z8] <= ((c_z4[1:0] == 2'd0) ? '0 : sum4_r[c_z8]) + c_best_cost;
          end
          3'(LVL_8): begin
            map8_r[c_z8]  <= c_best_mode;
            cost8_r[c_z8] <= c_take_split ? c_children + c_s1_r : c_whole;
          end
          3'(LVL_16): begin
            map16_r[c_z16]  <= c_best_mode;
            cost16_r[c_z16] <= c_take_split ? c_children + c_s1_r : c_whole;
          end
          default: begin
            map32_r[c_q]  <= c_best_mode;
            cost32_r[c_q] <= c_take_split ? c_children + c_s1_r : c_whole;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (istate_r == I_LUMA_WAIT && luma_pending_r == '0 && !luma_issue && !luma_done_r) begin
      mode64_best_r <= mode64_r[best64_k];
    end
  end

  // Chroma decision per CU, the earlier mode on a tie
  logic [COST_W-1:0] c_cbest_cost;
  logic [       2:0] c_cbest_mode;

  always_comb begin
    c_cbest_cost = cbest_cost_r;
    c_cbest_mode = cbest_mode_r;
    if (c_eval_r.cmode == 3'd0 || c_j_r < cbest_cost_r) begin
      c_cbest_cost = c_j_r;
      c_cbest_mode = c_eval_r.cmode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && c_eval_r.chroma && c_eval_r.last_tu) begin
      cbest_cost_r <= c_cbest_cost;
      cbest_mode_r <= c_cbest_mode;
      if (c_eval_r.last_mode) begin
        chroma_pm_r[c_eval_r.cu_z8] <= (c_cbest_mode == 3'd0) ? 3'd4 : c_cbest_mode - 3'd1;
      end
    end
  end

  assign o_split     = split_r;
  assign o_nxn       = nxn_r;
  assign o_map4      = map4_r;
  assign o_map8      = map8_r;
  assign o_map16     = map16_r;
  assign o_map32     = map32_r;
  assign o_mode64    = mode64_best_r;
  assign o_chroma_pm = chroma_pm_r;

`ifndef SYNTHESIS
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rate_full && rate_valid && !rate_recon) && !(sse_full && i_tu_done_valid && !i_tu_done_cmd.recon))
  else $error("jr_rdo_dec: result queue overflow");
  a_eval_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eval_push |-> !eval_full)
  else $error("jr_rdo_dec: evaluation queue overflow");
`endif
endmodule
