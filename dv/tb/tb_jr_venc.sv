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
      .i_rst_n(rst_n)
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
      .i_s3_cycles      (u_dut.s3_cycles),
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

  function automatic void load_register_map();
    REG_ID = jr_tb_reg("JR_REG_ID");
    REG_BUILD = jr_tb_reg("JR_REG_BUILD");
    REG_CTRL = jr_tb_reg("JR_REG_CTRL");
    REG_STATUS = jr_tb_reg("JR_REG_STATUS");
    REG_IRQ_STATUS = jr_tb_reg("JR_REG_IRQ_STATUS");
    REG_IRQ_ENABLE = jr_tb_reg("JR_REG_IRQ_ENABLE");
    REG_JOB_PUSH = jr_tb_reg("JR_REG_JOB_PUSH");
    REG_JOB_REFUSE = jr_tb_reg("JR_REG_JOB_REFUSE");
    REG_RESULT_BYTES = jr_tb_reg("JR_REG_RESULT_BYTES");
    REG_RESULT_QP_SUM = jr_tb_reg("JR_REG_RESULT_QP_SUM");
    REG_RESULT_FLAGS = jr_tb_reg("JR_REG_RESULT_FLAGS");
    REG_RESULT_OFFSET = jr_tb_reg("JR_REG_RESULT_OFFSET");
    REG_RESULT_POP = jr_tb_reg("JR_REG_RESULT_POP");
    REG_RING_BASE = jr_tb_reg("JR_REG_RING_BASE");
    REG_RING_SIZE = jr_tb_reg("JR_REG_RING_SIZE");
    REG_RING_WPTR = jr_tb_reg("JR_REG_RING_WPTR");
    REG_RING_RPTR = jr_tb_reg("JR_REG_RING_RPTR");
    REG_RING_THRESH = jr_tb_reg("JR_REG_RING_THRESH");
    REG_JOB_SRC_LUMA = jr_tb_reg("JR_REG_JOB_SRC_LUMA");
    REG_JOB_SRC_CHROMA = jr_tb_reg("JR_REG_JOB_SRC_CHROMA");
    REG_JOB_SRC_STRIDE = jr_tb_reg("JR_REG_JOB_SRC_STRIDE");
    REG_JOB_PIC_SIZE = jr_tb_reg("JR_REG_JOB_PIC_SIZE");
    REG_JOB_FORMAT = jr_tb_reg("JR_REG_JOB_FORMAT");
    REG_JOB_REC_LUMA = jr_tb_reg("JR_REG_JOB_REC_LUMA");
    REG_JOB_REC_CHROMA = jr_tb_reg("JR_REG_JOB_REC_CHROMA");
    REG_JOB_REC_STRIDE = jr_tb_reg("JR_REG_JOB_REC_STRIDE");
    REG_JOB_QP = jr_tb_reg("JR_REG_JOB_QP");
    REG_JOB_TARGET_BITS = jr_tb_reg("JR_REG_JOB_TARGET_BITS");
    REG_JOB_CAP_BITS = jr_tb_reg("JR_REG_JOB_CAP_BITS");
    REG_JOB_SLICE = jr_tb_reg("JR_REG_JOB_SLICE");
    REG_JOB_LF = jr_tb_reg("JR_REG_JOB_LF");
    REG_JOB_CODING = jr_tb_reg("JR_REG_JOB_CODING");
    REG_JOB_WORK_BUDGET = jr_tb_reg("JR_REG_JOB_WORK_BUDGET");
    REG_JOB_UNIT_EN = jr_tb_reg("JR_REG_JOB_UNIT_EN");
    REG_JOB_CODER_BUDGET = jr_tb_reg("JR_REG_JOB_CODER_BUDGET");
    IRQ_FRAME_DONE = jr_tb_reg("JR_IRQ_FRAME_DONE");
    IRQ_QUEUE_SPACE = jr_tb_reg("JR_IRQ_QUEUE_SPACE");
    IRQ_RING_SPACE = jr_tb_reg("JR_IRQ_RING_SPACE");
    IRQ_ERROR = jr_tb_reg("JR_IRQ_ERROR");
    IRQ_ABORT_DONE = jr_tb_reg("JR_IRQ_ABORT_DONE");
    RESULT_VALID = jr_tb_reg("JR_RESULT_VALID");
    RESULT_ERR_READ = jr_tb_reg("JR_RESULT_ERR_READ");
    RESULT_ERR_WRITE = jr_tb_reg("JR_RESULT_ERR_WRITE");
    RESULT_ABORTED = jr_tb_reg("JR_RESULT_ABORTED");
  endfunction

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

  function automatic void check(bit ok, string what);
    host.check(ok, what);
  endfunction

  task automatic finish();
    int assertion_errors = jr_tb_error_count() + u_mon.record_errors + u_sao_mon.orphans +
        u_mem.bounds_errors;
    if (assertion_errors > 0) begin
      $display("FAIL %0d assertion or monitor errors", assertion_errors);
      host.failed++;
    end
    if (report) $fclose(report);
    if (sizes) $fclose(sizes);
    $display("%0d passed, %0d failed", host.passed, host.failed);
    jr_tb_finish(host.failed > 0 ? 1 : 0);
  endtask

  // Watchdog
  longint timeout_cycles = 600_000;
  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      $display("FAIL watchdog: %0d cycles passed", cycle);
      $display("  %s", u_mon.progress());
      $display(
          "  AXI read bursts %0d, write bursts %0d; valid ar %0d aw %0d w %0d; stream bytes %0d",
          u_mem.read_bursts, u_mem.write_bursts, arvalid, awvalid, wvalid, jr_tb_stream_size());
      host.failed++;
      finish();
    end
  end

  // Register access helpers
  task automatic wr(int unsigned addr, logic [31:0] data, bit expect_error = 1'b0,
                    logic [3:0] strb = 4'hF);
    host.wr(addr, data, expect_error, strb);
  endtask

  task automatic rd(int unsigned addr, output logic [31:0] data, input bit expect_error = 1'b0);
    host.rd(addr, data, expect_error);
  endtask

  task automatic expect_reg(int unsigned addr, logic [31:0] expected, string what);
    host.expect_reg(addr, expected, what);
  endtask

  task automatic program_job(job_t job);
    host.program_job(job);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Stream ring and the host reading it
  logic [31:0] ring_base = 32'h4000_0000;
  int unsigned ring_size = 65536;
  int unsigned ring_rptr;
  longint unsigned ring_origin;
  longint unsigned stream_search;
  bit reader_on;
  int reader_max_delay = 50;
  int reader_chunk = 1 << 20;

  task automatic ring_setup(logic [31:0] base, int unsigned size);
    ring_base = base;
    ring_size = size;
    u_mem.set_ring_bounds(base, size);
    ring_rptr = 0;
    wr(REG_RING_BASE, base);
    wr(REG_RING_SIZE, size);
    wr(REG_RING_RPTR, 0);
    expect_reg(REG_RING_WPTR, 0, "RING_WPTR when the ring is set up");
    ring_origin   = jr_tb_stream_size();
    stream_search = ring_origin;
  endtask

  // Bytes are taken only when no reset fell inside the register accesses around them
  int reset_count = 0;
  always @(negedge rst_n) reset_count++;

  task automatic ring_reader();
    logic [31:0] wptr;
    logic error;
    int unsigned available;
    int unsigned first;
    int epoch;
    forever begin
      wait_cycles(1 + int'($urandom_range(reader_max_delay, 0)));
      if (reader_on && rst_n) begin
        epoch = reset_count;
        host.read(12'(REG_RING_WPTR), wptr, error);
        if (reader_on && rst_n && epoch == reset_count && !error && wptr != ring_rptr) begin
          available = (wptr + ring_size - ring_rptr) % ring_size;
          if (available > reader_chunk) available = reader_chunk;
          first = ring_size - ring_rptr;
          if (first > available) first = available;
          jr_tb_stream_take(ring_base + ring_rptr, first);
          if (available > first) jr_tb_stream_take(ring_base, available - first);
          ring_rptr = (ring_rptr + available) % ring_size;
          host.write(12'(REG_RING_RPTR), ring_rptr, error);
        end
      end
    end
  endtask

  task automatic ring_drain();
    logic [31:0] wptr;
    int guard = 0;
    do begin
      wait_cycles(200);
      rd(REG_RING_WPTR, wptr);
      guard++;
    end while (wptr != ring_rptr && guard < 5000);
  endtask

  function automatic string source_path(job_t job);
    return $sformatf(
        "%s/%s_%0dx%0d_%s.yuv",
        cases_dir,
        job.source,
        job.width,
        job.height,
        job.p010 ? "p010" : "nv12"
    );
  endfunction

  // Loads the source, fills the recon area with a guard pattern and runs the model
  task automatic prepare_job(job_t job, output bit model_ok);
    int status;
    jr_tb_mem_fill(job.rec_luma, job.rec_stride * 32'(job.height + 1), 'hA5);
    jr_tb_mem_fill(job.rec_chroma, job.rec_stride * 32'(job.height / 2 + 1), 'hA5);
    status = jr_tb_source_load(
        job.slot,
        source_path(
            job
        ),
        job.frame,
        job.width,
        job.height,
        int'(job.p010),
        job.src_luma,
        job.src_chroma,
        job.src_stride
    );
    check(status == 0, $sformatf("%s: source %s loaded", job.name, source_path(job)));
    jr_tb_model_job_extra(job.slice_bytes, int'(host.work_budget));
    status = jr_tb_model_run(
        job.slot,
        job.qp,
        job.qg_depth,
        job.slice_ctus,
        int'(job.deblock_disable),
        job.beta,
        job.tc,
        int'(job.sao_luma),
        int'(job.sao_chroma),
        int'(job.sign_hiding),
        int'(job.transform_skip),
        job.cb_offset,
        job.cr_offset,
        job.quant_offset,
        int'(job.rough_only),
        RDO_CAND,
        int'(job.rc_enable),
        job.two_pass_ctus,
        job.target_bits,
        job.cap_bits
    );
    model_ok = (status == 0);
    check(model_ok, $sformatf("%s: reference model ran", job.name));
  endtask

  task automatic push_job(job_t job, bit expect_refuse = 1'b0);
    program_job(job);
    wr(REG_JOB_PUSH, 1, expect_refuse);
  endtask

  typedef struct {
    logic [31:0] bytes;
    logic [31:0] qp_sum;
    logic [31:0] flags;
    logic [31:0] offset;
  } result_t;

  // Waits for a result entry, then reads and pops it
  // Waits on o_irq for a result entry, then reads and pops it
  task automatic wait_result(output result_t result, input longint limit = 0);
    logic [31:0] status;
    logic [31:0] pending;
    longint start = cycle;
    // By default give up well before the watchdog, so the frame checks still report
    if (limit == 0) limit = (timeout_cycles - cycle) * 9 / 10;
    do begin
      while (!irq && cycle - start < limit) @(posedge clk);
      wait_cycles(16);
      rd(REG_STATUS, status);
    end while ((status & jr_tb_reg(
        "JR_STATUS_RESULTS_MASK"
    )) == 0 && cycle - start < limit);
    check((status & jr_tb_reg("JR_STATUS_RESULTS_MASK")) != 0, $sformatf(
          "a result entry within %0d cycles", limit));
    if ((status & jr_tb_reg("JR_STATUS_RESULTS_MASK")) == 0)
      $display(
          "  STATUS %h; %s; AXI read bursts %0d, write bursts %0d",
          status,
          u_mon.progress(),
          u_mem.read_bursts,
          u_mem.write_bursts
      );
    rd(REG_IRQ_STATUS, pending);
    check((pending & IRQ_FRAME_DONE) != 0 && irq, $sformatf(
          "FRAME_DONE raised with its result (IRQ_STATUS %h, o_irq %0d)", pending, irq));
    rd(REG_RESULT_FLAGS, result.flags);
    rd(REG_RESULT_BYTES, result.bytes);
    rd(REG_RESULT_QP_SUM, result.qp_sum);
    rd(REG_RESULT_OFFSET, result.offset);
    wr(REG_RESULT_POP, 0);
    wr(REG_IRQ_STATUS, IRQ_FRAME_DONE | IRQ_QUEUE_SPACE | IRQ_RING_SPACE);
  endtask

  // Stream position of the frame that a result entry describes

  function automatic longint unsigned frame_start(logic [31:0] offset);
    longint unsigned start = stream_search;
    longint unsigned mod = (start - ring_origin) % ring_size;
    start += (longint'(offset) + ring_size - mod) % ring_size;
    return start;
  endfunction

  // Every check on one finished frame
  task automatic check_frame(job_t job, result_t result, bit model_ok,
                             logic [31:0] error_flags = 0);
    longint unsigned start;
    int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
    int raw_ctu_bits = 6144 * (job.p010 ? 10 : 8);
    int limit_bits = 5 * raw_ctu_bits / 3;
    int row = job.width * (job.p010 ? 2 : 1);
    int tag = int'((result.flags & jr_tb_reg(
        "JR_RESULT_TAG_MASK"
    )) >> jr_tb_reg(
        "JR_RESULT_TAG_SHIFT"
    ));
    int model_lines;
    int record_mismatch = 0;
    int misses = 0;
    int unmeasured = 0;
    int status;
    int expected_qp_sum;
    longint wait_start = cycle;
    int columns;
    longint run_after;

    check((result.flags & RESULT_VALID) != 0, $sformatf("%s: result entry valid", job.name));
    check((result.flags & (RESULT_ERR_READ | RESULT_ERR_WRITE | RESULT_ABORTED)) == error_flags,
          $sformatf(
          "%s: result flags %h, error bits expected %h", job.name, result.flags, error_flags));
    check(int'((result.flags & jr_tb_reg("JR_RESULT_CTUS_MASK")) >> jr_tb_reg("JR_RESULT_CTUS_SHIFT"
          )) == ctus, $sformatf(
          "%s: result CTU count %0d, expected %0d",
          job.name,
          (result.flags & jr_tb_reg(
              "JR_RESULT_CTUS_MASK"
          )) >> jr_tb_reg(
              "JR_RESULT_CTUS_SHIFT"
          ),
          ctus
          ));
    expected_qp_sum = model_ok ? jr_tb_model_qp_sum(job.slot) : ctus * job.qp;
    check(result.qp_sum == 32'(expected_qp_sum), $sformatf(
          "%s: QP sum %0d, expected %0d", job.name, result.qp_sum, expected_qp_sum));

    start = frame_start(result.offset);
    check(start == stream_search, $sformatf(
          "%s: frame starts at ring offset %h, right after the previous frame (%h)",
          job.name,
          result.offset,
          (stream_search - ring_origin) % ring_size
          ));
    while (jr_tb_stream_size() < start + result.bytes && cycle - wait_start < 100_000)
      wait_cycles(100);
    stream_search = start + result.bytes;

    status = jr_tb_decode_check(
        out_dir,
        job.name,
        start,
        result.bytes,
        job.width,
        job.height,
        int'(job.p010),
        job.rec_luma,
        job.rec_chroma,
        job.rec_stride
    );
    check(status == 0, $sformatf("%s: ffmpeg decodes the stream to the RTL reconstruction", job.name
          ));
    check(jr_tb_guard_check(job.rec_luma, job.rec_stride, row, job.height, 'hA5
          ) == 0 && jr_tb_guard_check(job.rec_chroma, job.rec_stride, row, job.height / 2, 'hA5
          ) == 0, $sformatf("%s: no recon write outside the picture rows", job.name));

    if (!model_ok) begin
      check(1'b0, $sformatf("%s: model comparisons not run, the model did not encode", job.name));
    end else begin
      status = jr_tb_model_stream_check(job.slot, start, result.bytes, 1);
      check(status == 0, $sformatf("%s: stream equals the model's byte for byte", job.name));
      status = jr_tb_model_recon_check(
          job.slot,
          job.width,
          job.height,
          int'(job.p010),
          job.rec_luma,
          job.rec_chroma,
          job.rec_stride
      );
      check(status == 0, $sformatf("%s: RTL recon equals the model's", job.name));
      model_lines = jr_tb_model_records(job.slot);
      check(u_mon.records.exists(tag) && u_mon.records[tag].size() == model_lines, $sformatf(
            "%s: %0d CTU records seen, model has %0d",
            job.name,
            u_mon.records.exists(
                tag
            ) ? u_mon.records[tag].size() : 0,
            model_lines
            ));
      for (int i = 0; i < model_lines; i++) begin
        string seen = (u_mon.records.exists(
            tag
        ) && i < u_mon.records[tag].size()) ? u_mon.records[tag][i] : "(none)";
        string expected = jr_tb_model_record(job.slot, i);
        if (seen != expected) begin
          if (record_mismatch < 3) begin
            $display("  record %0d differs", i);
            $display("    model: %s", expected);
            $display("    RTL:   %s", seen);
          end
          record_mismatch++;
        end
      end
      check(
          record_mismatch == 0, $sformatf(
          "%s: %0d of %0d CTU records differ from the model", job.name, record_mismatch, model_lines
          ));
      if (job.sao_luma || job.sao_chroma) check_sao(job, tag);
    end

    // Per-CTU size and stage cycles
    $fdisplay(report, "%s: %0dx%0d %s QP %0d, %0d bytes", job.name, job.width, job.height,
              job.p010 ? "P010" : "NV12", job.qp, result.bytes);
    $fdisplay(report,
              "  ctu    fetch    rough       rc   stage2   loop filter    coder   stage3     bits     bin_total    reuse  drops  counted      ops   walker  residual  sao wait   stream     ring");
    columns = (job.width + 63) / 64;
    run_after = (u_mon.stages[0].exists(tag * 8192) && u_mon.stages[0][tag*8192].seen) ?
        u_mon.run_start(u_mon.stages[0][tag*8192].out_time) : -1;
    plans_held = 0;
    for (int addr = 0; addr < ctus; addr++) begin
      int k = tag * 8192 + addr;
      longint cycles[5];
      int bits = -1;
      int bin_total = -1;
      int coder = -1;
      int stage3 = -1;
      jr_cabac_pkg::jr_coder_obs_t obs = '0;
      int reuse = u_mon.reuse.exists(k) ? u_mon.reuse[k] : -1;
      string drops = "     -";
      int counted = -1;
      string miss = "";
      bit idle_start;
      for (int s = 0; s < 5; s++)
      cycles[s] = (u_mon.stages[s].exists(k) && u_mon.stages[s][k].seen) ?
          u_mon.stages[s][k].cycles : -1;
      cycles[0] = -1;
      if (u_mon.stages[0].exists(k) && u_mon.stages[0][k].seen) begin
        cycles[0] = u_mon.fetch_cycles(
            run_after,
            u_mon.stages[0][k].out_time,
            job.src_luma,
            job.src_chroma,
            job.src_stride,
            job.height,
            addr % columns,
            addr / columns,
            job.p010 ? 2 : 1
        );
      end
      if (u_mon.allowance.exists(k)) begin
        drops = u_mon.allowance[k].minimal ? "   min" : $sformatf("%6d", u_mon.allowance[k].drops);
        counted = u_mon.allowance[k].cycles;
      end
      if (u_mon.feedback.exists(k) && u_mon.feedback[k].seen) begin
        bits = u_mon.feedback[k].bits;
        bin_total = u_mon.feedback[k].bin_total;
        coder = u_mon.feedback[k].cycles;
        stage3 = u_mon.feedback[k].stage3;
        obs = u_mon.feedback[k].obs;
      end
      // A CTU that found the rough decision idle measures its latency, which has no target.
      // Back to back, the figure is the initiation interval and must be 4,096 cycles.
      idle_start = !(u_mon.stages[1].exists(k) && !u_mon.stages[1][k].from_input);
      if (cycles[1] < 0 || (!idle_start && (cycles[1] < 4096 || cycles[1] > 4096 + 32)))
        miss = {miss, " rough"};
      if (cycles[0] < 0 || cycles[0] > 6400) miss = {miss, " fetch"};
      if (idle_start && cycles[1] > 6400) miss = {miss, " rough"};
      if (cycles[2] < 0 || cycles[2] > 6400) miss = {miss, " rc"};
      if (cycles[3] < 0 || cycles[3] > 6400) miss = {miss, " stage2"};
      if (cycles[4] < 0 || cycles[4] > 6400) miss = {miss, " lf"};
      if (stage2_target)
        check(cycles[3] >= 0 && cycles[3] <= 6400, $sformatf(
              "%s: CTU %0d takes %0d stage-2 cycles, target 6400", job.name, addr, cycles[3]));
      if (coder < 0 || coder > 6400) miss = {miss, " coder"};
      if (stage3 < 0 || stage3 > 6400) miss = {miss, " stage3"};
      if (bits < 0 || bits > limit_bits) miss = {miss, " size"};
      $fdisplay(report,
                "  %3d %8d %8d%s %8d %8d %13d %8d %8d %8d %13d %8d %s %8d %8d %8d %9d %9d %8d %8d%s",
                addr, cycles[0], cycles[1], idle_start ? "*" : " ", cycles[2], cycles[3], cycles[4],
                coder, stage3, bits, bin_total, reuse, drops, counted, obs.op_cycles,
                obs.walk_bubbles, obs.resid_bubbles, obs.sao_wait, obs.stream_wait, obs.ring_wait,
                miss == "" ? "" : {"  MISS", miss});
      if (miss != "") misses++;
      if (model_ok)
        check(reuse == jr_tb_model_reuse(job.slot, addr), $sformatf(
              "%s: CTU %0d reuse saved %0d blocks, model %0d", job.name, addr, reuse,
              jr_tb_model_reuse(job.slot, addr)));
      if (model_ok) check_plan(job, addr, k, cycles[3]);
      if (cycles[0] < 0 || cycles[1] < 0 || cycles[2] < 0 || cycles[3] < 0 || cycles[4] < 0 ||
          coder < 0 || stage3 < 0)
        unmeasured++;
      check(bits >= 0 && bits <= limit_bits, $sformatf(
            "%s: CTU %0d coded in %0d bits, limit %0d", job.name, addr, bits, limit_bits));
    end
    check(unmeasured == 0, $sformatf(
          "%s: %0d CTUs have a stage figure missing", job.name, unmeasured));

    // Under the model's work limit at a budget that bounds the stage, at least one CTU must
    // have a plan within the budget, or the stage-2 check above held nothing
    if (model_ok && model_work_limit && (host.work_budget == 0 || host.work_budget <= 6336))
      check(plans_held > 0, $sformatf(
            "%s: %0d CTUs plan within the work budget, so their stage-2 cycles were checked",
            job.name, plans_held));
    if (job.rc_enable) check_frame_size(job, result);
    if (model_ok)
      for (int addr = 0; addr < ctus; addr++)
        $fdisplay(report, "  model work %s", jr_tb_model_work(job.slot, addr));
    for (int addr = 0; addr < ctus; addr++) begin
      int k = tag * 8192 + addr;
      if (plan_seen.exists(k))
        $fdisplay(report, "  rtl work ctu %0d plan %0d steps %0d removed %0d", addr,
                  plan_seen[k][0], plan_seen[k][1], plan_seen[k][2]);
      else $fdisplay(report, "  rtl work ctu %0d none", addr);
    end
    for (int addr = 0; addr < ctus; addr++)
      $fdisplay(report, "  stage2 use ctu %0d %s", addr, u_s2_profile.line(tag * 8192 + addr));

    check_stage3(job, tag);

    // Cycle targets are measured on every CTU. Only the cycle-target test fails on a miss,
    // so that the functional checks of the other tests keep failing on their own.
    if ($test$plusargs("cycle_targets"))
      check(misses == 0, $sformatf(
            "%s: %0d CTUs miss a cycle or size target (see %s)", job.name, misses, "the report file"
            ));
    else if (misses != 0)
      $display("  %s: %0d CTUs miss a cycle target, reported in the report file", job.name, misses);
  endtask

  // SAO parameters seen at the observation point against the model's, CTU by CTU, and
  // the decision delay of every CTU against D_max
  localparam int SAO_DELAY_MAX = 1200;

  // The RTL's work plan of one CTU against the model's. Without the model's work limit its
  // plan takes no step, so only the full plan (planned plus removed cycles) can be compared.
  // When the job's budget is at most the default, a CTU whose plan ends at or below it must
  // finish within the stage-2 target. A wider budget bounds nothing, because a plan above
  // 6,336 cycles can fit it.
  task automatic check_plan(job_t job, int addr, int k, longint stage2_cycles);
    int plan, steps, removed;
    int budget = (host.work_budget == 0) ? 6336 : int'(host.work_budget);
    int seen[3] = plan_seen.exists(k) ? plan_seen[k] : '{-1, -1, -1};
    if (jr_tb_model_plan(job.slot, addr, plan, steps, removed) != 0) begin
      check(1'b0, $sformatf("%s: CTU %0d has no work line in the model", job.name, addr));
      return;
    end
    if (model_work_limit)
      check(seen[0] == plan && seen[1] == steps && seen[2] == removed, $sformatf(
            "%s: CTU %0d plans %0d cycles in %0d steps removing %0d, model %0d in %0d removing %0d",
            job.name, addr, seen[0], seen[1], seen[2], plan, steps, removed));
    else
      check(seen[0] + seen[2] == plan && seen[0] >= 0, $sformatf(
            "%s: CTU %0d plans %0d cycles before its steps, model %0d", job.name, addr,
            seen[0] + seen[2], plan));
    if (seen[0] >= 0 && seen[0] <= budget && budget <= 6336) plans_held++;
    if (seen[0] >= 0 && seen[0] <= budget && budget <= 6336)
      check(stage2_cycles >= 0 && stage2_cycles <= 6400, $sformatf(
            "%s: CTU %0d takes %0d stage-2 cycles with a plan of %0d, target 6400", job.name,
            addr, stage2_cycles, seen[0]));
  endtask

  task automatic check_sao(job_t job, int tag);
    int model_count = jr_tb_model_sao_count(job.slot);
    int mismatch = 0;
    longint worst = 0;
    int late = 0;
    int field_errors = 0;
    check(u_sao_mon.count(tag) == model_count, $sformatf(
          "%s: %0d SAO parameter sets seen, model has %0d",
          job.name,
          u_sao_mon.count(
              tag
          ),
          model_count
          ));
    for (int i = 0; i < model_count; i++) begin
      string expected = jr_tb_model_sao(job.slot, i);
      string seen = u_sao_mon.line(tag, i, job.sao_luma, job.sao_chroma);
      if (seen != expected) begin
        if (mismatch < 3) begin
          $display("  SAO of CTU %0d differs", i);
          $display("    model: %s", expected);
          $display("    RTL:   %s", seen);
        end
        mismatch++;
      end
    end
    check(mismatch == 0, $sformatf(
          "%s: %0d of %0d SAO parameter sets differ from the model", job.name, mismatch, model_count
          ));

    for (int i = 0; i < u_sao_mon.count(tag); i++) begin
      string error = u_sao_mon.field_error(
          tag, i, job.sao_luma, job.sao_chroma, (job.width + 63) / 64
      );
      if (error != "") begin
        if (field_errors < 3) $display("  %s", error);
        field_errors++;
      end
    end
    check(field_errors == 0, $sformatf(
          "%s: %0d SAO parameter sets break the field rules of the observation point",
          job.name,
          field_errors
          ));

    for (int i = 0; i < u_sao_mon.count(tag); i++) begin
      longint delay = u_sao_mon.delays[tag][i];
      if (delay > worst) worst = delay;
      if (delay > SAO_DELAY_MAX) late++;
    end
    $fdisplay(report, "%s: SAO decision delay at most %0d cycles over %0d CTUs", job.name, worst,
              u_sao_mon.count(tag));
    check(late == 0, $sformatf(
          "%s: %0d CTUs hand their SAO parameters over later than %0d cycles (worst %0d)",
          job.name,
          late,
          SAO_DELAY_MAX,
          worst
          ));
  endtask

  // +sao=N switches SAO on in the frame and decision tests: bit 0 luma, bit 1 chroma
  function automatic void sao_plusarg(ref job_t job);
    int flags;
    if (!$value$plusargs("sao=%d", flags)) return;
    job.sao_luma   = flags[0];
    job.sao_chroma = flags[1];
  endfunction

  // Frame size against the job's target and cap (0 is no cap), headers included. Only the
  // cap fails the test. The deviation goes to the report and, with +sizes, to the summary.
  task automatic check_frame_size(job_t job, result_t result);
    longint bits = longint'(result.bytes) * 8;
    real deviation = 100.0 * (real'(bits) - real'(job.target_bits)) / real'(job.target_bits);
    bit over_cap = job.cap_bits != 0 && bits > longint'(job.cap_bits);
    string miss = "";
    if (over_cap) miss = "  MISS cap";
    else if (deviation > 5.0 || deviation < -5.0) miss = "  MISS target";
    $fdisplay(report, "  frame %0d bits, target %0d (%0.2f%%), cap %0d%s", bits, job.target_bits,
              deviation, job.cap_bits, miss);
    if (sizes != 0)
      $fdisplay(sizes, "%s %s %0dx%0d %s %0d %0d %0d %0.2f", job.name, job.source, job.width,
                job.height, job.p010 ? "p010" : "nv12", job.target_bits, job.cap_bits, bits,
                deviation);
    check(!over_cap, $sformatf(
          "%s: frame of %0d bits within its cap of %0d", job.name, bits, job.cap_bits));
  endtask

  // Runs one job from start to checks
  task automatic run_frame(job_t job);
    bit model_ok;
    result_t result;
    sao_plusarg(job);
    prepare_job(job, model_ok);
    push_job(job);
    wait_result(result);
    check_frame(job, result, model_ok);
  endtask

  // Reset of the block, and of the memory model with it unless told otherwise
  task automatic do_reset(int cycles = 8, bit block_only = 1'b0);
    @(posedge clk);
    rst_n <= 1'b0;
    if (!block_only) mem_rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    ring_rptr = 0;
    stream_search = jr_tb_stream_size();
  endtask

  task automatic basic_setup();
    wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
    ring_setup(32'h4000_0000, 65536);
    reader_on = 1'b1;
  endtask

  // Tests

  `include "tb_jr_venc_tests.svh"
  `include "tb_jr_venc_rc_tests.svh"
  `include "tb_jr_venc_jobs.svh"
  `include "tb_jr_venc_seg_tests.svh"
  `include "tb_jr_venc_builds.svh"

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
      // The block decides on same-depth references, so the model does too unless a test
      // asks for the first build's source references
      int same_depth = 1, split_chroma = 0, mpm_candidates = 0, drop64 = 0, work_limit = 0;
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
                 name == "work-seeds") ? {name, "-", case_name} : name;
    void'(jr_tb_mkdir(out_dir));
    report = $fopen(report_path, "w");
    if ($value$plusargs("sizes=%s", sizes_path)) sizes = $fopen(sizes_path, "w");
    load_register_map();
    host = new(u_apb);
    jr_tb_model_work_budget(int'(host.work_budget));
    $display("test %s, seed %0d, build BIT_DEPTH %0d MAX_PIC_WIDTH %0d RDO_CAND %0d", test_name,
             seed, BIT_DEPTH, MAX_PIC_WIDTH, RDO_CAND);

    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    wait_cycles(10);
    @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    wait_cycles(2);
    fork
      ring_reader();
    join_none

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
      "irq": test_interrupts();
      "ring-thresh": test_ring_threshold();
      "unit-en": test_unit_enables();
      "seg": test_segments(case_name);
      "slices": test_slices(case_name);
      "work": test_work_limit(case_name);
      "work-seeds": test_work_seeds(case_name);
      "builds": test_builds(case_name);
      "idle": wait_cycles(50_000);
      default: check(1'b0, $sformatf("unknown test %s", name));
    endcase
    finish();
  end

endmodule
