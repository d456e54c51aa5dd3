// Stage-2 control: fine decision, reconstruction schedule and syntax records.
// A CTU is accepted when the ring has room for its worst-case records and a recon
// slot is free, and waits for its lag-3 context snapshot. The decision pass then runs
// quadrant by quadrant while the walker reconstructs every quadrant whose luma and
// chroma are decided, assuming the 64x64 CU loses; if it wins we roll the
// reconstruction back and redo the CTU as one CU. A rough-only job skips the decision
// and walks the largest CUs with their rough best modes. When every block is back we
// write the CTU word, publish the ring pointer, commit and hand the CTU to jr_lf.
module jr_rdo
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rdo_dec_pkg::REUSE_W;
  import jr_rdo_dec_pkg::work_plan_t;
  import jr_pred_pkg::jr_sd_best_t;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096,
    parameter int RDO_CAND = 3
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    // CTU in from rate control
    input  logic         i_desc_valid,
    output logic         o_desc_ready,
    input  jr_ctu_desc_t i_desc,
    input  jr_qp_set_t   i_qp_set,

    // Rough candidates
    output logic                            o_cand_rd_en,
    output logic                            o_cand_rd_slot,
    output logic [PU_IDX_W-1:0]             o_cand_rd_pu,
    input  logic [RDO_CAND-1:0][MODE_W-1:0] i_cand_rd_modes,
    output logic                            o_cand_release,

    // Coder feedback, lag 3
    input logic        i_fb_valid,
    input jr_fb_t      i_fb,
    input jr_ctx_set_t i_fb_ctx,

    // CTU context and block commands to the datapath
    output logic         o_ctu_start,
    output jr_ctu_desc_t o_ctu,
    output logic         o_cmd_valid,
    output jr_blk_cmd_t  o_cmd,

    // Quantized levels from jr_xfm
    input logic                           i_cg_valid,
    input jr_blk_cmd_t                    i_cg_cmd,
    input logic        [15:0][COEF_W-1:0] i_cg_lvl,

    // Results from jr_recon
    input logic               i_tu_done_valid,
    input jr_blk_cmd_t        i_tu_done_cmd,
    input logic        [31:0] i_tu_sse,
    input logic               i_blk_done_valid,
    input jr_blk_cmd_t        i_blk_done_cmd,

    // Reconstruction control to jr_recon
    output logic              o_keep_valid,
    output logic              o_keep,
    output logic              o_cu_valid,
    output jr_rec_cu_t        o_cu,
    output logic              o_commit,
    output logic       [31:0] o_commit_bound,
    output logic              o_rollback,

    // Best candidate of each decided PU, for the same-depth references in jr_recon
    output logic        o_sd_best_valid,
    output jr_sd_best_t o_sd_best,
    input  logic        i_sd_done,

    // Coefficient ring writes
    output logic               o_ring_wr_en,
    output logic [RING_AW-1:0] o_ring_wr_addr,
    output logic [ RING_W-1:0] o_ring_wr_data,
    output logic               o_ring_commit,
    output logic [  RING_AW:0] o_ring_commit_ptr,
    input  logic [  RING_AW:0] i_ring_rd_ptr,

    // CTU out to the loop filter
    output logic         o_desc_valid,
    input  logic         i_desc_ready,
    output jr_ctu_desc_t o_desc,
    input  logic         i_recon_release,

    output logic o_idle
);

  localparam int PTR_W = RING_AW + 1;
  localparam int CYCLE_W = 16;
  localparam int DROP_COUNT_W = 9;
  localparam int CODER_CTU_START = 1;
  localparam int CODER_SLICE_START = 1;
  localparam logic [CYCLE_W-1:0] CYCLE_MAX = '1;

  typedef enum logic [2:0] {
    C_IDLE,
    C_CTX,
    C_START,

    C_RUN,
    C_CLOSE,
    C_COMMIT
  } ctu_state_e;

  // Abort drops the CTU in flight: the submodules restart and late datapath results are ignored
  logic unit_rst_n;
  logic ctu_active;
  logic cg_valid;
  logic tu_done_valid;
  logic blk_done_valid;

  assign unit_rst_n = i_rst_n && !i_abort;


  // Frame parameters
  logic                 frame_active_r;
  logic [PIC_DIM_W-1:0] pic_w8_r;
  logic [PIC_DIM_W-1:0] pic_h8_r;
  logic [     QP_W-1:0] slice_qp_r;
  logic [          1:0] qg_depth_r;
  logic                 decided_r;
  logic                 sdh_en_r;
  logic                 ts_en_r;
  logic                 bd10_r;
  logic                 sao_luma_r;
  logic                 sao_chroma_r;
  logic                 byte_limit_r;
  logic [          6:0] ctus_x_r;

  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      pic_w8_r     <= (i_cfg.pic_w + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
      pic_h8_r     <= (i_cfg.pic_h + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
      slice_qp_r   <= i_cfg.qp;
      qg_depth_r   <= i_cfg.qg_depth;
      decided_r    <= !i_cfg.rough_only;
      sdh_en_r     <= i_cfg.sdh_en;
      ts_en_r      <= i_cfg.ts_en;
      bd10_r       <= (BIT_DEPTH == 10) && i_cfg.fmt_p010;
      sao_luma_r   <= i_cfg.sao_luma;
      sao_chroma_r <= i_cfg.sao_chroma;
      byte_limit_r <= i_cfg.slice_bytes != '0;
      ctus_x_r     <= 7'((i_cfg.pic_w + PIC_DIM_W'(63)) >> 6);
    end
  end

  // CTU control
  ctu_state_e state_r;

  assign ctu_active     = (state_r != C_IDLE);
  assign cg_valid       = i_cg_valid && ctu_active;
  assign tu_done_valid  = i_tu_done_valid && ctu_active;
  assign blk_done_valid = i_blk_done_valid && ctu_active;
  jr_ctu_desc_t                            desc_r;
  logic         [      QP_W-1:0]           ctu_qp_r;
  logic         [QG_PER_CTU-1:0][QP_W-1:0] qg_qp_r;
  logic         [     PTR_W-1:0]           commit_ptr_r;
  logic         [     PTR_W-1:0]           ring_used;
  logic                                    ring_room;
  logic         [           1:0]           slots_used_r;
  logic                                    recon_slot_r;
  logic                                    accept;
  logic                                    out_valid_r;
  logic                                    ctx_ready;
  logic                                    plan_ready;
  logic                                    ctx_busy;
  logic                                    dec_done;
  logic                                    rb_pending_r;
  logic                                    rollback;
  jr_ctx_set_t                             ctx_snapshot;
  logic                                    walk_done;
  logic                                    walk_busy;
  logic         [           8:0]           walk_tu_count;
  logic         [           8:0]           tu_done_count_r;
  logic                                    rec_idle;
  logic                                    rec_closed;
  logic         [     PTR_W-1:0]           rec_end_ptr;
  logic                                    cu_info_empty;
  logic                                    run_done;
  logic                                    allow_idle;
  logic                                    rec_cu_slot;
  logic         [   RING_AW-1:0]           rec_cu_slot_addr;
  logic         [          31:0]           allow_bound;
  jr_ctx_set_t                             init_ctx;
  logic                                    commit;

  assign ring_used = commit_ptr_r - i_ring_rd_ptr;
  assign ring_room = (PTR_W'(RING_DEPTH) - ring_used) >= PTR_W'(CTU_MAX_WORDS);

  logic                    ctu_decided;
  logic [DROP_COUNT_W-1:0] rec_drop_count;
  logic [     CYCLE_W-1:0] rec_cycles;

  // A minimal CTU walks the edge partition with its rough best modes and no residual
  assign ctu_decided = decided_r && !desc_r.minimal;

  always_comb begin
    accept = (state_r == C_IDLE) && frame_active_r && i_desc_valid && ring_room &&
        (slots_used_r != 2'd2) && !i_abort;
    run_done = (state_r == C_RUN) && walk_done && !walk_busy && rec_idle && allow_idle &&
        cu_info_empty && (!ctu_decided || dec_done) && !rb_pending_r &&
        (tu_done_count_r == walk_tu_count);
    commit = (state_r == C_COMMIT) && !out_valid_r;
  end

  assign o_desc_ready = accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
    end else if (i_abort) begin
      state_r <= C_IDLE;
    end else begin
      case (state_r)
        C_IDLE:   if (accept) state_r <= C_CTX;
        C_CTX:    if (ctx_ready && plan_ready) state_r <= C_START;
        C_START: state_r <= C_RUN;
        C_RUN:    if (run_done) state_r <= C_CLOSE;
        C_CLOSE:  if (rec_closed) state_r <= C_COMMIT;
        C_COMMIT: if (commit) state_r <= C_IDLE;
        default:  state_r <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r            <= i_desc;
      desc_r.recon_slot <= recon_slot_r;
      desc_r.minimal    <= i_qp_set.minimal;
      ctu_qp_r          <= i_qp_set.ctu_qp;
      qg_qp_r           <= i_qp_set.qg_qp;
    end
  end

  // Recon slots: two, taken in turn, freed by the loop filter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
      recon_slot_r <= 1'b0;
    end else if (i_abort) begin
      slots_used_r <= '0;
      recon_slot_r <= 1'b0;
    end else begin
      if (accept != i_recon_release) begin
        slots_used_r <= accept ? slots_used_r + 1'b1 : slots_used_r - 1'b1;
      end
      if (i_frame_start) begin
        recon_slot_r <= 1'b0;
      end else if (accept) begin
        recon_slot_r <= !recon_slot_r;
      end
    end
  end

  // Frame activity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r <= 1'b0;
    end else if (i_abort) begin
      frame_active_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_active_r <= 1'b1;
    end else if (o_desc_valid && i_desc_ready && o_desc.last_in_frame) begin
      frame_active_r <= 1'b0;
    end
  end

  // Idle between CTUs once the hand-off pulses have gone out
  assign o_idle = (state_r == C_IDLE) && !out_valid_r && !o_ring_commit && !o_ctu_start &&
      !o_rollback && !rb_pending_r && rec_idle && allow_idle && !ctx_busy;

  // Lag-3 context snapshot
  jr_rdo_ctx u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n),
      .i_frame_start(i_frame_start),
      .i_slice_qp   (i_cfg.qp),
      .i_fb_valid   (i_fb_valid),
      .i_fb         (i_fb),
      .i_fb_ctx     (i_fb_ctx),
      .i_req        (accept),
      .i_addr       (i_desc.addr),
      .i_slice_addr (i_desc.slice_addr),
      .o_ready      (ctx_ready),
      .o_ctx        (ctx_snapshot),
      .o_init_ctx   (init_ctx),
      .o_busy       (ctx_busy)
  );

  // CTU geometry: 8x8 blocks inside the picture and the implicit splits
  logic [PIC_DIM_W-1:0] rem_x;
  logic [PIC_DIM_W-1:0] rem_y;
  logic [          3:0] lim8_x_r;
  logic [          3:0] lim8_y_r;
  logic [         20:0] split;
  logic [         20:0] edge_split;
  logic [         20:0] dec_split;

  assign split = ctu_decided ? dec_split : edge_split;
  logic left_avail_r;
  logic above_avail_r;

  always_comb begin
    rem_x = pic_w8_r - {desc_r.x, 6'd0};
    rem_y = pic_h8_r - {desc_r.y, 6'd0};
  end

  always_ff @(posedge i_clk) begin
    if (state_r == C_CTX) begin
      lim8_x_r <= (rem_x >= PIC_DIM_W'(CTB_SIZE)) ? 4'd8 : 4'(rem_x >> 3);
      lim8_y_r <= (rem_y >= PIC_DIM_W'(CTB_SIZE)) ? 4'd8 : 4'(rem_y >> 3);
      left_avail_r <= (desc_r.x != '0) && (desc_r.addr != desc_r.slice_addr);
      above_avail_r <= (desc_r.y != '0) &&
          ({1'b0, desc_r.addr} >= {1'b0, desc_r.slice_addr} + (CTU_ADDR_W + 1)'(ctus_x_r));
    end
  end

  always_comb begin
    edge_split[0] = !(lim8_x_r == 4'd8 && lim8_y_r == 4'd8);
    for (int q = 0; q < 4; q++) begin
      edge_split[1+q] = !((4 * (q % 2) + 4 <= int'(lim8_x_r)) && (4 * (q / 2) + 4 <= int'(lim8_y_r)));
    end
    for (int i = 0; i < 16; i++) begin
      edge_split[5+i] = !((4 * ((i >> 2) & 1) + 2 * (i & 1) + 2 <= int'(lim8_x_r)) &&
          (4 * ((i >> 3) & 1) + 2 * ((i >> 1) & 1) + 2 <= int'(lim8_y_r)));
    end
  end

  // Walker and record writer
  logic                  start_pulse;
  logic                  walk_start;
  logic            [3:0] dec_quad_ready;
  logic                  dec_win64;
  logic                  dec_mid_tu;
  logic                  walk_cmd_busy;
  logic                  walk_at_boundary;

  logic                  cu_push;
  jr_rdo_cu_info_t       cu_push_info;
  logic                  cu_pop;
  jr_rdo_cu_info_t       cu_head;
  logic                  cu_full;
  jr_rec_ctu_t           ctu_rec;

  assign start_pulse = (state_r == C_START);
  assign walk_start  = start_pulse;


  // Fine decision
  logic                                   dec_cand_rd_en;
  logic        [PU_IDX_W-1:0]             dec_cand_rd_pu;
  logic                                   dec_cmd_valid;
  jr_blk_cmd_t                            dec_cmd;

  logic        [        63:0]             dec_nxn;
  logic        [       255:0][MODE_W-1:0] dec_map4;
  logic        [        63:0][MODE_W-1:0] dec_map8;
  logic        [        15:0][MODE_W-1:0] dec_map16;
  logic        [         3:0][MODE_W-1:0] dec_map32;
  logic        [  MODE_W-1:0]             dec_mode64;
  logic        [        63:0][       2:0] dec_chroma_pm;
  logic        [ REUSE_W-1:0]             dec_reuse_blocks;
  logic        [        15:0][MODE_W-1:0] left_modes;
  logic                                   walk_cand_rd_en;
  logic        [PU_IDX_W-1:0]             walk_cand_rd_pu;
  logic                                   walk_cmd_valid;
  jr_blk_cmd_t                            walk_cmd;

  // Final depths: the left CTU's right column and a line of the CTU row above
  localparam int LINE_ENTRIES = MAX_PIC_WIDTH / 8;
  localparam int LINE_AW = $clog2(LINE_ENTRIES);

  logic [             7:0][1:0]      left_depth_r;
  logic [             7:0][1:0]      above_depth;
  logic [LINE_ENTRIES-1:0][1:0]      depth_line_r;
  logic [             7:0][7:0][1:0] final_depth;

  always_comb begin
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        if (!split[0]) final_depth[y][x] = 2'd0;
        else if (!split[1+2*(y/4)+(x/4)]) final_depth[y][x] = 2'd1;
        else if (!split[5+8*(y/4)+4*(x/4)+2*((y/2)%2)+((x/2)%2)]) final_depth[y][x] = 2'd2;
        else final_depth[y][x] = 2'd3;
      end
    end
    for (int x = 0; x < 8; x++) begin
      logic [LINE_AW-1:0] line_index;
      line_index = LINE_AW'({desc_r.x, 3'(x)});
      above_depth[x] = ((LINE_AW + 1)'(line_index) <= (LINE_AW + 1)'(LINE_ENTRIES - 1)) ?
          depth_line_r[line_index] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      for (int y = 0; y < 8; y++) left_depth_r[y] <= final_depth[y][7];
      for (int x = 0; x < 8; x++) depth_line_r[LINE_AW'({desc_r.x, 3'(x)})] <= final_depth[7][x];
    end
  end

  // Work limit, planned before the decision starts
  logic                      plan_cand_rd_en;
  logic       [PU_IDX_W-1:0] plan_cand_rd_pu;
  work_plan_t                plan;

  jr_rdo_plan #(
      .RDO_CAND(RDO_CAND)
  ) u_plan (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n),
      .i_frame_start  (i_frame_start),
      .i_budget       (i_cfg.work_budget),
      .i_start        (accept),
      .i_decided      (decided_r),
      .i_ts_en        (ts_en_r),
      .i_lim8_x       (lim8_x_r),
      .i_lim8_y       (lim8_y_r),
      .i_qg_depth     (qg_depth_r),
      .i_qg_qp        (qg_qp_r),
      .o_cand_rd_en   (plan_cand_rd_en),
      .o_cand_rd_pu   (plan_cand_rd_pu),
      .i_cand_rd_modes(i_cand_rd_modes),
      .o_ready        (plan_ready),
      .o_plan         (plan),
      .i_commit       (commit),
      .o_last_cycles  (),
      .o_last_steps   (),
      .o_last_removed ()
  );

  jr_rdo_dec #(
      .RDO_CAND(RDO_CAND)
  ) u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n),
      .i_start        (start_pulse && ctu_decided),
      .i_ctx          (ctx_snapshot),
      .i_sdh_en       (sdh_en_r),
      .i_ts_en        (ts_en_r),
      .i_bd10         (bd10_r),
      .i_lim8_x       (lim8_x_r),
      .i_lim8_y       (lim8_y_r),
      .i_qg_depth     (qg_depth_r),
      .i_qg_qp        (qg_qp_r),
      .i_plan         (plan),
      .i_left_avail   (left_avail_r),
      .i_above_avail  (above_avail_r),
      .i_left_modes   (left_modes),
      .i_left_depth   (left_depth_r),
      .i_above_depth  (above_depth),
      .o_cand_rd_en   (dec_cand_rd_en),
      .o_cand_rd_pu   (dec_cand_rd_pu),
      .i_cand_rd_modes(i_cand_rd_modes),
      .o_cmd_valid    (dec_cmd_valid),
      .o_cmd          (dec_cmd),
      .i_cg_valid     (cg_valid),
      .i_cg_cmd       (i_cg_cmd),
      .i_cg_lvl       (i_cg_lvl),
      .i_tu_done_valid(tu_done_valid),
      .i_tu_done_cmd  (i_tu_done_cmd),
      .i_tu_sse       (i_tu_sse),
      .o_done         (dec_done),
      .o_quad_ready   (dec_quad_ready),
      .o_win64        (dec_win64),
      .o_mid_tu       (dec_mid_tu),
      .i_walk_busy    (walk_cmd_busy),
      .o_split        (dec_split),
      .o_nxn          (dec_nxn),
      .o_map4         (dec_map4),
      .o_map8         (dec_map8),
      .o_map16        (dec_map16),
      .o_map32        (dec_map32),
      .o_mode64       (dec_mode64),
      .o_chroma_pm    (dec_chroma_pm),
      .o_reuse_blocks (dec_reuse_blocks),
      .o_sd_best_valid(o_sd_best_valid),
      .o_sd_best      (o_sd_best),
      .i_sd_done      (i_sd_done)
  );

  assign o_cand_rd_en = walk_cand_rd_en || dec_cand_rd_en || plan_cand_rd_en;
  assign o_cand_rd_pu = plan_cand_rd_en ? plan_cand_rd_pu :
      dec_cand_rd_en ? dec_cand_rd_pu : walk_cand_rd_pu;
  assign o_cand_rd_slot = desc_r.cand_slot;
  assign o_cmd_valid = walk_cmd_valid || dec_cmd_valid;
  assign o_cmd = dec_cmd_valid ? dec_cmd : walk_cmd;

  jr_rdo_walk #(
      .RDO_CAND(RDO_CAND)
  ) u_walk (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n),
      .i_start         (walk_start),
      .i_split         (split),
      .i_lim8_x        (lim8_x_r),
      .i_lim8_y        (lim8_y_r),
      .i_qg_depth      (qg_depth_r),
      .i_qg_qp         (qg_qp_r),
      .i_left_avail    (left_avail_r),
      .i_commit        (commit),
      .i_rollback      (rollback),
      .i_decided       (ctu_decided),
      .i_nxn           (dec_nxn),
      .i_map4          (dec_map4),
      .i_map8          (dec_map8),
      .i_map16         (dec_map16),
      .i_map32         (dec_map32),
      .i_mode64        (dec_mode64),
      .i_chroma_pm     (dec_chroma_pm),
      .i_quad_ready    (dec_quad_ready),
      .i_hold          (rb_pending_r),
      .i_dec_mid_tu    (dec_mid_tu),
      .o_cmd_busy      (walk_cmd_busy),
      .o_at_boundary   (walk_at_boundary),
      .o_cand_rd_en    (walk_cand_rd_en),
      .o_cand_rd_pu    (walk_cand_rd_pu),
      .i_cand_rd_modes (i_cand_rd_modes),
      .o_cu_push       (cu_push),
      .o_cu_info       (cu_push_info),
      .i_cu_full       (cu_full),
      .o_cmd_valid     (walk_cmd_valid),
      .o_cmd           (walk_cmd),
      .i_keep_residual (!desc_r.minimal),
      .o_keep_valid    (o_keep_valid),
      .o_keep          (o_keep),
      .i_blk_done_valid(blk_done_valid),
      .i_blk_done_cmd  (i_blk_done_cmd),
      .o_done          (walk_done),
      .o_busy          (walk_busy),
      .o_tu_count      (walk_tu_count),
      .o_left_modes    (left_modes)
  );

  jr_fifo #(
      .DEPTH(8),
      .WIDTH($bits(jr_rdo_cu_info_t))
  ) u_cu_fifo (
      .i_clk  (i_clk),
      .i_rst_n(unit_rst_n),
      .i_push (cu_push),
      .i_data (cu_push_info),
      .o_full (cu_full),
      .i_pop  (cu_pop),
      .o_data (cu_head),
      .o_empty(cu_info_empty),
      .o_count()
  );

  // Coder cycles of the CTU-level syntax: start, split flags, terminating bin, slice start and end
  logic [CYCLE_W-1:0] ctu_cycles_fixed;

  always_comb begin
    ctu_cycles_fixed = CYCLE_W'(CODER_CTU_START) + CYCLE_W'(1);
    if (!edge_split[0]) ctu_cycles_fixed = ctu_cycles_fixed + CYCLE_W'(1);
    for (int q = 0; q < 4; q++) begin
      if (split[0] && !edge_split[1+q] && (4 * (q % 2) < int'(lim8_x_r)) &&
          (4 * (q / 2) < int'(lim8_y_r))) begin
        ctu_cycles_fixed = ctu_cycles_fixed + CYCLE_W'(1);
      end
    end
    for (int i = 0; i < 16; i++) begin
      if (split[0] && split[1+i/4] && !edge_split[5+i]) begin
        ctu_cycles_fixed = ctu_cycles_fixed + CYCLE_W'(1);
      end
    end
    if (desc_r.first_in_slice) ctu_cycles_fixed = ctu_cycles_fixed + CYCLE_W'(CODER_SLICE_START);
    if (desc_r.last_in_slice) ctu_cycles_fixed = ctu_cycles_fixed + CYCLE_W'(1);
    if (desc_r.last_in_frame) ctu_cycles_fixed = ctu_cycles_fixed + CYCLE_W'(1);
  end

  always_comb begin
    ctu_rec                = '0;
    ctu_rec.tag            = desc_r.tag;
    ctu_rec.addr           = desc_r.addr;
    ctu_rec.x              = desc_r.x;
    ctu_rec.y              = desc_r.y;
    ctu_rec.slice_addr     = desc_r.slice_addr;
    ctu_rec.first_in_slice = desc_r.first_in_slice;
    ctu_rec.last_in_slice  = desc_r.last_in_slice;
    ctu_rec.last_in_frame  = desc_r.last_in_frame;
    ctu_rec.pass1          = desc_r.pass1;
    ctu_rec.minimal        = desc_r.minimal;
    ctu_rec.cycles         = ctu_cycles_fixed + rec_cycles;
    ctu_rec.split          = split;
    ctu_rec.ctu_qp         = ctu_qp_r;
    ctu_rec.bound          = allow_bound;
  end

  jr_rdo_rec #(
      .BIT_DEPTH   (BIT_DEPTH),
      .DROP_COUNT_W(DROP_COUNT_W),
      .CYCLES_W    (CYCLE_W)
  ) u_rec (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n),
      .i_ctu_open      (start_pulse),
      .i_base_ptr      (commit_ptr_r),
      .i_first_in_slice(desc_r.first_in_slice),
      .i_slice_qp      (slice_qp_r),
      .i_sdh_en        (sdh_en_r),
      .i_ts_en         (ts_en_r),
      .i_rollback      (rollback),
      .i_ctu_close     (run_done),
      .i_ctu_rec       (ctu_rec),
      .o_closed        (rec_closed),
      .o_end_ptr       (rec_end_ptr),
      .o_idle          (rec_idle),
      .i_cu_info_valid (!cu_info_empty),
      .i_cu_info       (cu_head),
      .o_cu_info_pop   (cu_pop),
      .i_cg_valid      (cg_valid),
      .i_cg_cmd        (i_cg_cmd),
      .i_cg_lvl        (i_cg_lvl),
      .i_keep_valid    (o_keep_valid),
      .i_keep          (o_keep),
      .o_drop_count    (rec_drop_count),
      .o_cycles        (rec_cycles),
      .o_cu_valid      (o_cu_valid),
      .o_cu            (o_cu),
      .o_cu_slot       (rec_cu_slot),
      .o_cu_slot_addr  (rec_cu_slot_addr),
      .o_ring_wr_en    (o_ring_wr_en),
      .o_ring_wr_addr  (o_ring_wr_addr),
      .o_ring_wr_data  (o_ring_wr_data)
  );

  // Hard bit bound of the CTU as written
  jr_rdo_allow #(
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_allow (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n),
      .i_sdh_en        (sdh_en_r),
      .i_ts_en         (ts_en_r),
      .i_bd10          (bd10_r),
      .i_sao_luma      (sao_luma_r),
      .i_sao_chroma    (sao_chroma_r),
      .i_byte_limit    (byte_limit_r),
      .i_init_ctx      (init_ctx),
      .i_ctu_open      (start_pulse),
      .i_base_ptr      (commit_ptr_r),
      .i_first_in_slice(desc_r.first_in_slice),
      .i_minimal       (desc_r.minimal),
      .i_ctu_x         (desc_r.x),
      .i_lim8_x        (lim8_x_r),
      .i_lim8_y        (lim8_y_r),
      .i_left_avail    (left_avail_r),
      .i_above_avail   (above_avail_r),
      .i_rollback      (rollback),
      .i_commit        (commit),
      .i_cu_slot       (rec_cu_slot),
      .i_cu_slot_addr  (rec_cu_slot_addr),
      .i_wr_en         (o_ring_wr_en),
      .i_wr_addr       (o_ring_wr_addr),
      .i_wr_data       (o_ring_wr_data),
      .o_bound         (allow_bound),
      .o_idle          (allow_idle)
  );

  // TU results from jr_recon
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tu_done_count_r <= '0;
    end else if (start_pulse || rollback) begin
      tu_done_count_r <= '0;
    end else if (tu_done_valid && i_tu_done_cmd.recon) begin
      tu_done_count_r <= tu_done_count_r + 1'b1;
    end
  end

  // Commit and hand-off
  // A commit or CTU start in the abort cycle is dropped, with the commit pointer
  // left where it was. Sent a cycle later, it would reach units that the abort
  // has already reset, and the coder would start on the aborted frame's CTU
  // after the abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r   <= '0;
      o_ring_commit  <= 1'b0;
      o_commit       <= 1'b0;
      o_cand_release <= 1'b0;
      o_ctu_start    <= 1'b0;
    end else if (i_abort) begin
      o_ring_commit  <= 1'b0;
      o_commit       <= 1'b0;
      o_cand_release <= 1'b0;
      o_ctu_start    <= 1'b0;
    end else begin
      o_ring_commit  <= commit;
      o_commit       <= commit;
      o_cand_release <= commit;
      o_ctu_start    <= start_pulse;
      if (commit) begin
        commit_ptr_r   <= rec_end_ptr;
        o_commit_bound <= ctu_rec.bound;
      end
    end
  end

  assign o_ring_commit_ptr = commit_ptr_r;
  // A 64x64 win discards the speculative quadrants once their blocks are back
  assign rollback = rb_pending_r && walk_at_boundary && !walk_busy && rec_idle && allow_idle &&
      cu_info_empty && (tu_done_count_r == walk_tu_count);

  // A rollback still pending at an abort belongs to the aborted CTU
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rb_pending_r <= 1'b0;
      o_rollback   <= 1'b0;
    end else begin
      o_rollback <= rollback;
      if (dec_win64) begin
        rb_pending_r <= 1'b1;
      end else if (rollback) begin
        rb_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_pulse) begin
      o_ctu <= desc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_abort) begin
      out_valid_r <= 1'b0;
    end else if (commit) begin
      out_valid_r <= 1'b1;
    end else if (i_desc_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      o_desc <= desc_r;
    end
  end

  assign o_desc_valid = out_valid_r;

  // Residual drops of the last CTU and whether it was coded minimally
  logic [DROP_COUNT_W-1:0] last_bit_drops_r;
  logic                    last_minimal_r;
  logic [     CYCLE_W-1:0] last_coder_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_bit_drops_r    <= '0;
      last_minimal_r      <= 1'b0;
      last_coder_cycles_r <= '0;
    end else if (commit) begin
      last_bit_drops_r    <= rec_drop_count;
      last_minimal_r      <= desc_r.minimal;
      last_coder_cycles_r <= ctu_rec.cycles;
    end
  end

  // Stage-2 cycles of the last CTU, from acceptance to commit, and the blocks its 64x64 reuse saved
  logic [CYCLE_W-1:0] ctu_cycles_r;
  logic [CYCLE_W-1:0] last_ctu_cycles_r;
  logic [REUSE_W-1:0] last_reuse_blocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_reuse_blocks_r <= '0;
    end else if (commit) begin
      last_reuse_blocks_r <= ctu_decided ? dec_reuse_blocks : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_cycles_r      <= '0;
      last_ctu_cycles_r <= '0;
    end else begin
      if (accept) begin
        ctu_cycles_r <= CYCLE_W'(1);
      end else if (state_r != C_IDLE && ctu_cycles_r != CYCLE_MAX) begin
        ctu_cycles_r <= ctu_cycles_r + 1'b1;
      end
      if (commit) begin
        last_ctu_cycles_r <= ctu_cycles_r;
      end
    end
  end

`ifndef SYNTHESIS
  // The abort pulse clears the descriptor valid, so a descriptor waiting in that cycle is dropped
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_valid && !i_desc_ready && !i_abort) |=> (o_desc_valid && $stable(
      o_desc
  )))
  else $error("jr_rdo: descriptor to the loop filter changed before it was taken");
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_recon_release |-> (slots_used_r != 2'd0))
  else $error("jr_rdo: recon slot released that was never taken");
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_commit |-> (ring_used <= PTR_W'(RING_DEPTH)))
  else $error("jr_rdo: ring overfilled");
  a_tu_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tu_done_valid && i_tu_done_cmd.recon) |-> (tu_done_count_r < walk_tu_count))
  else $error("jr_rdo: TU result without an issued TU");
  a_plan_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plan_cand_rd_en |-> !(dec_cand_rd_en || walk_cand_rd_en))
  else $error("jr_rdo: plan read the rough lists while the decision or the walker did");
`endif
endmodule
