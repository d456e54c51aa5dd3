// Top-level testbench of jr_venc
`timescale 1ns / 1ps

module tb_jr_venc;
  import jr_pkg::*;
  import jr_tb_pkg::*;

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;
  parameter int RDO_CAND = 3;

  // C helpers
  import "DPI-C" function int unsigned jr_tb_reg(input string name);
  import "DPI-C" function void jr_tb_mem_fill(
    input int unsigned addr,
    input int unsigned length,
    input int value
  );
  import "DPI-C" function int unsigned jr_tb_mem_read32(input int unsigned addr);
  import "DPI-C" function void jr_tb_stream_take(
    input int unsigned addr,
    input int unsigned length
  );
  import "DPI-C" function longint unsigned jr_tb_stream_size();
  import "DPI-C" function int jr_tb_source_load(
    input int slot,
    input string path,
    input int frame,
    input int width,
    input int height,
    input int p010,
    input int unsigned luma_addr,
    input int unsigned chroma_addr,
    input int unsigned stride
  );
  import "DPI-C" function int jr_tb_model_run(
    input int slot,
    input int qp,
    input int qg_depth,
    input int slice_ctus,
    input int deblock_disable,
    input int beta,
    input int tc,
    input int sao_luma,
    input int sao_chroma,
    input int sign_hiding,
    input int transform_skip,
    input int cb_offset,
    input int cr_offset,
    input int quant_offset,
    input int rough_only,
    input int rdo_candidates,
    input int rc_enable,
    input int two_pass_ctus,
    input int unsigned target_bits,
    input int unsigned cap_bits
  );
  import "DPI-C" function void jr_tb_model_allowances(
    input int bit_allowance,
    input int coder_allowance,
    input int coder_budget
  );
  import "DPI-C" function int jr_tb_model_allowance(
    input int slot,
    input int index,
    output int minimal,
    output int cycles,
    output int limit_drops,
    output int room_drops,
    output int coder_drops,
    output longint bits,
    output longint bound
  );
  import "DPI-C" function void jr_tb_model_options(
    input int same_depth,
    input int split_chroma,
    input int mpm_candidates,
    input int drop64,
    input int work_limit,
    input int ts_trial
  );
  import "DPI-C" function string jr_tb_model_work(
    input int slot,
    input int index
  );
  import "DPI-C" function int jr_tb_model_records(input int slot);
  import "DPI-C" function int jr_tb_model_stream_bytes(input int slot);
  import "DPI-C" function int jr_tb_model_qp_sum(input int slot);
  import "DPI-C" function int jr_tb_model_reuse(
    input int slot,
    input int ctu
  );
  import "DPI-C" function int jr_tb_model_plan(
    input int slot,
    input int ctu,
    output int plan,
    output int steps,
    output int removed
  );
  import "DPI-C" function void jr_tb_model_work_budget(input int budget);
  import "DPI-C" function void jr_tb_model_early_stop(input int on);
  import "DPI-C" function int jr_tb_model_same(
    input int slot,
    input int other
  );
  import "DPI-C" function string jr_tb_model_record(
    input int slot,
    input int index
  );
  import "DPI-C" function int jr_tb_model_sao_count(input int slot);
  import "DPI-C" function string jr_tb_model_sao(
    input int slot,
    input int index
  );
  import "DPI-C" function int jr_tb_model_nal_offset(
    input int slot,
    input int n
  );
  import "DPI-C" function int jr_tb_guard_check(
    input int unsigned addr,
    input int unsigned stride,
    input int unsigned row_bytes,
    input int rows,
    input int value
  );
  import "DPI-C" function int jr_tb_decode_check(
    input string folder,
    input string name,
    input longint unsigned stream_start,
    input int unsigned bytes,
    input int width,
    input int height,
    input int p010,
    input int unsigned rec_luma,
    input int unsigned rec_chroma,
    input int unsigned rec_stride
  );
  import "DPI-C" function int jr_tb_model_recon_check(
    input int slot,
    input int width,
    input int height,
    input int p010,
    input int unsigned rec_luma,
    input int unsigned rec_chroma,
    input int unsigned rec_stride
  );
  import "DPI-C" function int jr_tb_model_stream_check(
    input int slot,
    input longint unsigned stream_start,
    input int unsigned bytes,
    input int whole
  );
  import "DPI-C" function void jr_tb_model_job_extra(
    input int slice_bytes,
    input int work_budget
  );
  import "DPI-C" function int jr_tb_model_segment_count(input int slot);
  import "DPI-C" function string jr_tb_model_segment(
    input int slot,
    input int index
  );
  import "DPI-C" function int jr_tb_model_oversize(input int slot);
  import "DPI-C" function int jr_tb_stream_segments(
    input longint unsigned stream_start,
    input int unsigned bytes,
    input int dependent_enabled,
    input int address_bits
  );
  import "DPI-C" function int jr_tb_segment_address(input int index);
  import "DPI-C" function int jr_tb_segment_bytes(input int index);
  import "DPI-C" function int jr_tb_segment_dependent(input int index);
  import "DPI-C" function int jr_tb_stream_compare(
    input longint unsigned first,
    input longint unsigned second,
    input int unsigned bytes
  );
  import "DPI-C" function void jr_tb_finish(input int code);
  import "DPI-C" function int jr_tb_error_count();
  import "DPI-C" function int jr_tb_mkdir(input string path);

  // Clock, resets and the block
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   mem_rst_n = 1'b0;
  longint cycle = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr;
  logic [3:0] awid, bid, arid, rid;
  logic [31:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;
  logic irq;

  jr_venc #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .RDO_CAND     (RDO_CAND)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awcache(awcache),
      .o_awprot (awprot),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arcache(arcache),
      .o_arprot (arprot),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .o_irq    (irq)
  );

  // Measurements inside the block, kept out of its RTL
  bind jr_venc jr_tb_venc_checker u_checker (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_start      (frame_start),
      .i_frame_active     (frame_active),
      .i_abort            (abort),
      .i_unit_idle        (unit_idle),
      .i_unit_wake        (unit_wake),
      .i_unit_clk_en      (unit_clk_en),
      .i_ar_valid         (o_arvalid),
      .i_ar_ready         (i_arready),
      .i_r_valid          (i_rvalid),
      .i_r_ready          (o_rready),
      .i_r_last           (i_rlast),
      .i_fetch_desc_valid (fetch_desc_valid),
      .i_fetch_desc_ready (fetch_desc_ready),
      .i_fetch_desc       (fetch_desc),
      .i_src_slot_release (src_slot_release),
      .i_rmd_src_rd_en    (rmd_src_rd_en),
      .i_cand_rd_en       (cand_rd_en),
      .i_cand_release     (cand_release),
      .i_rmd_desc_valid   (rmd_desc_valid),
      .i_rmd_desc_ready   (rmd_desc_ready),
      .i_rc_desc_valid    (rc_desc_valid),
      .i_rc_desc_ready    (rc_desc_ready),
      .i_s2_desc_valid    (s2_desc_valid),
      .i_s2_desc_ready    (s2_desc_ready),
      .i_s2_ctu_start     (s2_ctu_start),
      .i_s2_src_rd_en     (s2_src_rd_en),
      .i_nb_rd_en         (nb_rd_en),
      .i_cmd_valid        (cmd_valid),
      .i_blk_valid        (blk_valid),
      .i_cg_valid         (cg_valid),
      .i_tu_done_valid    (tu_done_valid),
      .i_blk_done_valid   (blk_done_valid),
      .i_lf_ctu_done      (lf_ctu_done),
      .i_lf_rec_rd_en     (lf_rec_rd_en),
      .i_lf_src_rd_en     (lf_src_rd_en),
      .i_lf_aw_valid      (lf_aw_valid),
      .i_lf_aw_ready      (lf_aw_ready),
      .i_lf_w_valid       (lf_w_valid),
      .i_lf_b_valid       (lf_b_valid),
      .i_lf_b_ready       (lf_b_ready),
      .i_sao_valid        (sao_valid),
      .i_sao_ready        (sao_ready),
      .i_ring_wr_en       (ring_wr_en),
      .i_ring_commit      (ring_commit),
      .i_ring_commit_ptr  (ring_commit_ptr),
      .i_ring_rd_ptr      (ring_rd_ptr),
      .i_fb_valid         (fb_valid),
      .i_coder_stream_wait(coder_stream_wait),
      .i_bin_valid        (u_cabac.u_bac.b_valid_r),
      .i_bin_op           (u_cabac.u_bac.b_op_r),
      .i_tok_valid        (tok_valid),
      .i_tok_ready        (tok_ready),
      .i_tok              (tok),
      .i_nal_aw_valid     (nal_aw_valid),
      .i_nal_aw_ready     (nal_aw_ready),
      .i_nal_w_valid      (nal_w_valid),
      .i_nal_b_valid      (nal_b_valid),
      .i_nal_b_ready      (nal_b_ready)
  );

  jr_tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (mem_rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready)
  );

  // Recon writes must stay in the planes of the frame that is running
  always @(posedge clk) begin
    if (rst_n && u_dut.frame_start)
      u_mem.set_plane_bounds(
          u_dut.cfg.rec_en,
          u_dut.cfg.rec_luma_base,
          u_dut.cfg.rec_chroma_base,
          int'(u_dut.cfg.rec_stride),
          int'(u_dut.cfg.pic_w) * (u_dut.cfg.fmt_p010 ? 2 : 1),
          int'(u_dut.cfg.pic_h)
      );
  end

  // No request may be valid from the second cycle of a reset on
  logic in_reset_r = 1'b0;
  always @(posedge clk) begin
    in_reset_r <= !rst_n;
    if (!rst_n && in_reset_r)
      assert (!awvalid && !wvalid && !arvalid)
      else $error("axi: request valid during reset");
  end

  jr_tb_apb_if u_apb (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_irq  (irq)
  );

  assign psel = u_apb.psel;
  assign penable = u_apb.penable;
  assign pwrite = u_apb.pwrite;
  assign paddr = u_apb.paddr;
  assign pwdata = u_apb.pwdata;
  assign pstrb = u_apb.pstrb;
  assign pprot = u_apb.pprot;
  assign u_apb.prdata = prdata;
  assign u_apb.pready = pready;
  assign u_apb.pslverr = pslverr;

  jr_tb_pkg::apb_host host;

  jr_tb_monitor u_mon (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_fetch_valid    (u_dut.fetch_desc_valid),
      .i_fetch_ready    (u_dut.fetch_desc_ready),
      .i_fetch_desc     (u_dut.fetch_desc),
      .i_rmd_valid      (u_dut.rmd_desc_valid),
      .i_rmd_ready      (u_dut.rmd_desc_ready),
      .i_rmd_desc       (u_dut.rmd_desc),
      .i_rc_valid       (u_dut.rc_desc_valid),
      .i_rc_ready       (u_dut.rc_desc_ready),
      .i_rc_desc        (u_dut.rc_desc),
      .i_rc_qp_set      (u_dut.rc_qp_set),
      .i_rc_floor       (u_dut.u_rc.o_floor_set),
      .i_s2_valid       (u_dut.s2_desc_valid),
      .i_s2_ready       (u_dut.s2_desc_ready),
      .i_s2_desc        (u_dut.s2_desc),
      .i_lf_done        (u_dut.lf_ctu_done),
      .i_lf_desc        (u_dut.lf_ctu_desc),
      .i_s2_reuse       (int'(u_dut.u_rdo.last_reuse_blocks_r)),
      .i_s2_drops       (int'(u_dut.u_rdo.last_bit_drops_r)),
      .i_s2_minimal     (u_dut.u_rdo.last_minimal_r),
      .i_s2_cycles      (int'(u_dut.u_rdo.last_coder_cycles_r)),
      .i_ring_wr_en     (u_dut.ring_wr_en),
      .i_ring_wr_addr   (u_dut.ring_wr_addr),
      .i_ring_wr_data   (u_dut.ring_wr_data),
      .i_ring_commit    (u_dut.ring_commit),
      .i_ring_commit_ptr(u_dut.ring_commit_ptr),
      .i_fb_valid       (u_dut.fb_valid),
      .i_fb             (u_dut.fb),
      .i_coder_obs      (u_dut.coder_obs),
      .i_s3_cycles      (u_dut.u_checker.s3_cycles),
      .i_bin_split      (u_dut.u_checker.bin_split),
      .i_ar_valid       (arvalid),
      .i_ar_ready       (arready),
      .i_ar_id          (arid),
      .i_ar_addr        (araddr),
      .i_r_valid        (rvalid),
      .i_r_ready        (rready),
      .i_r_last         (rlast),
      .i_r_id           (rid)
  );

  jr_tb_s2_profile u_s2_profile (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (u_dut.u_rdo.start_pulse),
      .i_done      (u_dut.u_rdo.run_done),
      .i_tag       (u_dut.u_rdo.desc_r.tag),
      .i_addr      (u_dut.u_rdo.desc_r.addr),
      .i_dec_valid (u_dut.u_rdo.dec_cmd_valid),
      .i_dec_cmd   (u_dut.u_rdo.dec_cmd),
      .i_walk_valid(u_dut.u_rdo.walk_cmd_valid),
      .i_walk_cmd  (u_dut.u_rdo.walk_cmd),
      .i_quad_ready(u_dut.u_rdo.dec_quad_ready)
  );

  jr_tb_sao_monitor u_sao_mon (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s2_valid (u_dut.s2_desc_valid),
      .i_s2_ready (u_dut.s2_desc_ready),
      .i_s2_desc  (u_dut.s2_desc),
      .i_sao_valid(u_dut.sao_valid),
      .i_sao_ready(u_dut.sao_ready),
      .i_sao      (u_dut.sao)
  );

  jr_tb_cover u_cover (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pready      (pready),
      .i_pslverr     (pslverr),
      .i_irq         (irq),
      .i_arvalid     (arvalid),
      .i_arready     (arready),
      .i_arlen       (arlen),
      .i_rvalid      (rvalid),
      .i_rready      (rready),
      .i_rresp       (rresp),
      .i_wvalid      (wvalid),
      .i_wready      (wready),
      .i_bvalid      (bvalid),
      .i_bready      (bready),
      .i_bresp       (bresp),
      .i_s2_valid    (u_dut.s2_desc_valid),
      .i_s2_ready    (u_dut.s2_desc_ready),
      .i_s2_desc     (u_dut.s2_desc),
      .i_ring_wr_en  (u_dut.ring_wr_en),
      .i_ring_wr_data(u_dut.ring_wr_data),
      .i_sao_valid   (u_dut.sao_valid),
      .i_sao_ready   (u_dut.sao_ready),
      .i_sao         (u_dut.sao)
  );

  // Register map from the software header
  int unsigned REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE;
  int unsigned REG_JOB_PUSH, REG_JOB_REFUSE, REG_RESULT_BYTES, REG_RESULT_QP_SUM;
  int unsigned REG_RESULT_FLAGS, REG_RESULT_OFFSET, REG_RESULT_POP;
  int unsigned REG_RING_BASE, REG_RING_SIZE, REG_RING_WPTR, REG_RING_RPTR, REG_RING_THRESH;
  int unsigned REG_JOB_SRC_LUMA, REG_JOB_SRC_CHROMA, REG_JOB_SRC_STRIDE, REG_JOB_PIC_SIZE;
  int unsigned REG_JOB_FORMAT, REG_JOB_REC_LUMA, REG_JOB_REC_CHROMA, REG_JOB_REC_STRIDE;
  int unsigned REG_JOB_QP, REG_JOB_TARGET_BITS, REG_JOB_CAP_BITS, REG_JOB_SLICE, REG_JOB_LF;
  int unsigned REG_JOB_CODING, REG_JOB_WORK_BUDGET, REG_JOB_UNIT_EN, REG_JOB_CODER_BUDGET;
  int unsigned IRQ_FRAME_DONE, IRQ_QUEUE_SPACE, IRQ_RING_SPACE, IRQ_ERROR, IRQ_ABORT_DONE;
  int unsigned RESULT_VALID, RESULT_ERR_READ, RESULT_ERR_WRITE, RESULT_ABORTED;

  // Work plan of each CTU (planned cycles, steps, removed cycles), held by stage 2 while
  // the CTU is handed on. A frame's first CTU clears what its tag held.
  int plan_seen[int][3];

  // CTUs of the frame under check whose plan fits a bounding work budget
  int plans_held;

  always @(posedge clk) begin
    if (u_dut.s2_desc_valid && u_dut.s2_desc_ready && !u_dut.s2_desc.pass1) begin
      automatic int tag = int'(u_dut.s2_desc.tag);
      if (u_dut.s2_desc.addr == 0) begin
        int keys[$];
        foreach (plan_seen[k]) if (k / 8192 == tag) keys.push_back(k);
        foreach (keys[i]) plan_seen.delete(keys[i]);
      end
      plan_seen[tag*8192+int'(u_dut.s2_desc.addr)] = '{
          int'(u_dut.u_rdo.u_plan.o_last_cycles),
          int'(u_dut.u_rdo.u_plan.o_last_steps),
          int'(u_dut.u_rdo.u_plan.o_last_removed)
      };
    end
  end

  // Results
  bit stage2_target;
  bit model_work_limit;
  string test_name;
  string out_dir;
  string cases_dir;
  string report_path;
  int report;
  string sizes_path;
  int sizes;

  // Watchdog
  longint timeout_cycles = 600_000;
  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      host.check(1'b0, $sformatf("%0d cycles passed", cycle), "watchdog");
      $display("  %s", u_mon.progress());
      $display(
          "  AXI read bursts %0d, write bursts %0d; valid ar %0d aw %0d w %0d; stream bytes %0d",
          u_mem.read_bursts, u_mem.write_bursts, arvalid, awvalid, wvalid, jr_tb_stream_size());
      $display("  %s", u_mem.write_state());
      tests.finish();
    end
  end

  // Stream ring and the host reading it
  logic [31:0] ring_base = 32'h4000_0000;
  int unsigned ring_size = 65536;
  int unsigned ring_rptr;
  longint unsigned ring_origin;
  longint unsigned stream_search;
  bit reader_on;
  int reader_max_delay = 50;
  int reader_chunk = 1 << 20;

  // Bytes are taken only when no reset fell inside the register accesses around them
  int reset_count = 0;
  always @(negedge rst_n) reset_count++;

  typedef struct {
    logic [31:0] bytes;
    logic [31:0] qp_sum;
    logic [31:0] flags;
    logic [31:0] offset;
  } result_t;

  // AXI bookkeeping
  int axi_writes_open = 0;
  int axi_reads_open = 0;
  longint axi_addresses = 0;
  int w_burst_ids[$];
  int w_beat = 0;
  bit abort_in_stream_burst = 1'b0;
  bit abort_seen = 1'b0;

  function automatic bit stream_burst_open();
    return w_beat > 0 && w_burst_ids.size() > 0 && w_burst_ids[0] == 2;
  endfunction

  always @(posedge clk) begin
    if (!mem_rst_n) begin
      axi_writes_open = 0;
      axi_reads_open  = 0;
      w_burst_ids.delete();
      w_beat = 0;
    end else begin
      if (awvalid && awready) begin
        axi_writes_open++;
        axi_addresses++;
        w_burst_ids.push_back(int'(awid));
      end
      if (bvalid && bready) axi_writes_open--;
      if (arvalid && arready) begin
        axi_reads_open++;
        axi_addresses++;
      end
      if (rvalid && rready && rlast) axi_reads_open--;

      // The abort takes effect at the end of its access phase
      if (psel && penable && pwrite && paddr == 12'(REG_CTRL) && pwdata[0] && pstrb[0]) begin
        abort_in_stream_burst = stream_burst_open();
        abort_seen = 1'b1;
      end

      if (wvalid && wready) begin
        if (wlast) begin
          w_beat = 0;
          if (w_burst_ids.size() > 0) begin
            void'(w_burst_ids.pop_front());
          end
        end else begin
          w_beat++;
        end
      end
    end
  end

  // Tests. Every test and check is a method of this class rather than a task of the module,
  // because the simulator inlines a module's tasks into the initial block that calls them,
  // and the whole test program then compiles as one function.
  class tb_tests;
    `include "tb_jr_venc_common.svh"
    `include "tb_jr_venc_tests.svh"
    `include "tb_jr_venc_rc_tests.svh"
    `include "tb_jr_venc_jobs.svh"
    `include "tb_jr_venc_seg_tests.svh"
    `include "tb_jr_venc_builds.svh"
    `include "tb_jr_venc_review_tests.svh"
    `include "tb_jr_venc_ctrl_tests.svh"
    `include "tb_jr_venc_deblock_tests.svh"
    `include "tb_jr_venc_ring_space_tests.svh"
    `include "tb_jr_venc_ring_tests.svh"

    `include "tb_jr_venc_abort_tests.svh"

    // One test by its +test name, with +case for those that take one. A new test is a task
    // in one of the files above and a line here.
    task automatic run(string name, string case_name);
      case (name)
        "apb": test_apb();
        "frame": test_frame(case_name);
        "config": test_frame(case_name);
        "b2b": test_back_to_back();
        "decision": test_decision(case_name);
        "sao": test_sao(case_name);
        "seeds": test_seeds();
        "reset": test_reset();
        "abort": test_abort();
        "axi-errors": test_axi_errors();
        "sizes": test_frame_sizes();
        "rc": test_rc(case_name);
        "jobs": test_job_queue();
        "abort-states": test_abort_states();
        "abort-sweep": test_abort_sweep();
        "irq": test_interrupts();
        "ring-thresh": test_ring_threshold();
        "unit-en": test_unit_enables();
        "job-mix": test_job_mix();
        "apb-phase": test_apb_phase();
        "abort-push": test_abort_push(case_name);
        "reset-traffic": test_reset_traffic();
        "abort-run-end": test_abort_run_end();
        "abort-lf": test_abort_loop_filter(case_name);
        "seg": test_segments(case_name);
        "slices": test_slices(case_name);
        "work": test_work_limit(case_name);
        "work-seeds": test_work_seeds(case_name);
        "builds": test_builds(case_name);
        "lanes": test_lanes(case_name);
        "axi-slave": test_axi_slave();
        "ring": test_ring(case_name);
        "deblock": test_deblock_chroma(case_name);
        "ring-space": test_ring_space(case_name);
        "idle": wait_cycles(50_000);
        default: check(1'b0, $sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  tb_tests tests;

  initial begin
    int seed = 1;
    string name = "apb";
    string case_name = "basic";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("timeout=%d", timeout_cycles));
    out_dir   = ".";
    cases_dir = "build/cases";
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("cases=%s", cases_dir));
    report_path = {out_dir, "/report.txt"};
    void'($value$plusargs("report=%s", report_path));
    void'($urandom(seed));
    begin
      // The block decides on same-depth references with the first MPM added, so the model
      // does too unless a test asks otherwise
      int same_depth = 1, split_chroma = 0, mpm_candidates = 1, drop64 = 0, work_limit = 0;
      int ts_trial = 0;
      void'($value$plusargs("same_depth=%d", same_depth));
      void'($value$plusargs("split_chroma=%d", split_chroma));
      void'($value$plusargs("mpm_candidates=%d", mpm_candidates));
      void'($value$plusargs("drop64=%d", drop64));
      void'($value$plusargs("work_limit=%d", work_limit));
      void'($value$plusargs("ts_trial=%d", ts_trial));
      jr_tb_model_options(same_depth, split_chroma, mpm_candidates, drop64, work_limit, ts_trial);
      model_work_limit = work_limit != 0;
    end
    begin
      int bit_allowance = 0, coder_allowance = 0, coder_budget = 0;
      void'($value$plusargs("bit_allowance=%d", bit_allowance));
      void'($value$plusargs("coder_allowance=%d", coder_allowance));
      void'($value$plusargs("coder_budget=%d", coder_budget));
      jr_tb_model_allowances(bit_allowance, coder_allowance, coder_budget);
    end
    stage2_target = $test$plusargs("stage2_target");
    test_name = (name == "frame" || name == "decision" || name == "config" || name == "rc" ||
                 name == "sao" || name == "seg" || name == "slices" || name == "work" ||
                 name == "work-seeds" || name == "lanes" || name == "ring" ||
                 name == "deblock" || name == "ring-space" || name == "abort-lf") ?
        {name, "-", case_name} : name;
    void'(jr_tb_mkdir(out_dir));
    report = $fopen(report_path, "w");
    if ($value$plusargs("sizes=%s", sizes_path)) sizes = $fopen(sizes_path, "w");
    tests = new;
    tests.load_register_map();
    host = new(u_apb);
    jr_tb_model_work_budget(int'(host.work_budget));
    $display("test %s, seed %0d, build BIT_DEPTH %0d MAX_PIC_WIDTH %0d RDO_CAND %0d", test_name,
             seed, BIT_DEPTH, MAX_PIC_WIDTH, RDO_CAND);

    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    tests.wait_cycles(10);
    @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    tests.wait_cycles(2);
    fork
      tests.ring_reader();
    join_none

    tests.run(name, case_name);
    tests.finish();
  end

endmodule
