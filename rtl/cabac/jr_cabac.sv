// Coefficient ring, binarization and arithmetic coding
//
// The ring holds the CTU records that stage 2 commits. jr_cabac_walk reads
// them in order, hands the SAO syntax to jr_cabac_sao and each coded TB to
// jr_cabac_resid. All three produce coder ops that pass through one register
// into jr_cabac_bac, which emits the byte tokens and reports each CTU's bits,
// bins and contexts as feedback. An abort resets the coder side and drops
// what the ring holds.
module jr_cabac
  import jr_pkg::*;
  import jr_cabac_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    // Coefficient ring, written by stage 2
    input  logic               i_ring_wr_en,
    input  logic [RING_AW-1:0] i_ring_wr_addr,
    input  logic [ RING_W-1:0] i_ring_wr_data,
    input  logic               i_ring_commit,
    input  logic [  RING_AW:0] i_ring_commit_ptr,
    output logic [  RING_AW:0] o_ring_rd_ptr,

    // SAO parameters
    input  logic    i_sao_valid,
    output logic    o_sao_ready,
    input  jr_sao_t i_sao,

    // Feedback after each CTU
    output logic        o_fb_valid,
    output jr_fb_t      o_fb,
    output jr_ctx_set_t o_fb_ctx,

    // Tokens to the NAL packer
    output logic    o_tok_valid,
    input  logic    i_tok_ready,
    output jr_tok_t o_tok,

    output jr_coder_obs_t o_obs,
    output logic          o_stream_wait,
    output logic          o_idle
);

  // Abort resets the coder, the residual binarizer and the context init
  logic abort_r;
  logic core_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= i_abort;
    end
  end

  assign core_rst_n = i_rst_n && !abort_r;

  // Job fields and SAO set, registered at our ports
  // Every reader of the job fields acts at least two cycles after the fields change
  // (the frame start opens our clock for that), so a copy keeps the settings' deep
  // logic off the register block's output. The SAO set is held the same way, and the
  // walker sees it one cycle after it arrives. The loop filter holds the set until we
  // take it, so the copy is complete whenever sao_full_r is set.
  jr_cfg_t cfg_r;
  jr_sao_t sao_r;
  logic    sao_full_r;
  logic    sao_take;

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sao_full_r <= 1'b0;
    end else begin
      sao_full_r <= i_sao_valid && !sao_take && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sao_valid) begin
      sao_r <= i_sao;
    end
  end

  assign o_sao_ready = sao_take;

  // Ring
  logic [RING_AW:0] commit_ptr_r;
  logic ring_rd_en;
  logic [RING_AW-1:0] ring_rd_addr;
  logic [RING_W-1:0] ring_rd_data;
  logic walk_rd_en;
  logic [RING_AW-1:0] walk_rd_addr;
  logic resid_rd_en;
  logic [RING_AW-1:0] resid_rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r <= '0;
    end else if (i_ring_commit) begin
      commit_ptr_r <= i_ring_commit_ptr;
    end
  end

  assign ring_rd_en   = walk_rd_en || resid_rd_en;
  assign ring_rd_addr = resid_rd_en ? resid_rd_addr : walk_rd_addr;

  jr_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_W)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (i_ring_wr_en),
      .i_wr_addr(i_ring_wr_addr),
      .i_wr_data(i_ring_wr_data),
      .i_rd_en  (ring_rd_en),
      .i_rd_addr(ring_rd_addr),
      .o_rd_data(ring_rd_data)
  );

  // Context initialisation. Every slice of a frame starts from the job QP, so
  // we compute the set once at frame start and each slice start only loads it.
  // The start waits for the abort reset to end: our clock is gated off after an
  // abort, so abort_r can still hold the core in reset when the next frame starts.
  logic init_pending_r;
  logic init_start;
  logic init_busy;
  jr_ctx_set_t init_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_pending_r <= 1'b0;
    end else if (i_frame_start) begin
      init_pending_r <= 1'b1;
    end else if (core_rst_n) begin
      init_pending_r <= 1'b0;
    end
  end

  assign init_start = init_pending_r && core_rst_n;

  jr_ctx_init u_ctx_init (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_start(init_start),
      .i_qp   (cfg_r.qp),
      .o_busy (init_busy),
      .o_ctx  (init_ctx)
  );

  // Record walker and residual binarizer
  logic walk_op_valid;
  jr_bin_op_t walk_op;
  logic resid_op_valid;
  jr_bin_op_t resid_op;
  logic op_take;
  logic tb_start;
  jr_rec_tu_t tb_hdr;
  logic [RING_AW-1:0] tb_base;
  logic tb_done;
  logic port_free;
  logic resid_busy;
  logic ctu_open;
  logic ctu_close;
  logic sao_wait;
  logic init_wait;
  logic ring_wait;
  logic drain_wait;
  logic walk_busy;
  logic sao_start;
  logic left_ok;
  logic up_ok;
  logic sao_done;
  logic sao_op_valid;
  jr_bin_op_t sao_op;
  logic seg_check;
  logic [31:0] seg_bound;
  logic seg_drained;
  logic seg_done;
  logic seg_break;

  jr_cabac_walk #(
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg_r),
      .i_abort       (abort_r),
      .i_commit_ptr  (commit_ptr_r),
      .o_rd_ptr      (o_ring_rd_ptr),
      .o_ring_rd_en  (walk_rd_en),
      .o_ring_rd_addr(walk_rd_addr),
      .i_ring_rd_data(ring_rd_data),
      .i_sao_valid   (sao_full_r),
      .o_sao_ready   (sao_take),
      .o_sao_start   (sao_start),
      .o_left_ok     (left_ok),
      .o_up_ok       (up_ok),
      .i_sao_done    (sao_done),
      .i_init_busy   (init_busy),
      .o_tb_start    (tb_start),
      .o_tb_hdr      (tb_hdr),
      .o_tb_base     (tb_base),
      .i_tb_done     (tb_done),
      .i_port_free   (port_free),
      .o_seg_check   (seg_check),
      .o_seg_bound   (seg_bound),
      .i_seg_drained (seg_drained),
      .i_seg_done    (seg_done),
      .i_seg_break   (seg_break),
      .o_op_valid    (walk_op_valid),
      .i_op_ready    (op_take),
      .o_op          (walk_op),
      .o_ctu_open    (ctu_open),
      .o_ctu_close   (ctu_close),
      .o_sao_wait    (sao_wait),
      .o_init_wait   (init_wait),
      .o_ring_wait   (ring_wait),
      .o_drain_wait  (drain_wait),
      .o_busy        (walk_busy)
  );

  jr_cabac_resid u_resid (
      .i_clk      (i_clk),
      .i_rst_n    (core_rst_n),
      .i_sdh_en   (cfg_r.sdh_en),
      .i_ts_en    (cfg_r.ts_en),
      .i_start    (tb_start),
      .i_hdr      (tb_hdr),
      .i_base     (tb_base),
      .o_done     (tb_done),
      .o_busy     (resid_busy),
      .o_port_free(port_free),
      .o_rd_en    (resid_rd_en),
      .o_rd_addr  (resid_rd_addr),
      .i_rd_data  (ring_rd_data[RING_PAYLOAD_W-1:0]),
      .o_op_valid (resid_op_valid),
      .i_op_ready (op_take),
      .o_op       (resid_op)
  );

  jr_cabac_sao #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_sao (
      .i_clk       (i_clk),
      .i_rst_n     (core_rst_n),
      .i_sao_luma  (cfg_r.sao_luma),
      .i_sao_chroma(cfg_r.sao_chroma),
      .i_p010      (cfg_r.fmt_p010),
      .i_start     (sao_start),
      .i_sao       (sao_r),
      .i_left_ok   (left_ok),
      .i_up_ok     (up_ok),
      .o_done      (sao_done),
      .o_op_valid  (sao_op_valid),
      .i_op_ready  (op_take),
      .o_op        (sao_op)
  );

  // Op register in front of the coder
  logic op_valid_r;
  jr_bin_op_t op_r;
  logic bac_ready;

  assign op_take = !op_valid_r || bac_ready;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      op_valid_r <= 1'b0;
    end else if (op_take) begin
      op_valid_r <= walk_op_valid || resid_op_valid || sao_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_take && (walk_op_valid || resid_op_valid || sao_op_valid)) begin
      op_r <= resid_op_valid ? resid_op : sao_op_valid ? sao_op : walk_op;
    end
  end

  // Arithmetic coder
  logic ctu_done;
  logic [31:0] ctu_bits;
  logic [23:0] ctu_bins;
  logic [FRAME_TAG_W-1:0] ctu_tag;
  logic [CTU_ADDR_W-1:0] ctu_addr;
  logic [31:0] ctu_bits_run;
  logic bac_drained;
  logic bac_empty;

  jr_cabac_bac u_bac (
      .i_clk         (i_clk),
      .i_rst_n       (core_rst_n),
      .i_valid       (op_valid_r),
      .o_ready       (bac_ready),
      .i_op          (op_r),
      .i_init_ctx    (init_ctx),
      .o_ctx         (o_fb_ctx),
      .o_ctu_done    (ctu_done),
      .o_ctu_bits    (ctu_bits),
      .o_ctu_bins    (ctu_bins),
      .o_ctu_tag     (ctu_tag),
      .o_ctu_addr    (ctu_addr),
      .o_ctu_bits_run(ctu_bits_run),
      .o_tok_valid   (o_tok_valid),
      .i_tok_ready   (i_tok_ready),
      .o_tok         (o_tok),
      .o_drained     (bac_drained),
      .o_empty       (bac_empty)
  );

  // Segment break decision
  assign seg_drained = !op_valid_r && bac_drained;

  jr_cabac_seg u_seg (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n),
      .i_cfg          (cfg_r),
      .i_seg_start    (op_take && walk_op_valid && walk_op.op == OP_SEG_START),
      .i_seg_dependent(walk_op.dependent),
      .i_seg_addr     (walk_op.addr),
      .i_fb_valid     (ctu_done),
      .i_fb_bits      (ctu_bits),
      .i_ctu_bits     (ctu_bits_run),
      .i_tok_valid    (o_tok_valid),
      .i_tok_ready    (i_tok_ready),
      .i_tok_kind     (o_tok.kind),
      .i_tok_data     (o_tok.data),
      .i_drained      (seg_drained),
      .i_check        (seg_check),
      .i_bound        (seg_bound),
      .o_done         (seg_done),
      .o_break        (seg_break)
  );

  // Where each CTU's cycles go. A counted cycle either hands an op to the
  // coder or is a bubble of the walker or the residual binarizer. The waits
  // for the ring, the SAO parameters, the context set and stream space are
  // kept apart and left out of the CTU's count. The segment check waits for
  // the next CTU's commit and for the coder to drain, and those cycles go to
  // the ring and stream waits.
  logic op_offer;
  logic count_cycle;
  logic seg_checked_r;
  logic checked_r;
  jr_coder_obs_t run_r;
  jr_coder_obs_t obs_r;

  assign op_offer = walk_op_valid || resid_op_valid || sao_op_valid;
  assign count_cycle = ctu_open && !sao_wait && !init_wait && !ring_wait && !drain_wait &&
      !(op_offer && !op_take);

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      run_r <= '0;
    end else if (ctu_close) begin
      run_r <= '0;
    end else begin
      if (count_cycle && run_r.cycles != '1) run_r.cycles <= run_r.cycles + 1'b1;
      if (op_offer && op_take && run_r.op_cycles != '1) run_r.op_cycles <= run_r.op_cycles + 1'b1;
      if (count_cycle && !op_offer && resid_busy && run_r.resid_bubbles != '1)
        run_r.resid_bubbles <= run_r.resid_bubbles + 1'b1;
      if (count_cycle && !op_offer && !resid_busy && run_r.walk_bubbles != '1)
        run_r.walk_bubbles <= run_r.walk_bubbles + 1'b1;
      if ((sao_wait || init_wait) && run_r.sao_wait != '1) run_r.sao_wait <= run_r.sao_wait + 1'b1;
      if (((op_offer && !op_take) || drain_wait) && run_r.stream_wait != '1)
        run_r.stream_wait <= run_r.stream_wait + 1'b1;
      if ((!ctu_open || ring_wait) && run_r.ring_wait != '1)
        run_r.ring_wait <= run_r.ring_wait + 1'b1;
    end
  end

  // The counts of a CTU include its closing op, which ctu_close marks
  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      obs_r <= '0;
    end else if (ctu_close) begin
      obs_r <= run_r;
      obs_r.cycles <= run_r.cycles + 1'b1;
      obs_r.op_cycles <= run_r.op_cycles + 1'b1;
    end
  end

  // Whether the CTU went through the segment check
  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      seg_checked_r <= 1'b0;
      checked_r <= 1'b0;
    end else begin
      if (ctu_close) begin
        seg_checked_r <= 1'b0;
      end else if (seg_done) begin
        seg_checked_r <= 1'b1;
      end
      if (ctu_close) checked_r <= seg_checked_r;
    end
  end

  // Feedback
  assign o_fb_valid = ctu_done;
  assign o_fb.tag = ctu_tag;
  assign o_fb.addr = ctu_addr;
  assign o_fb.bits = ctu_bits;
  assign o_fb.bin_count = ctu_bins;
  assign o_fb.cycles = obs_r.cycles;
  assign o_obs = obs_r;
  assign o_stream_wait = op_offer && !op_take;

  // Idle once the ring is drained and every token has gone out. A pending context
  // init keeps the clock running, or the set would only start on the first ring write
  // and the slice start would wait for it.
  assign o_idle = !abort_r && !walk_busy && !op_valid_r && bac_empty && !init_pending_r &&
      !init_busy && !ctu_done && (commit_ptr_r == o_ring_rd_ptr);

`ifndef SYNTHESIS
  a_one_producer :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) $onehot0(
      {walk_op_valid, resid_op_valid, sao_op_valid}
  ));

  // Every counted cycle past the CTU start carries an op
  a_ctu_cycles :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
    o_fb_valid |-> o_obs.cycles == o_obs.op_cycles + 16'(CTU_FIXED_CYCLES) +
        (checked_r ? 16'(SEG_CHECK_CYCLES) : 16'd0))
  else
    $error(
        "CTU %0d: %0d cycles, %0d ops, %0d walker and %0d residual bubbles",
        o_fb.addr,
        o_obs.cycles,
        o_obs.op_cycles,
        o_obs.walk_bubbles,
        o_obs.resid_bubbles
    );

  // The walk takes the commit pointer as its read pointer in the cycle after an
  // abort, so a commit then would leave a CTU of the aborted frame to be coded
  a_no_commit_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r |-> !i_ring_commit);

  a_ring_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_commit |-> (i_ring_commit_ptr - o_ring_rd_ptr) <= (RING_AW + 1)'(RING_DEPTH));

`endif

endmodule
