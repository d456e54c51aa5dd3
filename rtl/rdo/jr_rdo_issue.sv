// Issue side of the decision pass. jr_rdo_pick offers the next ready PU in dependency
// order, and we send its candidates to the datapath back to back: the rough ones, the
// first MPM where the rough list lacks it, and at 32x32 the 64x64 candidates that the
// quadrant does not share. A quadrant's chroma walk goes out as soon as its luma is
// settled, quadrant 3's (or the whole CTU's) after the 64x64 comparison.
module jr_rdo_issue
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rdo_dec_pkg::*;
#(
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTU setup
    input logic                                  i_start,
    input logic       [           3:0]           i_lim8_x,
    input logic       [           3:0]           i_lim8_y,
    input logic       [           1:0]           i_qg_depth,
    input logic       [QG_PER_CTU-1:0][QP_W-1:0] i_qg_qp,
    input work_plan_t                            i_plan,
    input logic                                  i_left_avail,
    input logic       [          15:0][MODE_W-1:0] i_left_modes,

    // Rough candidates
    output logic                            o_cand_rd_en,
    output logic [PU_IDX_W-1:0]             o_cand_rd_pu,
    input  logic [RDO_CAND-1:0][MODE_W-1:0] i_cand_rd_modes,

    // Commands to the datapath
    output logic        o_cmd_valid,
    output jr_blk_cmd_t o_cmd,
    input  logic        i_walk_busy,
    output logic        o_mid_tu,

    // Evaluations to the scoring side
    output logic                     o_eval_push,
    output eval_t                    o_eval_in,
    input  logic                     i_eval_full,
    input  logic  [EVAL_COUNT_W-1:0] i_eval_count,

    // Walk state for the scoring side
    output logic       o_luma_wait,
    output logic       o_chroma_wait,
    output logic       o_chroma_walk_end,
    output logic       o_chroma_all,
    output logic [1:0] o_chroma_q,

    // Blocks the 64x64 reuse saved in this CTU
    output logic [REUSE_W-1:0] o_reuse_blocks,

    // 64x64 candidates that the plan keeps
    output logic [RDO_CAND-1:0] o_keep64,

    // Edges of a decided PU written, in the order the PUs were issued
    input logic i_sd_done,

    // Decision so far
    input logic                          i_luma_done,
    input logic                          i_chroma_done,
    input logic [       3:0][       9:0] i_quad_pending,
    input logic [      20:0]             i_split,
    input logic [      63:0]             i_nxn,
    input logic [     255:0][MODE_W-1:0] i_map4,
    input logic [      63:0][MODE_W-1:0] i_map8,
    input logic [      15:0][MODE_W-1:0] i_map16,
    input logic [       3:0][MODE_W-1:0] i_map32,
    input logic [MODE_W-1:0]             i_mode64
);

  // Evaluation slots of a PU (its own candidates, then the 64x64 ones), padded to the
  // slot counter's range
  localparam int OWN = RDO_CAND + MPM_CAND;
  localparam int SLOTS = 16;

  // Tag context of a block whose edges jr_recon_sd need not keep
  localparam logic [1:0] NO_CAPTURE = 2'd3;

  typedef enum logic [3:0] {
    I_IDLE,
    I_CAND64,
    I_CAND64_WAIT,
    I_SELECT,
    I_EVAL,
    I_BLK,
    I_LUMA_WAIT,
    I_CFIND,
    I_CEVAL,
    I_CBLK,
    I_CHROMA_WAIT
  } issue_state_e;

  issue_state_e                                          istate_r;
  logic         [         1:0]                           chroma_q_r;
  logic         [         1:0]                           chroma_next_r;
  logic                                                  chroma_all_r;
  logic         [         2:0]                           level_r;
  logic         [         7:0]                           pu_r;
  logic         [         1:0]                           ctx_r;
  logic         [RDO_CAND-1:0][  MODE_W-1:0]             cand_r;
  logic         [RDO_CAND-1:0][  MODE_W-1:0]             cand64_r;
  logic         [         3:0]                           slot_r;
  logic         [         5:0]                           blk_r;
  logic                                                  inside64;

  // CTU setup: the 64x64 and 32x32 lists and the work plan
  logic         [         3:0][RDO_CAND-1:0][MODE_W-1:0] cand32_r;
  logic         [         2:0]                           setup_r;
  work_plan_t                                            plan_r;

  // Current PU and its first MPM
  logic         [  MODE_W-1:0]                           mpm_r;
  logic         [         7:0]                           pu_z4;
  logic         [         3:0]                           pu_x4;
  logic         [         3:0]                           pu_y4;
  logic         [         2:0]                           pu_log2n;
  logic         [    QP_W-1:0]                           pu_qp;
  logic         [    QP_W-1:0]                           qp0;
  logic                                                  same_qp;
  logic                                                  cand_live_r;
  logic         [RDO_CAND-1:0][  MODE_W-1:0]             cand_cur;

  // Candidates read at the pick arrive straight from the store in the next cycle
  assign cand_cur = cand_live_r ? i_cand_rd_modes : cand_r;

  always_comb begin
    inside64 = (i_lim8_x == 4'd8) && (i_lim8_y == 4'd8);
    pu_z4 = z4_of(level_r, pu_r);
    pu_x4 = x4_of(pu_z4);
    pu_y4 = y4_of(pu_z4);
    pu_log2n = level_r;
    pu_qp = qp_at(i_qg_qp, i_qg_depth, pu_x4[3:2], pu_y4[3:2]);
    qp0 = i_qg_qp[0];
    same_qp = (pu_qp == qp0);
  end

  // Next PU in dependency order
  logic       pick_any;
  logic [1:0] pick_level;
  logic [7:0] pick_pu;
  logic [1:0] pick_ctx;
  logic       pick;
  logic       chroma_due;
  logic       chroma_go;
  logic       luma_end;

  jr_rdo_pick u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_lim8_x     (i_lim8_x),
      .i_lim8_y     (i_lim8_y),
      .o_ready      (pick_any),
      .o_level      (pick_level),
      .o_pu         (pick_pu),
      .o_ctx        (pick_ctx),
      .i_take       (pick),
      .i_sd_done    (i_sd_done),
      .i_chroma_next(chroma_next_r),
      .o_chroma_due (chroma_due),
      .o_luma_end   (luma_end)
  );

  // First MPM of the picked PU (H.265 clause 8.4.2) from the decided PUs of its level, the
  // left CTU's final modes and DC above the CTU. The pick waits for the left and above
  // PUs, so their modes are in the maps by then.
  logic [       7:0] pick_z4;
  logic [       3:0] pick_x4;
  logic [       3:0] pick_y4;
  logic [MODE_W-1:0] pick_left;
  logic [MODE_W-1:0] pick_above;
  logic [MODE_W-1:0] pick_mpm;

  always_comb begin
    pick_z4 = z4_of(3'(pick_level), pick_pu);
    pick_x4 = x4_of(pick_z4);
    pick_y4 = y4_of(pick_z4);
    if (pick_x4 != '0) begin
      pick_left = map_at(3'(pick_level), zorder16(pick_x4 - 4'd1, pick_y4), i_map4, i_map8,
                         i_map16, i_map32);
    end else begin
      pick_left = i_left_avail ? i_left_modes[pick_y4] : MODE_W'(MODE_DC);
    end
    pick_above = (pick_y4 != '0) ?
        map_at(3'(pick_level), zorder16(pick_x4, pick_y4 - 4'd1), i_map4, i_map8, i_map16,
               i_map32) : MODE_W'(MODE_DC);
    pick_mpm = (pick_left == pick_above && pick_left < MODE_W'(2)) ? MODE_W'(MODE_PLANAR) :
        pick_left;
  end

  // A quadrant's chroma also waits for its luma evaluations to retire, so that its splits
  // are known
  assign chroma_go = chroma_due && (i_quad_pending[chroma_next_r] == '0);

  // Work plan: candidates kept per PU, and the 64x64 candidates that still run
  logic [RDO_CAND-1:0] keep;
  logic [RDO_CAND-1:0] shared_all;
  logic [RDO_CAND-1:0] keep64;

  always_comb begin
    for (int k = 0; k < RDO_CAND; k++) begin
      keep[k] = (3'(k) < plan_r.cand_keep);
    end
    for (int j = 0; j < RDO_CAND; j++) begin
      shared_all[j] = 1'b1;
      for (int q = 0; q < 4; q++) begin
        logic found;
        found = 1'b0;
        for (int k = 0; k < RDO_CAND; k++) begin
          if (keep[k] && cand32_r[q][k] == cand64_r[j]) found = 1'b1;
        end
        if (!found || qp_at(i_qg_qp, i_qg_depth, {q[0], 1'b0}, {q[1], 1'b0}) != qp0) begin
          shared_all[j] = 1'b0;
        end
      end
      keep64[j] = keep[j] && (!plan_r.drop64_unshared || shared_all[j]);
    end
  end

  assign o_keep64 = keep64;

  // Evaluation list of the current PU: its candidates, then at 32x32 the 64x64 ones
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0][MODE_W-1:0] slot_mode;
  logic [SLOTS-1:0] slot_is32;
  logic [SLOTS-1:0] slot_in64;
  logic [SLOTS-1:0][1:0] slot_k64;
  logic [SLOTS-1:0] slot_qp0;
  logic [3:0] slot_last;
  logic [3:0] slot_next;

  // The MPM runs unless a kept rough candidate has its mode or the plan dropped it
  logic [OWN-1:0] own_valid;
  logic [OWN-1:0][MODE_W-1:0] own_mode;

  always_comb begin
    for (int k = 0; k < RDO_CAND; k++) begin
      own_valid[k] = keep[k];
      own_mode[k]  = cand_cur[k];
    end
    own_valid[RDO_CAND] = plan_r.mpm_keep;
    own_mode[RDO_CAND]  = mpm_r;
    for (int k = 0; k < RDO_CAND; k++) begin
      if (keep[k] && cand_cur[k] == mpm_r) own_valid[RDO_CAND] = 1'b0;
    end
  end

  // A 64x64 candidate already run as a 32x32 candidate at the same QP is shared
  logic [RDO_CAND-1:0] slot_dup;

  always_comb begin
    slot_dup = '0;
    for (int j = 0; j < RDO_CAND; j++) begin
      for (int k = 0; k < OWN; k++) begin
        if (same_qp && own_valid[k] && keep64[j] && own_mode[k] == cand64_r[j]) begin
          slot_dup[j] = 1'b1;
        end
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
    for (int k = 0; k < OWN; k++) begin
      slot_valid[k] = own_valid[k];
      slot_mode[k]  = own_mode[k];
      slot_is32[k]  = 1'b1;
      if (level_r == 3'(LVL_32) && inside64 && same_qp) begin
        for (int j = RDO_CAND - 1; j >= 0; j--) begin
          if (keep64[j] && cand64_r[j] == own_mode[k]) begin
            slot_in64[k] = 1'b1;
            slot_k64[k]  = 2'(j);
          end
        end
      end
    end
    if (level_r == 3'(LVL_32) && inside64) begin
      for (int j = 0; j < RDO_CAND; j++) begin
        slot_valid[OWN+j] = keep64[j] && !slot_dup[j];
        slot_mode[OWN+j]  = cand64_r[j];
        slot_in64[OWN+j]  = 1'b1;
        slot_k64[OWN+j]   = 2'(j);
        slot_qp0[OWN+j]   = 1'b1;
      end
    end
    slot_last = '0;
    for (int s = 0; s < OWN + RDO_CAND; s++) begin
      if (slot_valid[s]) slot_last = 4'(s);
    end
    slot_next = slot_r + 4'd1;
    for (int s = OWN + RDO_CAND - 1; s >= 0; s--) begin
      if (s > int'(slot_r) && slot_valid[s]) slot_next = 4'(s);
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
    if (!i_split[0]) begin
      clog2m3 = 2'd3;
    end else if (!i_split[1+cz8_r[5:4]]) begin
      clog2m3 = 2'd2;
    end else if (!i_split[5+cz8_r[5:2]]) begin
      clog2m3 = 2'd1;
    end else begin
      clog2m3 = 2'd0;
      cskip   = ({1'b0, cx8} >= i_lim8_x) || ({1'b0, cy8} >= i_lim8_y);
    end
    cz8_next = {1'b0, cz8_r} + (7'd1 << (2 * cu_log2m3_r));

    // Luma mode of the CU, for DM and the substitution
    case (cu_log2m3_r)
      2'd3: cluma = i_mode64;
      2'd2: cluma = i_map32[cu_z8_r[5:4]];
      2'd1: cluma = i_map16[cu_z8_r[5:2]];
      default: cluma = cu_nxn_r ? i_map4[{cu_z8_r, 2'b00}] : i_map8[cu_z8_r];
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
      // A 64x64 candidate that only the 64x64 CU runs can never be the PU's best
      cmd_cur.tag       = slot_is32[slot_r] ? {ctx_r, slot_r[2:0]} : {NO_CAPTURE, 3'd0};
    end
    cmd_cur.blk = blk_r;
    cmd_last_blk = 6'((7'd1 << (2 * (cmd_cur.log2_size - 3'd2))) - 7'd1);
    issue_first = (istate_r == I_EVAL || istate_r == I_CEVAL) && !i_eval_full && !i_walk_busy &&
        (i_eval_count < EVAL_COUNT_W'(EVAL_DEPTH - 4));
    issue_blk = issue_first || istate_r == I_BLK || istate_r == I_CBLK;
  end

  always_comb begin
    o_eval_push = issue_first;
    o_eval_in   = '0;
    if (istate_r == I_CEVAL) begin
      o_eval_in.chroma    = 1'b1;
      o_eval_in.cmode     = cmode_r;
      o_eval_in.comp      = ccomp_r;
      o_eval_in.tu        = ctu_r;
      o_eval_in.last_tu   = c_last_tu;
      o_eval_in.last_mode = c_last_tu && (cmode_r == 3'(CHROMA_STEPS - 1));
      o_eval_in.cu_log2m3 = cu_log2m3_r;
      o_eval_in.cu_nxn    = cu_nxn_r;
      o_eval_in.cu_z8     = cu_z8_r;
      o_eval_in.qp        = cu_qp;
      o_eval_in.mode      = cmode_resolved;
      o_eval_in.quad      = chroma_all_r ? 2'd0 : chroma_q_r;
    end else begin
      o_eval_in.level       = level_r;
      o_eval_in.pu          = pu_r;
      o_eval_in.mode        = slot_mode[slot_r];
      o_eval_in.first_of_pu = (slot_r == '0);
      o_eval_in.last_of_pu  = (slot_r == slot_last);
      o_eval_in.is32        = slot_is32[slot_r];
      o_eval_in.in64        = slot_in64[slot_r];
      o_eval_in.k64         = slot_k64[slot_r];
      o_eval_in.qp          = slot_qp0[slot_r] ? qp0 : pu_qp;
      o_eval_in.pu_qp       = pu_qp;
      o_eval_in.slot        = slot_r;
      o_eval_in.ctx         = ctx_r;
      o_eval_in.quad        = pu_z4[7:6];
    end
  end

  // The last block of a PU, and the pick of the next PU in the same cycle when one is
  // ready, so that the datapath sees no gap between PUs
  logic pu_end;
  logic chroma_walk_end;

  always_comb begin
    pu_end = (istate_r == I_EVAL || istate_r == I_BLK) && issue_blk && blk_r == cmd_last_blk &&
        slot_r == slot_last;
    pick = pick_any && ((istate_r == I_SELECT && !chroma_go) || (pu_end && !chroma_go));
    chroma_walk_end = 1'b0;
    if (istate_r == I_CFIND && cskip) begin
      chroma_walk_end = chroma_all_r ? cz8_r == 6'd63 : cz8_r[3:0] == 4'd15;
    end
    if ((istate_r == I_CEVAL || istate_r == I_CBLK) && issue_blk && blk_r == cmd_last_blk &&
        c_last_tu && cmode_r == 3'(CHROMA_STEPS - 1)) begin
      chroma_walk_end = cz8_next[6] || (!chroma_all_r && cz8_next[5:4] != chroma_q_r);
    end
  end

  always_comb begin
    o_cand_rd_en = 1'b0;
    o_cand_rd_pu = '0;
    if (istate_r == I_CAND64) begin
      o_cand_rd_en = 1'b1;
      o_cand_rd_pu = (setup_r == '0) ? PU_IDX_W'(340) : PU_IDX_W'(335) + PU_IDX_W'(setup_r);
    end else if (pick) begin
      o_cand_rd_en = 1'b1;
      o_cand_rd_pu = pu_index(3'(pick_level), pick_pu);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      istate_r      <= I_IDLE;
      setup_r       <= '0;
      level_r       <= '0;
      pu_r          <= '0;
      ctx_r         <= '0;
      slot_r        <= '0;
      blk_r         <= '0;
      cz8_r         <= '0;
      cmode_r       <= '0;
      ccomp_r       <= '0;
      ctu_r         <= '0;
      chroma_q_r    <= '0;
      chroma_next_r <= '0;
      chroma_all_r  <= 1'b0;
    end else if (i_start) begin
      istate_r      <= I_CAND64;
      setup_r       <= '0;
      chroma_q_r    <= '0;
      chroma_next_r <= '0;
      chroma_all_r  <= 1'b0;
      slot_r        <= '0;
      blk_r         <= '0;
    end else begin
      case (istate_r)
        I_CAND64: begin
          setup_r <= setup_r + 1'b1;
          if (setup_r == 3'd4) istate_r <= I_CAND64_WAIT;
        end
        I_CAND64_WAIT: istate_r <= I_SELECT;
        I_SELECT: begin
          if (chroma_go) begin
            istate_r   <= I_CFIND;
            chroma_q_r <= chroma_next_r;
            cz8_r      <= {chroma_next_r, 4'd0};
          end else if (luma_end && chroma_next_r == 2'd3) begin
            istate_r <= I_LUMA_WAIT;
          end
        end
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
          if (pu_end) istate_r <= I_SELECT;
        end
        I_LUMA_WAIT: begin
          if (i_luma_done) begin
            istate_r     <= I_CFIND;
            chroma_all_r <= !i_split[0];
            chroma_q_r   <= 2'd3;
            cz8_r        <= i_split[0] ? 6'd48 : 6'd0;
          end
        end
        I_CFIND: begin
          if (cskip) begin
            cz8_r <= cz8_r + 1'b1;
            if (chroma_walk_end)
              istate_r <= (chroma_all_r || chroma_q_r == 2'd3) ? I_CHROMA_WAIT : I_SELECT;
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
                  if (chroma_walk_end) begin
                    istate_r <= (chroma_all_r || chroma_q_r == 2'd3) ? I_CHROMA_WAIT : I_SELECT;
                  end else begin
                    istate_r <= I_CFIND;
                  end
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
        I_CHROMA_WAIT: if (i_chroma_done) istate_r <= I_IDLE;
        default:       ;
      endcase

      // The next quadrant's chroma after a walk during the luma
      if (chroma_walk_end && !chroma_all_r && chroma_q_r != 2'd3) begin
        chroma_next_r <= chroma_next_r + 1'b1;
      end

      // A picked PU starts with its first candidate
      if (pick) begin
        mpm_r    <= pick_mpm;
        istate_r <= I_EVAL;
        level_r  <= 3'(pick_level);
        pu_r     <= pick_pu;
        ctx_r    <= pick_ctx;
        slot_r   <= '0;
        blk_r    <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // The list read in one cycle arrives in the next: 340 first, then 336 to 339
    if (istate_r == I_CAND64 && setup_r == 3'd1) begin
      cand64_r <= i_cand_rd_modes;
    end
    if ((istate_r == I_CAND64 && setup_r >= 3'd2) || istate_r == I_CAND64_WAIT) begin
      cand32_r[(istate_r==I_CAND64_WAIT)?2'd3 : 2'(setup_r-3'd2)] <= i_cand_rd_modes;
    end
    if (i_start) begin
      plan_r <= i_plan;
    end
    if (cand_live_r) begin
      cand_r <= i_cand_rd_modes;
    end
    if (istate_r == I_CFIND && !cskip) begin
      cu_log2m3_r <= clog2m3;
      cu_nxn_r    <= (clog2m3 == 2'd0) && i_nxn[cz8_r];
      cu_z8_r     <= cz8_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_live_r <= 1'b0;
    end else begin
      cand_live_r <= pick;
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

  // A 64x64 candidate that a quadrant shares with its 32x32 list costs no blocks of its own
  logic [REUSE_W-1:0] reuse_blocks_r;
  logic [REUSE_W-1:0] shared_blocks;

  always_comb begin
    shared_blocks = '0;
    for (int j = 0; j < RDO_CAND; j++) begin
      if (slot_dup[j]) shared_blocks += REUSE_W'(64);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      reuse_blocks_r <= '0;
    end else if (pu_end && level_r == 3'(LVL_32) && inside64) begin
      reuse_blocks_r <= reuse_blocks_r + shared_blocks;
    end
  end

  assign o_reuse_blocks    = reuse_blocks_r;
  assign o_mid_tu          = (istate_r == I_BLK) || (istate_r == I_CBLK);
  assign o_luma_wait       = (istate_r == I_LUMA_WAIT);
  assign o_chroma_wait     = (istate_r == I_CHROMA_WAIT);
  assign o_chroma_walk_end = chroma_walk_end;
  assign o_chroma_all      = chroma_all_r;
  assign o_chroma_q        = chroma_q_r;

`ifndef SYNTHESIS
  a_plan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_plan.cand_keep != '0 && i_plan.cand_keep <= 3'(RDO_CAND)))
  else $error("jr_rdo_issue: the work plan keeps no candidate or more than RDO_CAND");
`endif
endmodule
