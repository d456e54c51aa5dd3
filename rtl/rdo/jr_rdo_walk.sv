// Reconstruction-pass walker. We visit the decided CUs of the CTU in z-order, take
// each CU's luma mode (the rough best mode in the rough-only decision), derive its
// MPM syntax from the final neighbour modes, and issue its TUs one 4x4 block per
// cycle. A TU starts only when the component's scoreboard shows its neighbours
// reconstructed, because the datapath cannot stall.
module jr_rdo_walk
  import jr_pkg::*;
  import jr_rdo_pkg::*;
#(
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTU setup
    input logic                            i_start,
    input logic [          20:0]           i_split,
    input logic [           3:0]           i_lim8_x,
    input logic [           3:0]           i_lim8_y,
    input logic [           1:0]           i_qg_depth,
    input logic [QG_PER_CTU-1:0][QP_W-1:0] i_qg_qp,
    input logic                            i_left_avail,
    input logic                            i_commit,
    input logic                            i_rollback,

    // Decided partition and modes, used unless the CTU is rough-only
    input  logic                          i_decided,
    input  logic [      63:0]             i_nxn,
    input  logic [     255:0][MODE_W-1:0] i_map4,
    input  logic [      63:0][MODE_W-1:0] i_map8,
    input  logic [      15:0][MODE_W-1:0] i_map16,
    input  logic [       3:0][MODE_W-1:0] i_map32,
    input  logic [MODE_W-1:0]             i_mode64,
    input  logic [      63:0][       2:0] i_chroma_pm,
    input  logic [       3:0]             i_quad_ready,
    input  logic                          i_hold,
    input  logic                          i_dec_mid_tu,
    output logic                          o_cmd_busy,
    output logic                          o_at_boundary,

    // Rough candidates
    output logic                            o_cand_rd_en,
    output logic [PU_IDX_W-1:0]             o_cand_rd_pu,
    input  logic [RDO_CAND-1:0][MODE_W-1:0] i_cand_rd_modes,

    // CUs to the record writer
    output logic            o_cu_push,
    output jr_rdo_cu_info_t o_cu_info,
    input  logic            i_cu_full,

    // Datapath
    output logic        o_cmd_valid,
    output jr_blk_cmd_t o_cmd,
    input  logic        i_keep_residual,
    output logic        o_keep_valid,
    output logic        o_keep,
    input  logic        i_blk_done_valid,
    input  jr_blk_cmd_t i_blk_done_cmd,

    output logic                    o_done,
    output logic                    o_busy,
    output logic [ 8:0]             o_tu_count,
    output logic [15:0][MODE_W-1:0] o_left_modes
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_FIND,
    W_CAND,
    W_NB,
    W_MPM,
    W_PUSH,
    W_TU,
    W_BLK
  } walk_state_e;

  walk_state_e                state_r;
  logic        [         5:0] z8_r;
  logic        [         2:0] x8;
  logic        [         2:0] y8;
  logic        [         1:0] find_log2m3;
  logic                       find_skip;
  logic        [PU_IDX_W-1:0] find_pu;

  // CU size at z8 from the split flags
  always_comb begin
    x8 = {z8_r[4], z8_r[2], z8_r[0]};
    y8 = {z8_r[5], z8_r[3], z8_r[1]};
    find_skip = 1'b0;
    if (!i_split[0]) begin
      find_log2m3 = 2'd3;
      find_pu = PU_IDX_W'(340);
    end else if (!i_split[1+z8_r[5:4]]) begin
      find_log2m3 = 2'd2;
      find_pu = PU_IDX_W'(336) + PU_IDX_W'(z8_r[5:4]);
    end else if (!i_split[5+z8_r[5:2]]) begin
      find_log2m3 = 2'd1;
      find_pu = PU_IDX_W'(320) + PU_IDX_W'(z8_r[5:2]);
    end else begin
      find_log2m3 = 2'd0;
      find_pu = PU_IDX_W'(256) + PU_IDX_W'(z8_r);
      find_skip = ({1'b0, x8} >= i_lim8_x) || ({1'b0, y8} >= i_lim8_y);
    end
  end

  // A decided CU waits for its quadrant's chroma decision, a 64x64 CU for all four
  logic find_go;

  assign find_go = !i_hold && (!i_decided || (i_quad_ready[z8_r[5:4]] && (i_split[0] || (&i_quad_ready))));
  assign o_at_boundary = (state_r == W_FIND) || (state_r == W_IDLE);

  // Current CU
  logic [       1:0]             cu_log2m3_r;
  logic [       2:0]             cu_x8_r;
  logic [       2:0]             cu_y8_r;
  logic [       3:0][MODE_W-1:0] luma_modes_r;
  logic [MODE_W-1:0]             luma_mode_r;
  logic [       3:0][MODE_W-1:0] cu_modes;
  logic                          cu_nxn;
  logic                          cu_nxn_r;
  logic [       1:0]             pu_r;
  logic [       2:0]             cu_pm;
  logic [MODE_W-1:0]             cu_chroma_mode;

  // Modes of the CU: rough best, or the decision's
  always_comb begin
    cu_nxn = i_decided && cu_log2m3_r == 2'd0 && i_nxn[z8_r];
    for (int p = 0; p < 4; p++) begin
      if (!i_decided) begin
        cu_modes[p] = i_cand_rd_modes[0];
      end else begin
        case (cu_log2m3_r)
          2'd3: cu_modes[p] = i_mode64;
          2'd2: cu_modes[p] = i_map32[z8_r[5:4]];
          2'd1: cu_modes[p] = i_map16[z8_r[5:2]];
          default: cu_modes[p] = cu_nxn ? i_map4[{z8_r, 2'(p)}] : i_map8[z8_r];
        endcase
      end
    end
    cu_pm = i_decided ? i_chroma_pm[z8_r] : 3'd4;
    case (cu_pm)
      3'd0: cu_chroma_mode = MODE_W'(MODE_PLANAR);
      3'd1: cu_chroma_mode = MODE_W'(MODE_VER);
      3'd2: cu_chroma_mode = MODE_W'(MODE_HOR);
      3'd3: cu_chroma_mode = MODE_W'(MODE_DC);
      default: cu_chroma_mode = cu_modes[0];
    endcase
    if (cu_pm != 3'd4 && cu_chroma_mode == cu_modes[0]) cu_chroma_mode = MODE_W'(MODE_DIAG);
  end

  assign luma_mode_r = luma_modes_r[pu_r];
  logic [     6:0] z8_next;
  logic [QP_W-1:0] cu_qp;
  logic [     2:0] qg_mask;
  logic [     2:0] qg_x8;
  logic [     2:0] qg_y8;
  logic            qg_start;

  assign z8_next = {1'b0, z8_r} + (7'd1 << (2 * cu_log2m3_r));

  always_comb begin
    qg_mask  = 3'(4'd8 >> i_qg_depth) - 3'd1;
    qg_x8    = cu_x8_r & ~qg_mask;
    qg_y8    = cu_y8_r & ~qg_mask;
    qg_start = ((cu_x8_r & qg_mask) == '0) && ((cu_y8_r & qg_mask) == '0);
    cu_qp    = i_qg_qp[{qg_y8[2], qg_x8[2], qg_y8[1], qg_x8[1]}];
  end

  // Mode map of the CTU by 4x4 and the left CTU's column
  logic [15:0][15:0][MODE_W-1:0] mode_map_r;
  logic [15:0][MODE_W-1:0] left_col_r;
  logic [3:0] cu_x4;
  logic [3:0] cu_y4;
  logic [4:0] cu_size4;

  assign cu_x4    = {cu_x8_r, 1'b0};
  assign cu_y4    = {cu_y8_r, 1'b0};
  assign cu_size4 = 5'd2 << cu_log2m3_r;

  always_ff @(posedge i_clk) begin
    if (state_r == W_CAND) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          if (x >= int'(cu_x4) && x < int'(cu_x4) + int'(cu_size4) &&
              y >= int'(cu_y4) && y < int'(cu_y4) + int'(cu_size4)) begin
            mode_map_r[y][x] <= cu_nxn ? cu_modes[2*(y%2)+(x%2)] : cu_modes[0];
          end
        end
      end
    end
  end

  assign o_left_modes = left_col_r;

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      for (int y = 0; y < 16; y++) left_col_r[y] <= mode_map_r[y][15];
    end
  end

  // Neighbour modes of H.265 clause 8.4.2: above the CTU counts as DC
  logic [3:0] pu_x4;
  logic [3:0] pu_y4;

  assign pu_x4 = cu_x4 + {3'd0, cu_nxn_r && pu_r[0]};
  assign pu_y4 = cu_y4 + {3'd0, cu_nxn_r && pu_r[1]};

  logic [MODE_W-1:0] nb_a_r;
  logic [MODE_W-1:0] nb_b_r;

  always_ff @(posedge i_clk) begin
    if (state_r == W_NB) begin
      if (pu_x4 != '0) begin
        nb_a_r <= mode_map_r[pu_y4][pu_x4-4'd1];
      end else begin
        nb_a_r <= i_left_avail ? left_col_r[pu_y4] : MODE_W'(MODE_DC);
      end
      nb_b_r <= (pu_y4 != '0) ? mode_map_r[pu_y4-4'd1][pu_x4] : MODE_W'(MODE_DC);
    end
  end

  // MPM list and the coded fields
  logic [2:0][MODE_W-1:0] mpm;
  logic                   mpm_hit;
  logic [1:0]             mpm_index;
  logic [4:0]             rem_mode;
  logic [1:0]             mpm_below;

  always_comb begin
    if (nb_a_r == nb_b_r) begin
      if (nb_a_r < MODE_W'(2)) begin
        mpm[0] = MODE_W'(MODE_PLANAR);
        mpm[1] = MODE_W'(MODE_DC);
        mpm[2] = MODE_W'(MODE_VER);
      end else begin
        mpm[0] = nb_a_r;
        mpm[1] = MODE_W'(2) + MODE_W'((nb_a_r + MODE_W'(29)) & MODE_W'(31));
        mpm[2] = MODE_W'(2) + MODE_W'((nb_a_r - MODE_W'(1)) & MODE_W'(31));
      end
    end else begin
      mpm[0] = nb_a_r;
      mpm[1] = nb_b_r;
      if (nb_a_r != MODE_W'(MODE_PLANAR) && nb_b_r != MODE_W'(MODE_PLANAR)) begin
        mpm[2] = MODE_W'(MODE_PLANAR);
      end else if (nb_a_r != MODE_W'(MODE_DC) && nb_b_r != MODE_W'(MODE_DC)) begin
        mpm[2] = MODE_W'(MODE_DC);
      end else begin
        mpm[2] = MODE_W'(MODE_VER);
      end
    end

    mpm_hit   = 1'b0;
    mpm_index = '0;
    mpm_below = '0;
    for (int i = 2; i >= 0; i--) begin
      if (mpm[i] == luma_mode_r) begin
        mpm_hit   = 1'b1;
        mpm_index = 2'(i);
      end
      if (mpm[i] < luma_mode_r) begin
        mpm_below = mpm_below + 2'd1;
      end
    end
    rem_mode = mpm_hit ? '0 : 5'(luma_mode_r - MODE_W'(mpm_below));
  end

  // CU record as far as the walker knows it
  jr_rdo_cu_info_t info_r;

  always_ff @(posedge i_clk) begin
    if (state_r == W_CAND) begin
      info_r <= '0;
      info_r.cu.x8 <= cu_x8_r;
      info_r.cu.y8 <= cu_y8_r;
      info_r.cu.log2_size_m3 <= cu_log2m3_r;
      info_r.cu.part_nxn <= cu_nxn;
      info_r.cu.luma_mode <= cu_nxn ? cu_modes : {{(3 * MODE_W) {1'b0}}, cu_modes[0]};
      info_r.cu.chroma_pred_mode <= cu_pm;
      info_r.cu.chroma_mode <= cu_chroma_mode;
      info_r.num_tu               <= cu_nxn ? TU_CNT_W'(TUS_NXN) :
          (cu_log2m3_r == 2'd3) ? TU_CNT_W'(TUS_64) : TU_CNT_W'(TUS_2NX2N);
      info_r.qg_start <= qg_start;
      info_r.qg_qp <= cu_qp;
      info_r.qg_x8 <= qg_x8;
      info_r.qg_y8 <= qg_y8;
    end
    if (state_r == W_MPM) begin
      info_r.cu.prev_intra_luma_pred_flag[pu_r] <= mpm_hit;
      info_r.cu.mpm_idx[pu_r]                   <= mpm_index;
      info_r.cu.rem_mode[pu_r]                  <= rem_mode;
    end
  end

  assign o_cu_push = (state_r == W_PUSH) && !i_cu_full;
  assign o_cu_info = info_r;

  // TU sequence: comp steps Y, Cb, Cr, per quadrant for 64x64
  logic       [1:0] tu_comp_r;
  logic       [1:0] tu_q_r;
  logic       [5:0] blk_r;
  logic       [3:0] tag_r;
  jr_rdo_tu_t       tu;
  logic       [5:0] tu_last_blk;
  logic             tu_is_last;
  logic             is64;

  always_comb begin
    is64 = (cu_log2m3_r == 2'd3);
    tu.comp = tu_comp_r;
    if (tu_comp_r == COMP_Y && cu_nxn_r) begin
      tu.log2_size = 3'd2;
      tu.x4 = cu_x4 + {3'd0, tu_q_r[0]};
      tu.y4 = cu_y4 + {3'd0, tu_q_r[1]};
      tu.mode = luma_modes_r[tu_q_r];
    end else if (tu_comp_r == COMP_Y) begin
      tu.log2_size = is64 ? 3'd5 : 3'(cu_log2m3_r) + 3'd3;
      tu.x4 = cu_x4 + (is64 ? {tu_q_r[0], 3'b000} : 4'd0);
      tu.y4 = cu_y4 + (is64 ? {tu_q_r[1], 3'b000} : 4'd0);
      tu.mode = luma_modes_r[0];
    end else begin
      tu.log2_size = is64 ? 3'd4 : 3'(cu_log2m3_r) + 3'd2;
      tu.x4 = {1'b0, cu_x8_r} + (is64 ? {1'b0, tu_q_r[0], 2'b00} : 4'd0);
      tu.y4 = {1'b0, cu_y8_r} + (is64 ? {1'b0, tu_q_r[1], 2'b00} : 4'd0);
      tu.mode = info_r.cu.chroma_mode;
    end
    tu_last_blk = 6'((7'd1 << (2 * (tu.log2_size - 3'd2))) - 7'd1);
    tu_is_last  = (tu_comp_r == COMP_CR) && (!is64 || tu_q_r == 2'd3);
  end

  // Scoreboards
  logic       sb_ready_y;
  logic       sb_ready_cb;
  logic       sb_ready_cr;
  logic       sb_busy_y;
  logic       sb_busy_cb;
  logic       sb_busy_cr;
  logic       tu_ready;
  logic       issue_first;
  logic       issue_blk;
  logic       tu_end;
  logic [2:0] tu_log2n;
  logic [4:0] lim4_x;
  logic [4:0] lim4_y;
  logic [2:0] done_log2n;
  logic [3:0] done_x4;
  logic [3:0] done_y4;
  logic       done_y;
  logic       done_cb;
  logic       done_cr;
  logic       sb_clear;

  always_comb begin
    tu_log2n = tu.log2_size - 3'd2;
    case (tu_comp_r)
      COMP_CB: tu_ready = sb_ready_cb;
      COMP_CR: tu_ready = sb_ready_cr;
      default: tu_ready = sb_ready_y;
    endcase
    issue_first = (state_r == W_TU) && tu_ready && !i_dec_mid_tu;
    issue_blk   = issue_first || (state_r == W_BLK);
    tu_end      = issue_blk && (blk_r == tu_last_blk || issue_first && tu_last_blk == '0);
    lim4_x      = {i_lim8_x, 1'b0};
    lim4_y      = {i_lim8_y, 1'b0};

    // Block position from the TU origin and the raster block index
    done_log2n  = i_blk_done_cmd.log2_size - 3'd2;
    done_x4     = i_blk_done_cmd.x4 + 4'(i_blk_done_cmd.blk & ((6'd1 << done_log2n) - 6'd1));
    done_y4     = i_blk_done_cmd.y4 + 4'(i_blk_done_cmd.blk >> done_log2n);
    done_y      = i_blk_done_valid && i_blk_done_cmd.recon && i_blk_done_cmd.comp == COMP_Y;
    done_cb     = i_blk_done_valid && i_blk_done_cmd.recon && i_blk_done_cmd.comp == COMP_CB;
    done_cr     = i_blk_done_valid && i_blk_done_cmd.recon && i_blk_done_cmd.comp == COMP_CR;
    sb_clear    = i_start || i_rollback;
  end

  jr_sb #(
      .DIM(16)
  ) u_sb_y (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_limit_x    (lim4_x),
      .i_limit_y    (lim4_y),
      .i_clear      (sb_clear),
      .i_chk_x      (tu.x4),
      .i_chk_y      (tu.y4),
      .i_chk_log2n  (tu_log2n),
      .o_ready      (sb_ready_y),
      .i_issue      (issue_first && tu_comp_r == COMP_Y),
      .i_issue_x    (tu.x4),
      .i_issue_y    (tu.y4),
      .i_issue_log2n(tu_log2n),
      .i_done       (done_y),
      .i_done_x     (done_x4),
      .i_done_y     (done_y4),
      .o_busy       (sb_busy_y)
  );

  jr_sb #(
      .DIM(8)
  ) u_sb_cb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_limit_x    (i_lim8_x),
      .i_limit_y    (i_lim8_y),
      .i_clear      (sb_clear),
      .i_chk_x      (tu.x4[2:0]),
      .i_chk_y      (tu.y4[2:0]),
      .i_chk_log2n  (tu_log2n),
      .o_ready      (sb_ready_cb),
      .i_issue      (issue_first && tu_comp_r == COMP_CB),
      .i_issue_x    (tu.x4[2:0]),
      .i_issue_y    (tu.y4[2:0]),
      .i_issue_log2n(tu_log2n),
      .i_done       (done_cb),
      .i_done_x     (done_x4[2:0]),
      .i_done_y     (done_y4[2:0]),
      .o_busy       (sb_busy_cb)
  );

  jr_sb #(
      .DIM(8)
  ) u_sb_cr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_limit_x    (i_lim8_x),
      .i_limit_y    (i_lim8_y),
      .i_clear      (sb_clear),
      .i_chk_x      (tu.x4[2:0]),
      .i_chk_y      (tu.y4[2:0]),
      .i_chk_log2n  (tu_log2n),
      .o_ready      (sb_ready_cr),
      .i_issue      (issue_first && tu_comp_r == COMP_CR),
      .i_issue_x    (tu.x4[2:0]),
      .i_issue_y    (tu.y4[2:0]),
      .i_issue_log2n(tu_log2n),
      .i_done       (done_cr),
      .i_done_x     (done_x4[2:0]),
      .i_done_y     (done_y4[2:0]),
      .o_busy       (sb_busy_cr)
  );

  assign o_busy = sb_busy_y || sb_busy_cb || sb_busy_cr;
  assign o_cmd_busy = issue_first || (state_r == W_BLK);

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= W_IDLE;
      pu_r       <= '0;
      z8_r       <= '0;
      tu_comp_r  <= '0;
      tu_q_r     <= '0;
      blk_r      <= '0;
      tag_r      <= '0;
      o_tu_count <= '0;
      o_done     <= 1'b0;
    end else if (i_start || i_rollback) begin
      state_r    <= W_FIND;
      z8_r       <= '0;
      o_tu_count <= '0;
      o_done     <= 1'b0;
    end else begin
      case (state_r)
        W_FIND: begin
          if (!find_go) begin
            state_r <= W_FIND;
          end else if (find_skip) begin
            z8_r <= z8_r + 1'b1;
            if (z8_r == 6'd63) begin
              state_r <= W_IDLE;
              o_done  <= 1'b1;
            end
          end else begin
            state_r <= W_CAND;
          end
        end
        W_CAND: begin
          state_r <= W_NB;
          pu_r    <= '0;
        end
        W_NB:    state_r <= W_MPM;
        W_MPM: begin
          if (cu_nxn_r && pu_r != 2'd3) begin
            pu_r    <= pu_r + 1'b1;
            state_r <= W_NB;
          end else begin
            state_r <= W_PUSH;
          end
        end
        W_PUSH: begin
          if (!i_cu_full) begin
            state_r   <= W_TU;
            tu_comp_r <= COMP_Y;
            tu_q_r    <= '0;
          end
        end
        W_TU, W_BLK: begin
          if (issue_blk) begin
            blk_r   <= tu_end ? '0 : blk_r + 1'b1;
            state_r <= W_BLK;
          end
          if (tu_end) begin
            tag_r      <= tag_r + 1'b1;
            o_tu_count <= o_tu_count + 1'b1;
            state_r    <= W_TU;
            if (tu_is_last) begin
              z8_r <= z8_next[5:0];
              if (z8_next[6]) begin
                state_r <= W_IDLE;
                o_done  <= 1'b1;
              end else begin
                state_r <= W_FIND;
              end
            end else if (tu_comp_r == COMP_Y && cu_nxn_r && tu_q_r != 2'd3) begin
              tu_q_r <= tu_q_r + 1'b1;
            end else if (tu_comp_r == COMP_CR) begin
              tu_comp_r <= COMP_Y;
              tu_q_r    <= tu_q_r + 1'b1;
            end else begin
              tu_comp_r <= tu_comp_r + 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_FIND && find_go && !find_skip) begin
      cu_log2m3_r <= find_log2m3;
      cu_x8_r     <= x8;
      cu_y8_r     <= y8;
    end
    if (state_r == W_CAND) begin
      luma_modes_r <= cu_modes;
      cu_nxn_r     <= cu_nxn;
    end
  end

  assign o_cand_rd_en = (state_r == W_FIND) && find_go && !find_skip && !i_decided;
  assign o_cand_rd_pu = find_pu;

  // Commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cmd_valid  <= 1'b0;
      o_keep_valid <= 1'b0;
    end else begin
      o_cmd_valid  <= issue_blk;
      o_keep_valid <= issue_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_blk) begin
      o_cmd.recon     <= 1'b1;
      o_cmd.comp      <= tu.comp;
      o_cmd.log2_size <= tu.log2_size;
      o_cmd.x4        <= tu.x4;
      o_cmd.y4        <= tu.y4;
      o_cmd.blk       <= issue_first ? '0 : blk_r;
      o_cmd.mode      <= tu.mode;
      o_cmd.qp        <= info_r.qg_qp;
      o_cmd.ts        <= 1'b0;
      o_cmd.tag       <= 5'(tag_r);
    end
  end

  // Residual verdict of the TU
  always_ff @(posedge i_clk) begin
    if (issue_first) begin
      o_keep <= i_keep_residual;
    end
  end

`ifndef SYNTHESIS
  a_cand_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cand_rd_en |-> (o_cand_rd_pu < PU_IDX_W'(PU_PER_CTU)))
  else $error("jr_rdo_walk: candidate read past the PU table");
  a_no_cmd_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_blk |-> (state_r inside {W_TU, W_BLK}))
  else $error("jr_rdo_walk: command outside a TU");
`endif
endmodule
