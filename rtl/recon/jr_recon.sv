// Reconstruction for stage 2. Prediction and source blocks from jr_pred wait
// in an in-order queue until jr_itx returns the residual of the same block;
// the sum is clipped, compared with the source for the TU's SSE and, in the
// reconstruction pass, written to the recon CTU buffer and the neighbour
// buffers. The unit also keeps the QpY and TU-edge maps that jr_lf reads.
// Levels, keep verdicts and the configuration are registered at the ports,
// and every result leaves from a register.
module jr_recon
  import jr_pkg::*;
  import jr_pred_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input logic         i_ctu_start,
    input jr_ctu_desc_t i_ctu,

    // Prediction and source blocks from jr_pred
    input logic                              i_blk_valid,
    input jr_blk_cmd_t                       i_blk_cmd,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk_pred,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk_src,

    // Levels from jr_xfm
    input logic                           i_cg_valid,
    input jr_blk_cmd_t                    i_cg_cmd,
    input logic        [15:0][COEF_W-1:0] i_cg_lvl,

    // Control from jr_rdo
    input logic       i_keep_valid,
    input logic       i_keep,
    input logic       i_cu_valid,
    input jr_rec_cu_t i_cu,
    input logic       i_commit,
    input logic       i_rollback,

    // Best candidate of each decided PU, for the same-depth references
    input  logic        i_sd_best_valid,
    input  jr_sd_best_t i_sd_best,
    output logic        o_sd_done,

    // Results to jr_rdo
    output logic               o_tu_done_valid,
    output jr_blk_cmd_t        o_tu_done_cmd,
    output logic        [31:0] o_tu_sse,
    output logic               o_blk_done_valid,
    output jr_blk_cmd_t        o_blk_done_cmd,

    // Neighbour references for jr_pred, NB_LAT cycles
    input  logic                               i_nb_rd_en,
    input  logic                               i_nb_rd_sd,
    input  logic [         1:0]                i_nb_rd_level,
    input  logic [         1:0]                i_nb_rd_comp,
    input  logic [         3:0]                i_nb_rd_x4,
    input  logic [         3:0]                i_nb_rd_y4,
    output logic [  REF_SIDE:0][BIT_DEPTH-1:0] o_nb_rd_top,
    output logic [REF_SIDE-1:0][BIT_DEPTH-1:0] o_nb_rd_left,
    output logic                               o_nb_busy,

    // Recon CTU buffer read by jr_lf, one cycle latency
    input  logic                                 i_lf_rd_en,
    input  logic                                 i_lf_rd_slot,
    input  logic [REC_ADDR_W-1:0]                i_lf_rd_addr,
    output logic [          15:0][BIT_DEPTH-1:0] o_lf_rd_data,
    output logic [          63:0][     QP_W-1:0] o_lf_qpy_map,
    output logic [         255:0][          1:0] o_lf_edge_map,

    output logic o_idle
);

  localparam int CMD_W = $bits(jr_blk_cmd_t);
  localparam int QUEUE_W = CMD_W + 32 * BIT_DEPTH;
  localparam int QUEUE_DEPTH = 256;
  localparam int KEEP_DEPTH = 8;
  localparam int SQ_W = 2 * BIT_DEPTH + 2;
  localparam int BLK_SSE_W = SQ_W + 4;
  localparam int BUFFER_ADDR_W = $clog2(2 * REC_WORDS);
  localparam int DISCARD_W = $clog2(PRED_LAT + 1);

  typedef logic [BIT_DEPTH-1:0] sample_t;

  // Port registers
  jr_cfg_t cfg_r;
  logic cg_valid_r;
  jr_blk_cmd_t cg_cmd_r;
  logic [15:0][COEF_W-1:0] cg_lvl_r;
  logic keep_valid_r;
  logic keep_r;

  // CTU state
  logic recon_slot_r;
  logic last_in_frame_r;
  logic frame_busy_r;
  logic drop_r;
  logic work_rst_n;
  logic blk_in;
  logic cg_in;
  logic bd10_r;

  // Keep verdicts
  logic keep_push;
  logic keep_pop;
  logic keep_head;
  logic keep_empty;
  logic keep_full;
  logic [$clog2(KEEP_DEPTH+1)-1:0] keep_count;
  logic keep_now;
  logic keep_tu_r;
  logic keep_cg;
  logic tu_start_cg;
  logic [15:0][COEF_W-1:0] itx_lvl;

  // Inverse transform
  logic itx_valid;
  jr_blk_cmd_t itx_cmd;
  logic signed [15:0][15:0] itx_resid;
  logic itx_direct;
  logic itx_idle;
  logic itx_direct_next;
  logic [ITX_DIRECT_LAT:1] direct_r;
  logic done_early;
  logic done_late;
  logic blk_done_r;
  jr_blk_cmd_t blk_done_cmd_r;

  // Block queue
  logic queue_valid;
  logic [QUEUE_W-1:0] queue_data;
  logic queue_empty;
  jr_blk_cmd_t head_cmd;
  logic [15:0][BIT_DEPTH-1:0] head_pred;
  logic [15:0][BIT_DEPTH-1:0] head_src;

  // Reconstruction pipeline
  logic [15:0][BIT_DEPTH-1:0] rec1;
  logic valid1_r;
  jr_blk_cmd_t cmd1_r;
  logic [15:0][BIT_DEPTH-1:0] rec1_r;
  logic [15:0][BIT_DEPTH-1:0] src1_r;
  logic [3:0] bx1;
  logic [3:0] by1;
  logic [REC_ADDR_W-1:0] word1;
  logic [BUFFER_ADDR_W-1:0] buffer_wr_addr;
  logic [BUFFER_ADDR_W-1:0] buffer_rd_addr;
  logic valid2_r;
  jr_blk_cmd_t cmd2_r;
  logic [15:0][SQ_W-1:0] sq2_r;
  logic valid3_r;
  jr_blk_cmd_t cmd3_r;
  logic [BLK_SSE_W-1:0] sum3_r;
  logic [31:0] tu_acc_r;
  logic tu_done_r;
  jr_blk_cmd_t tu_cmd_r;
  logic [31:0] tu_sse_r;

  // Maps
  logic [1:0][63:0][QP_W-1:0] qpy_map_r;
  logic [1:0][255:0][1:0] edge_map_r;
  logic edge_tu_r;
  logic [DISCARD_W-1:0] discard_count_r;
  logic [3:0] edge_x4_r;
  logic [3:0] edge_y4_r;
  logic [4:0] edge_size_r;

  logic [63:0][QP_W-1:0] lf_qpy_map_r;
  logic [255:0][1:0] lf_edge_map_r;

  logic nb_busy;
  logic busy;
  logic wake;
  logic idle_r;

  // CTU and frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recon_slot_r <= 1'b0;
      last_in_frame_r <= 1'b0;
      bd10_r <= 1'b0;
    end else if (i_ctu_start) begin
      recon_slot_r <= i_ctu.recon_slot;
      last_in_frame_r <= i_ctu.last_in_frame;
      bd10_r <= (BIT_DEPTH > 8) && cfg_r.fmt_p010;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_busy_r <= 1'b0;
    end else if (i_abort) begin
      frame_busy_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_busy_r <= 1'b1;
    end else if (i_commit && last_in_frame_r) begin
      frame_busy_r <= 1'b0;
    end
  end

  // Abort
  // The queue, the inverse transform and the keep verdicts are cleared by the
  // abort. Levels of blocks that jr_xfm still holds keep arriving after it, and
  // a part of a TU would stall the inverse transform, so every block and level
  // is ignored until the next frame starts.
  // The abort's clear comes from a register, a cycle after the abort, because
  // it reaches a few thousand flops. In that cycle drop_r is already set and
  // holds back every result and write that the pipeline still makes. The
  // reset is not delayed, so the registers hold their reset values from the
  // cycle after a one-cycle reset.
  logic abort_clear_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_clear_n_r <= 1'b1;
    end else begin
      abort_clear_n_r <= !i_abort;
    end
  end

  assign work_rst_n = i_rst_n && abort_clear_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else if (i_abort) begin
      drop_r <= 1'b1;
    end else if (i_frame_start) begin
      drop_r <= 1'b0;
    end
  end

  assign blk_in = i_blk_valid && !drop_r;

  // Levels and keep verdicts a cycle late. The frame settings only change at
  // frame start, long before the first block, so one register covers them.
  // The data registers load in every cycle, because a load enable would put
  // the valid inputs on a few hundred flops.
  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  always_ff @(posedge i_clk) begin
    if (!work_rst_n) begin
      cg_valid_r   <= 1'b0;
      keep_valid_r <= 1'b0;
    end else begin
      cg_valid_r   <= i_cg_valid && !drop_r;
      keep_valid_r <= i_keep_valid && !drop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cg_cmd_r <= i_cg_cmd;
    cg_lvl_r <= i_cg_lvl;
    keep_r   <= i_keep;
  end

  assign cg_in = cg_valid_r;

  // Keep verdicts, taken by the first CG of each reconstruction-pass TU
  assign tu_start_cg = cg_in && cg_cmd_r.recon && (cg_cmd_r.blk == '0);
  assign keep_pop = tu_start_cg && !keep_empty;
  assign keep_push = keep_valid_r && !(tu_start_cg && keep_empty);
  assign keep_now = keep_empty ? keep_r : keep_head;

  jr_fifo #(
      .DEPTH(KEEP_DEPTH),
      .WIDTH(1)
  ) u_keep (
      .i_clk  (i_clk),
      .i_rst_n(work_rst_n),
      .i_push (keep_push),
      .i_data (keep_r),
      .o_full (keep_full),
      .i_pop  (keep_pop),
      .o_data (keep_head),
      .o_empty(keep_empty),
      .o_count(keep_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_tu_r <= 1'b1;
    end else if (tu_start_cg) begin
      keep_tu_r <= keep_now;
    end
  end

  always_comb begin
    if (!cg_cmd_r.recon) begin
      keep_cg = 1'b1;
    end else if (cg_cmd_r.blk == '0) begin
      keep_cg = keep_now;
    end else begin
      keep_cg = keep_tu_r;
    end
    itx_lvl = keep_cg ? cg_lvl_r : '0;
  end

  jr_itx_lanes u_itx (
      .i_clk           (i_clk),
      .i_rst_n         (work_rst_n),
      .i_cfg           (cfg_r),
      .i_valid         (cg_in),
      .i_cmd           (cg_cmd_r),
      .i_lvl           (itx_lvl),
      .i_next_valid    (i_cg_valid && !drop_r),
      .i_next_log2_size(i_cg_cmd.log2_size),
      .o_direct_next   (itx_direct_next),
      .o_valid         (itx_valid),
      .o_cmd           (itx_cmd),
      .o_resid         (itx_resid),
      .o_direct        (itx_direct),
      .o_idle          (itx_idle)
  );

  // Prediction waits here for its residual
  jr_recon_blkq #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(work_rst_n),
      .i_push (blk_in),
      .i_data ({i_blk_cmd, i_blk_pred, i_blk_src}),
      .i_pop  (itx_valid),
      .o_valid(queue_valid),
      .o_data (queue_data),
      .o_empty(queue_empty)
  );

  assign {head_cmd, head_pred, head_src} = queue_data;

  // Stage 1: add and clip
  always_comb begin
    logic signed [17:0] sum;
    logic signed [17:0] max_value;
    max_value = bd10_r ? 18'sd1023 : 18'sd255;
    for (int i = 0; i < 16; i++) begin
      sum = $signed(18'(head_pred[i])) + 18'($signed(itx_resid[i]));
      if (sum < 0) begin
        sum = '0;
      end else if (sum > max_value) begin
        sum = max_value;
      end
      rec1[i] = sample_t'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!work_rst_n) begin
      valid1_r  <= 1'b0;
      valid2_r  <= 1'b0;
      valid3_r  <= 1'b0;
      tu_done_r <= 1'b0;
    end else begin
      valid1_r  <= itx_valid;
      valid2_r  <= valid1_r;
      valid3_r  <= valid2_r;
      tu_done_r <= valid3_r && (cmd3_r.blk == 6'((1 << (2 * (int'(cmd3_r.log2_size) - 2))) - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (itx_valid) begin
      cmd1_r <= head_cmd;
      rec1_r <= rec1;
      src1_r <= head_src;
    end
  end

  // Stage 2: block done, buffer writes and squared differences
  always_comb begin
    logic [2:0] width_log;
    logic [5:0] col_mask;
    width_log = cmd1_r.log2_size - 3'd2;
    col_mask = 6'((1 << width_log) - 1);
    bx1 = cmd1_r.x4 + 4'(cmd1_r.blk & col_mask);
    by1 = cmd1_r.y4 + 4'(cmd1_r.blk >> width_log);
    case (cmd1_r.comp)
      COMP_CB: word1 = REC_BASE_CB + REC_ADDR_W'({by1[2:0], bx1[2:0]});
      COMP_CR: word1 = REC_BASE_CR + REC_ADDR_W'({by1[2:0], bx1[2:0]});
      default: word1 = REC_ADDR_W'({by1, bx1});
    endcase
  end

  // Block done, from a register. A block on the direct path of jr_itx is
  // reported in the cycle after its levels arrive, four cycles before its
  // recon write, and any other block in the cycle after its residual leaves
  // jr_itx. The next TU's reference read comes at least three cycles after
  // the report, and the edge store forwards writes that late.
  always_ff @(posedge i_clk) begin
    if (!work_rst_n) begin
      direct_r <= '0;
    end else begin
      direct_r <= {direct_r[ITX_DIRECT_LAT-1:1], itx_direct};
    end
  end

  assign done_early = itx_direct_next && i_cg_cmd.recon;
  assign done_late = itx_valid && !direct_r[ITX_DIRECT_LAT] && head_cmd.recon;

  always_ff @(posedge i_clk) begin
    if (!work_rst_n) begin
      blk_done_r <= 1'b0;
    end else begin
      blk_done_r <= done_early || done_late;
    end
  end

  always_ff @(posedge i_clk) begin
    blk_done_cmd_r <= done_early ? i_cg_cmd : head_cmd;
  end

  assign o_blk_done_valid = blk_done_r && !drop_r;
  assign o_blk_done_cmd = blk_done_cmd_r;

  // Slot 1 starts at word REC_WORDS
  assign buffer_wr_addr = (BUFFER_ADDR_W)'(word1) + (recon_slot_r ? BUFFER_ADDR_W'(REC_WORDS) : '0);
  assign buffer_rd_addr = (BUFFER_ADDR_W)'(i_lf_rd_addr) +
      (i_lf_rd_slot ? BUFFER_ADDR_W'(REC_WORDS) : '0);

  jr_ram_1r1w #(
      .DEPTH(2 * REC_WORDS),
      .WIDTH(16 * BIT_DEPTH)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (valid1_r && cmd1_r.recon && !drop_r),
      .i_wr_addr(buffer_wr_addr),
      .i_wr_data(rec1_r),
      .i_rd_en  (i_lf_rd_en),
      .i_rd_addr(buffer_rd_addr),
      .o_rd_data(o_lf_rd_data)
  );

  // Same-depth edges of the decision pass
  logic                       sd_wr_en;
  logic                       sd_wr_kept;
  logic                       sd_done;
  logic [ 1:0]                sd_wr_level;
  logic [ 3:0]                sd_wr_bx;
  logic [ 3:0]                sd_wr_by;
  logic [15:0][BIT_DEPTH-1:0] sd_wr_blk;

  logic sd_busy;

  jr_recon_sd #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_sd (
      .i_clk       (i_clk),
      .i_rst_n     (work_rst_n),
      .i_blk_valid (valid1_r && !cmd1_r.recon && (cmd1_r.comp == COMP_Y) && !drop_r),
      .i_blk_cmd   (cmd1_r),
      .i_blk_bx    (bx1),
      .i_blk_by    (by1),
      .i_blk       (rec1_r),
      .i_best_valid(i_sd_best_valid && !drop_r),
      .i_best      (i_sd_best),
      .o_done      (sd_done),
      .o_busy      (sd_busy),
      .o_wr_en     (sd_wr_en),
      .o_wr_level  (sd_wr_level),
      .o_wr_bx     (sd_wr_bx),
      .o_wr_by     (sd_wr_by),
      .o_wr_blk    (sd_wr_blk)
  );

  assign o_sd_done  = sd_done && !drop_r;
  assign sd_wr_kept = sd_wr_en && !drop_r;

  jr_recon_nb #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_nb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctu_start  (i_ctu_start),
      .i_ctu_x      (i_ctu.x),
      .i_commit     (i_commit),
      .i_wr_en      (valid1_r && cmd1_r.recon && !drop_r),
      .i_wr_comp    (cmd1_r.comp),
      .i_wr_bx      (bx1),
      .i_wr_by      (by1),
      .i_wr_blk     (rec1_r),
      .i_sd_wr_en   (sd_wr_kept),
      .i_sd_wr_level(sd_wr_level),
      .i_sd_wr_bx   (sd_wr_bx),
      .i_sd_wr_by   (sd_wr_by),
      .i_sd_wr_blk  (sd_wr_blk),
      .i_rd_en      (i_nb_rd_en),
      .i_rd_sd      (i_nb_rd_sd),
      .i_rd_level   (i_nb_rd_level),
      .i_rd_comp    (i_nb_rd_comp),
      .i_rd_x4      (i_nb_rd_x4),
      .i_rd_y4      (i_nb_rd_y4),
      .o_top        (o_nb_rd_top),
      .o_left       (o_nb_rd_left),
      .o_busy       (nb_busy)
  );

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      cmd2_r <= cmd1_r;
      for (int i = 0; i < 16; i++) begin
        logic signed [SQ_W-1:0] diff;
        diff = $signed(SQ_W'(src1_r[i])) - $signed(SQ_W'(rec1_r[i]));
        sq2_r[i] <= SQ_W'(diff * diff);
      end
    end
  end

  // Stage 3: block sum
  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      logic [BLK_SSE_W-1:0] sum;
      sum = '0;
      for (int i = 0; i < 16; i++) begin
        sum = sum + BLK_SSE_W'(sq2_r[i]);
      end
      cmd3_r <= cmd2_r;
      sum3_r <= sum;
    end
  end

  // Stage 4: TU sum
  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      logic [31:0] acc;
      acc = ((cmd3_r.blk == '0) ? 32'd0 : tu_acc_r) + 32'(sum3_r);
      tu_acc_r <= acc;
      tu_cmd_r <= cmd3_r;
      tu_sse_r <= acc;
    end
  end

  assign o_tu_done_valid = tu_done_r && !drop_r;
  assign o_tu_done_cmd = tu_cmd_r;
  assign o_tu_sse = tu_sse_r;

  // QpY map from the reconstruction-pass CUs
  always_ff @(posedge i_clk) begin
    if (i_cu_valid) begin
      for (int y8 = 0; y8 < 8; y8++) begin
        for (int x8 = 0; x8 < 8; x8++) begin
          if ((y8 >> i_cu.log2_size_m3) == (int'(i_cu.y8) >> i_cu.log2_size_m3) &&
              (x8 >> i_cu.log2_size_m3) == (int'(i_cu.x8) >> i_cu.log2_size_m3)) begin
            qpy_map_r[recon_slot_r][y8*8+x8] <= i_cu.qpy;
          end
        end
      end
    end
  end

  // TU-edge map from the reconstruction-pass luma TUs, one cycle after the
  // TU's first block, cleared at CTU start and on rollback. Blocks that were
  // commanded before a rollback still arrive for PRED_LAT cycles after it;
  // they are discarded work, so they leave the map alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_count_r <= '0;
    end else if (i_rollback) begin
      discard_count_r <= DISCARD_W'(PRED_LAT);
    end else if (discard_count_r != '0) begin
      discard_count_r <= discard_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_tu_r <= 1'b0;
    end else begin
      edge_tu_r <= i_blk_valid && i_blk_cmd.recon && (i_blk_cmd.comp == COMP_Y) &&
          (i_blk_cmd.blk == '0) && !i_rollback && (discard_count_r == '0) && !i_abort && !drop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_blk_valid) begin
      edge_x4_r   <= i_blk_cmd.x4;
      edge_y4_r   <= i_blk_cmd.y4;
      edge_size_r <= 5'd1 << (i_blk_cmd.log2_size - 3'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_map_r <= '0;
    end else if (i_ctu_start) begin
      edge_map_r[i_ctu.recon_slot] <= '0;
    end else if (i_rollback) begin
      edge_map_r[recon_slot_r] <= '0;
    end else if (edge_tu_r) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          if (4'(x) == edge_x4_r && 5'(y) >= 5'(edge_y4_r) && 5'(y) < 5'(edge_y4_r) + edge_size_r) begin
            edge_map_r[recon_slot_r][y*16+x][0] <= 1'b1;
          end
          if (4'(y) == edge_y4_r && 5'(x) >= 5'(edge_x4_r) && 5'(x) < 5'(edge_x4_r) + edge_size_r) begin
            edge_map_r[recon_slot_r][y*16+x][1] <= 1'b1;
          end
        end
      end
    end
  end

  // Maps of the slot that jr_lf reads, a cycle late. jr_lf holds its slot
  // from the CTU's descriptor on and reads the maps only after its recon
  // buffer reads, which run this unit's clock.
  always_ff @(posedge i_clk) begin
    lf_qpy_map_r  <= qpy_map_r[i_lf_rd_slot];
    lf_edge_map_r <= edge_map_r[i_lf_rd_slot];
  end

  assign o_lf_qpy_map = lf_qpy_map_r;
  assign o_lf_edge_map = lf_edge_map_r;

  assign o_nb_busy = frame_busy_r;

  // Idle, registered. The register is only set after a cycle that was idle
  // and took no work at the ports, so the unit is idle whenever it is set,
  // and it falls in the cycle after the work arrives.
  assign busy = !queue_empty || !itx_idle || nb_busy || valid1_r || valid2_r || valid3_r ||
      tu_done_r || sd_busy || edge_tu_r || (discard_count_r != '0) || cg_valid_r ||
      keep_valid_r || blk_done_r;
  assign wake = i_blk_valid || i_cg_valid || i_keep_valid || i_cu_valid || i_commit ||
      i_rollback || i_ctu_start || i_nb_rd_en || i_lf_rd_en || i_sd_best_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= !busy && !wake;
    end
  end

  assign o_idle = idle_r;

  logic unused_fields;
  assign unused_fields = ^{cfg_r, i_ctu, i_cu, keep_full, keep_count, itx_cmd};

`ifndef SYNTHESIS
  a_residual_matches_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    itx_valid |-> queue_valid && (head_cmd.comp == itx_cmd.comp) &&
        (head_cmd.x4 == itx_cmd.x4) && (head_cmd.y4 == itx_cmd.y4) &&
        (head_cmd.blk == itx_cmd.blk) && (head_cmd.recon == itx_cmd.recon));

  a_no_results_while_dropping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_r |-> !o_tu_done_valid && !o_blk_done_valid);

  a_keep_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_valid_r |-> !keep_full);

  a_keep_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tu_start_cg |-> !keep_empty || keep_valid_r);

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_early && done_late));

  a_commit_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> queue_empty && !valid1_r);

  // The published latencies must match the pipeline above
  initial begin
    assert (NB_LAT == 2 && RECON_LAT == 1 && RECON_SSE_LAT == 4 && TOP_LINE_LOAD_CYCLES == 3);
  end
`endif

endmodule
