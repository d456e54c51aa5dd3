// Issue side of the decision pass. We walk each quadrant level by level from 4x4 to
// 32x32 and issue every rough candidate of every PU inside the picture as a TU of
// blocks, the 32x32 PU also running the 64x64 candidates it does not share. Between
// luma quadrants, and after the last one, we walk the decided CUs and issue their
// five chroma modes. Every evaluation is announced to the scoring side in issue order.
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
    output logic       o_quad32_end,
    output logic [1:0] o_quad,

    // Blocks the 64x64 reuse saved in this CTU
    output logic [REUSE_W-1:0] o_reuse_blocks,

    // Decision so far
    input logic                          i_pu_clear,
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

  // Evaluation slots of a PU, padded to the slot counter's range
  localparam int SLOTS = 8;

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

  issue_state_e                            istate_r;
  logic         [         1:0]             chroma_q_r;
  logic                                    chroma_all_r;
  logic         [         3:0]             quad_issue_done_r;
  logic         [         1:0]             quad_r;
  logic         [         2:0]             level_r;
  logic         [         5:0]             index_r;
  logic         [RDO_CAND-1:0][MODE_W-1:0] cand_r;
  logic         [RDO_CAND-1:0][MODE_W-1:0] cand64_r;
  logic         [         2:0]             slot_r;
  logic         [         5:0]             blk_r;
  logic                                    inside64;

  // Current PU
  logic         [         7:0]             pu_z;
  logic         [         7:0]             pu_z4;
  logic         [         3:0]             pu_x4;
  logic         [         3:0]             pu_y4;
  logic         [         2:0]             pu_log2n;
  logic         [         5:0]             pu_count;
  logic                                    pu_inside;
  logic         [    QP_W-1:0]             pu_qp;
  logic         [    QP_W-1:0]             qp0;
  logic                                    same_qp;
  logic         [         7:0]             nxt_z;
  logic                                    nxt_inside;
  logic                                    cand_live_r;
  logic         [RDO_CAND-1:0][MODE_W-1:0] cand_cur;
  logic                                    pref;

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
      cmd_cur.tag       = 4'(slot_r);
    end
    cmd_cur.blk = blk_r;
    cmd_last_blk = 6'((7'd1 << (2 * (cmd_cur.log2_size - 3'd2))) - 7'd1);
    // A PU's first candidate waits until the PUs before it are decided and their
    // chosen edges written, because it may read them as references
    issue_first = (istate_r == I_EVAL || istate_r == I_CEVAL) && !i_eval_full && !i_walk_busy &&
        (i_eval_count < EVAL_COUNT_W'(EVAL_DEPTH - 4)) &&
        (istate_r == I_CEVAL || slot_r != '0 || i_pu_clear);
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
      o_eval_in.pu          = pu_z;
      o_eval_in.mode        = slot_mode[slot_r];
      o_eval_in.first_of_pu = (slot_r == '0);
      o_eval_in.last_of_pu  = (slot_r == slot_last);
      o_eval_in.is32        = slot_is32[slot_r];
      o_eval_in.in64        = slot_in64[slot_r];
      o_eval_in.k64         = slot_k64[slot_r];
      o_eval_in.qp          = slot_qp0[slot_r] ? qp0 : pu_qp;
      o_eval_in.pu_qp       = pu_qp;
      o_eval_in.slot        = slot_r;
      o_eval_in.quad        = quad_r;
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
          if (i_luma_done) begin
            istate_r     <= I_CFIND;
            chroma_all_r <= !i_split[0];
            chroma_q_r   <= 2'd3;
            cz8_r        <= i_split[0] ? 6'd48 : 6'd0;
          end
        end
        I_CQ_WAIT: begin
          if (quad_issue_done_r[chroma_q_r] && i_quad_pending[chroma_q_r] == '0) begin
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
        I_CHROMA_WAIT: if (i_chroma_done) istate_r <= I_IDLE;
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
      cu_nxn_r    <= (clog2m3 == 2'd0) && i_nxn[cz8_r];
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
    end else if (o_quad32_end && istate_r != I_FIND && inside64) begin
      reuse_blocks_r <= reuse_blocks_r + shared_blocks;
    end
  end

  assign o_reuse_blocks = reuse_blocks_r;

  // Quadrants whose luma walk has been issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      quad_issue_done_r <= '0;
    end else if (o_quad32_end) begin
      quad_issue_done_r[quad_r] <= 1'b1;
    end
  end

  assign o_mid_tu          = (istate_r == I_BLK) || (istate_r == I_CBLK);
  assign o_luma_wait       = (istate_r == I_LUMA_WAIT);
  assign o_chroma_wait     = (istate_r == I_CHROMA_WAIT);
  assign o_chroma_walk_end = chroma_walk_end;
  assign o_chroma_all      = chroma_all_r;
  assign o_chroma_q        = chroma_q_r;
  assign o_quad32_end      = pu_advance && pu_wrap && level_r == 3'(LVL_32);
  assign o_quad            = quad_r;

  // The plan is not applied yet, every candidate runs at its full count
  logic unused_plan;
  assign unused_plan = ^i_plan;
endmodule
