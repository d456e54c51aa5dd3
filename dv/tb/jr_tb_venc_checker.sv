// Measurements inside jr_venc, bound to it by the testbench: unit idle checks, clock-enable
// counts and the stage-3 cycles of each CTU
module jr_tb_venc_checker
  import jr_pkg::*;
  import jr_cabac_pkg::jr_bin_op_t;
  import jr_cabac_pkg::OP_TERM;
  import jr_cabac_pkg::OP_BINS;
  import jr_cabac_pkg::BYPASS_MAX;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_frame_start,
    input logic                 i_frame_active,
    input logic                 i_abort,
    input logic [NUM_UNITS-1:0] i_unit_idle,
    input logic [NUM_UNITS-1:0] i_unit_wake,
    input logic [NUM_UNITS-1:0] i_unit_clk_en,

    // AXI
    input logic i_ar_valid,
    input logic i_ar_ready,
    input logic i_r_valid,
    input logic i_r_ready,
    input logic i_r_last,

    // Handshakes between the units
    input logic         i_fetch_desc_valid,
    input logic         i_fetch_desc_ready,
    input jr_ctu_desc_t i_fetch_desc,
    input logic         i_src_slot_release,
    input logic         i_rmd_src_rd_en,
    input logic         i_cand_rd_en,
    input logic         i_cand_release,
    input logic         i_rmd_desc_valid,
    input logic         i_rmd_desc_ready,
    input logic         i_rc_desc_valid,
    input logic         i_rc_desc_ready,
    input logic         i_s2_desc_valid,
    input logic         i_s2_desc_ready,
    input logic         i_s2_ctu_start,
    input logic         i_s2_src_rd_en,
    input logic         i_nb_rd_en,
    input logic         i_cmd_valid,
    input logic         i_blk_valid,
    input logic         i_cg_valid,
    input logic         i_tu_done_valid,
    input logic         i_blk_done_valid,
    input logic         i_lf_ctu_done,
    input logic         i_lf_rec_rd_en,
    input logic         i_lf_src_rd_en,
    input logic         i_lf_aw_valid,
    input logic         i_lf_aw_ready,
    input logic         i_lf_w_valid,
    input logic         i_lf_b_valid,
    input logic         i_lf_b_ready,
    input logic         i_sao_valid,
    input logic         i_sao_ready,
    input logic         i_ring_wr_en,
    input logic         i_ring_commit,
    input logic [RING_AW:0] i_ring_commit_ptr,
    input logic [RING_AW:0] i_ring_rd_ptr,
    input logic         i_fb_valid,
    input logic         i_coder_stream_wait,
    input logic         i_bin_valid,
    input jr_bin_op_t   i_bin_op,
    input logic         i_tok_valid,
    input logic         i_tok_ready,
    input jr_tok_t      i_tok,
    input logic         i_nal_aw_valid,
    input logic         i_nal_aw_ready,
    input logic         i_nal_w_valid,
    input logic         i_nal_b_valid,
    input logic         i_nal_b_ready
);

  // Unit idle within 16 cycles of running out of work. A unit has work while a
  // handshake or request is on its ports, or while a CTU, block or burst it has
  // taken is not yet handed on. The loop filter hands a CTU on at its CTU end, not
  // at the slot release, since the write-back and the line store come after it.
  // Frame start gives the decision pass and the coder their context initialisation and
  // the packer its parameter sets, and a segment start or frame end token gives the
  // packer a header or a flush. That work ends when the unit first reports idle. The
  // checks run with +unit_idle_checks.
  localparam int IDLE_LIMIT = 16;

  bit idle_checks;
  initial idle_checks = $test$plusargs("unit_idle_checks");

  int fetch_slots;
  int fetch_reads;
  bit fetch_last_out;
  int rmd_ctus;
  int rc_ctus;
  int rdo_ctus;
  int pred_blocks;
  int xfm_blocks;
  int recon_blocks;
  int lf_ctus;
  int lf_writes;
  int cabac_ctus;
  int nal_writes;
  logic [NUM_UNITS-1:0] setup_work;
  logic [NUM_UNITS-1:0] unit_work;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_frame_start) begin
      fetch_slots          <= 0;
      fetch_reads          <= 0;
      fetch_last_out       <= 1'b0;
      rmd_ctus             <= 0;
      rc_ctus              <= 0;
      rdo_ctus             <= 0;
      pred_blocks          <= 0;
      xfm_blocks           <= 0;
      recon_blocks         <= 0;
      lf_ctus              <= 0;
      lf_writes            <= 0;
      cabac_ctus           <= 0;
      nal_writes           <= 0;
      setup_work           <= '0;
      setup_work[UNIT_RDO] <= i_rst_n && !i_abort;
      setup_work[UNIT_NAL] <= i_rst_n && !i_abort;
      setup_work[UNIT_CABAC] <= i_rst_n && !i_abort && i_frame_start;
    end else begin
      setup_work <= setup_work & ~i_unit_idle;
      if (i_tok_valid && i_tok_ready &&
          (i_tok.kind == TOK_SEG_START || i_tok.kind == TOK_FRAME_END)) begin
        setup_work[UNIT_NAL] <= 1'b1;
      end
      fetch_slots <= fetch_slots + int'(i_fetch_desc_valid && i_fetch_desc_ready) -
          int'(i_src_slot_release);
      fetch_reads <= fetch_reads + int'(i_ar_valid && i_ar_ready) -
          int'(i_r_valid && i_r_ready && i_r_last);
      if (i_fetch_desc_valid && i_fetch_desc_ready && i_fetch_desc.last_in_frame) begin
        fetch_last_out <= 1'b1;
      end
      rmd_ctus <= rmd_ctus + int'(i_fetch_desc_valid && i_fetch_desc_ready) -
          int'(i_cand_release);
      rc_ctus <= rc_ctus + int'(i_rmd_desc_valid && i_rmd_desc_ready) -
          int'(i_rc_desc_valid && i_rc_desc_ready);
      rdo_ctus <= rdo_ctus + int'(i_rc_desc_valid && i_rc_desc_ready) -
          int'(i_s2_desc_valid && i_s2_desc_ready);
      pred_blocks <= pred_blocks + int'(i_cmd_valid) - int'(i_blk_valid);
      xfm_blocks <= xfm_blocks + int'(i_blk_valid) - int'(i_cg_valid);
      recon_blocks <= recon_blocks + int'(i_blk_valid) - int'(i_blk_done_valid);
      lf_ctus <= lf_ctus + int'(i_s2_desc_valid && i_s2_desc_ready) - int'(i_lf_ctu_done);
      lf_writes <= lf_writes + int'(i_lf_aw_valid && i_lf_aw_ready) -
          int'(i_lf_b_valid && i_lf_b_ready);
      cabac_ctus <= cabac_ctus + int'(i_sao_valid && i_sao_ready) - int'(i_fb_valid);
      nal_writes <= nal_writes + int'(i_nal_aw_valid && i_nal_aw_ready) -
          int'(i_nal_b_valid && i_nal_b_ready);
    end
  end

  always_comb begin
    unit_work = '0;
    unit_work[UNIT_FETCH] = (i_frame_active && !fetch_last_out) || fetch_slots != 0 ||
        fetch_reads != 0 || i_ar_valid || i_fetch_desc_valid || i_unit_wake[UNIT_FETCH];
    unit_work[UNIT_RMD] = rmd_ctus != 0 || i_fetch_desc_valid || i_rmd_desc_valid ||
        i_rmd_src_rd_en || i_cand_rd_en;
    unit_work[UNIT_RC] = rc_ctus != 0 || i_rmd_desc_valid || i_rc_desc_valid || i_fb_valid;
    unit_work[UNIT_RDO] = rdo_ctus != 0 || i_rc_desc_valid || i_s2_desc_valid || i_fb_valid;
    unit_work[UNIT_PRED] = pred_blocks != 0 || i_cmd_valid || i_s2_ctu_start || i_blk_valid ||
        i_nb_rd_en || i_s2_src_rd_en;
    unit_work[UNIT_XFM] = xfm_blocks != 0 || i_blk_valid || i_cg_valid;
    unit_work[UNIT_RECON] = recon_blocks != 0 || i_unit_wake[UNIT_RECON] || i_tu_done_valid ||
        i_blk_done_valid;
    unit_work[UNIT_LF] = lf_ctus != 0 || lf_writes != 0 || i_s2_desc_valid || i_sao_valid ||
        i_lf_aw_valid || i_lf_w_valid || i_lf_rec_rd_en || i_lf_src_rd_en || i_lf_b_valid;
    unit_work[UNIT_CABAC] = cabac_ctus != 0 || i_ring_commit_ptr != i_ring_rd_ptr ||
        i_ring_wr_en || i_ring_commit || i_sao_valid || i_tok_valid || i_fb_valid;
    unit_work[UNIT_NAL] = nal_writes != 0 || i_tok_valid || i_nal_aw_valid || i_nal_w_valid ||
        i_nal_b_valid;
    unit_work = unit_work | setup_work;
  end

  for (genvar u = 1; u < NUM_UNITS; u++) begin : g_idle_check
    int quiet;
    int misses;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort || i_frame_start || unit_work[u]) begin
        quiet <= 0;
      end else if (quiet < IDLE_LIMIT) begin
        quiet <= quiet + 1;
      end
    end

    a_unit_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !idle_checks)
        quiet >= IDLE_LIMIT |-> i_unit_idle[u])
    else begin
      misses <= misses + 1;
      if (misses < 3) begin
        $error("unit %0d not idle %0d cycles after running out of work", u, IDLE_LIMIT);
      end
    end
  end

  // Clock-enable counts for the power figures, written with +clock_enable_report=FILE.
  // Every clock gate adds a line with its own count.
  // The testbench leaves without running final blocks, so the file is rewritten
  // at every frame end and every 4,096 cycles.
  string enable_report;
  bit enable_report_on;
  longint enable_cycles;
  longint enable_count[NUM_UNITS];
  logic frame_active_d;

  initial enable_report_on = $value$plusargs("clock_enable_report=%s", enable_report);

  always_ff @(posedge i_clk) begin
    frame_active_d <= i_frame_active;
    if (i_rst_n) begin
      enable_cycles <= enable_cycles + 1;
      for (int u = 0; u < NUM_UNITS; u++) begin
        enable_count[u] <= enable_count[u] + longint'(i_unit_clk_en[u]);
      end
    end
    if (enable_report_on &&
        ((frame_active_d && !i_frame_active) || enable_cycles % 4096 == 0)) begin
      write_enable_report();
    end
  end

  function automatic void write_enable_report();
    int handle;
    handle = $fopen(enable_report, "w");
    $fdisplay(handle, "cycles %0d", enable_cycles);
    for (int u = 0; u < NUM_UNITS; u++) begin
      $fdisplay(handle, "unit %0d %0d", u, enable_count[u]);
    end
    foreach (jr_clk_gate_pkg::gates[g]) begin
      $fdisplay(handle, "gate %s %0d", jr_clk_gate_pkg::gates[g].name,
                jr_clk_gate_pkg::gates[g].cycles);
    end
    $fclose(handle);
  endfunction

  // Stage-3 cycles of the CTU named by fb, valid with fb_valid. They run from the
  // loop filter's start on the CTU to the coder's last bin of it, its
  // end_of_slice_segment_flag in the range stage of the arithmetic coder, on a clock
  // that stops while the coder waits for stream space. The feedback comes one cycle
  // after that bin, or later when segment and frame markers follow it.
  localparam int S3_DEPTH = 4;

  logic [15:0] s3_clock_r;
  logic [S3_DEPTH-1:0][15:0] s3_start_r;
  logic [1:0] s3_wr_r;
  logic [1:0] s3_rd_r;
  logic [2:0] s3_count_r;
  logic [15:0] s3_cycles;
  logic last_bin;
  logic fb_owed_r;
  logic abort_d_r;

  // The coder's clock is gated, so a bin counts only on an edge that reaches it. The
  // coder holds its reset in the cycle after an abort, so no bin is coded then.
  always_ff @(posedge i_clk) abort_d_r <= i_abort;

  assign last_bin = i_bin_valid && i_bin_op.op == OP_TERM && i_unit_clk_en[UNIT_CABAC] &&
      !abort_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || abort_d_r || i_frame_start) begin
      s3_clock_r <= '0;
      s3_wr_r    <= '0;
      s3_rd_r    <= '0;
      s3_count_r <= '0;
      fb_owed_r  <= 1'b0;
    end else begin
      s3_clock_r <= s3_clock_r + 16'(!i_coder_stream_wait);
      if (i_s2_desc_valid && i_s2_desc_ready) begin
        s3_start_r[s3_wr_r] <= s3_clock_r;
        s3_wr_r <= s3_wr_r + 1'b1;
      end
      if (last_bin) begin
        s3_cycles <= s3_clock_r - s3_start_r[s3_rd_r];
        s3_rd_r   <= s3_rd_r + 1'b1;
      end
      s3_count_r <= s3_count_r + 3'(i_s2_desc_valid && i_s2_desc_ready) - 3'(last_bin);
      fb_owed_r  <= (fb_owed_r && !i_fb_valid) || last_bin;
    end
  end

  // Bins and steps of each CTU at the range stage, latched by the op that ends the CTU
  // and read with its feedback in the next cycle
  jr_tb_pkg::jr_tb_bin_split_t split_run_r;
  jr_tb_pkg::jr_tb_bin_split_t split_step;
  jr_tb_pkg::jr_tb_bin_split_t bin_split;
  logic coder_step;

  assign coder_step = i_bin_valid && i_unit_clk_en[UNIT_CABAC] && !abort_d_r;

  always_comb begin
    split_step = split_run_r;
    if (i_bin_op.op != OP_BINS) begin
      split_step.control_steps = split_run_r.control_steps + 32'd1;
    end else begin
      split_step.regular = split_run_r.regular + 32'(i_bin_op.regular);
      split_step.bypass = split_run_r.bypass + 32'(i_bin_op.byp_count);
      if (!i_bin_op.regular) begin
        split_step.bypass_steps = split_run_r.bypass_steps + 32'd1;
        if (int'(i_bin_op.byp_count) < BYPASS_MAX) begin
          split_step.short_steps = split_run_r.short_steps + 32'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || abort_d_r || i_frame_start) begin
      split_run_r <= '0;
    end else if (coder_step && i_bin_op.ctu_end) begin
      split_run_r <= '0;
      bin_split   <= split_step;
    end else if (coder_step) begin
      split_run_r <= split_step;
    end
  end

  a_s3_one_ctu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || abort_d_r)
    i_s2_desc_valid && i_s2_desc_ready |-> s3_count_r == '0);

  a_s3_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || abort_d_r)
    last_bin |-> s3_count_r != '0);

  a_s3_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || abort_d_r)
    i_s2_desc_valid && i_s2_desc_ready |-> s3_count_r < 3'(S3_DEPTH));

  // Every feedback follows the last bin of its CTU, before the next CTU's last bin
  a_s3_feedback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || abort_d_r)
    i_fb_valid |-> fb_owed_r);

  a_s3_one_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || abort_d_r)
    last_bin |-> !fb_owed_r || i_fb_valid);

  // Reset and abort force every unit clock on. The abort pulse must reach each unit, so the
  // enables are checked in the pulse itself. Runs with +clock_force_checks.
  bit clock_force_checks;
  initial clock_force_checks = $test$plusargs("clock_force_checks");

  a_abort_clocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !clock_force_checks)
    i_abort |-> &i_unit_clk_en)
  else $error("unit clock enables %b in an abort pulse", i_unit_clk_en);

endmodule
