// Port-level testbench of jr_venc from unknown state, for the netlist and the RTL
`timescale 1ns / 1ps

module tb_jr_venc_gate;
  import jr_tb_pkg::*;

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;
  parameter int RDO_CAND = 3;

  // C helpers of the top testbench
  import "DPI-C" function int unsigned jr_tb_reg(input string name);
  import "DPI-C" function void jr_tb_mem_fill(
    input int unsigned addr,
    input int unsigned length,
    input int value
  );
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
  import "DPI-C" function void jr_tb_model_options(
    input int same_depth,
    input int split_chroma,
    input int mpm_candidates,
    input int drop64,
    input int work_limit,
    input int ts_trial
  );
  import "DPI-C" function void jr_tb_model_work_budget(input int budget);
  import "DPI-C" function void jr_tb_model_job_extra(
    input int slice_bytes,
    input int work_budget
  );
  import "DPI-C" function int jr_tb_model_qp_sum(input int slot);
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
  import "DPI-C" function int jr_tb_mkdir(input string path);

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint reset_end = -1;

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

  // The netlist is one build, so it takes no parameters
`ifdef JR_GATE_NETLIST
  jr_venc u_dut (
`else
  jr_venc #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .RDO_CAND     (RDO_CAND)
  ) u_dut (
`endif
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
      .i_rst_n  (rst_n),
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

  apb_host host;

  // Known outputs, sampled in the middle of every cycle from cycle R on. A payload counts
  // only while its valid is high, and write data only in its strobed byte lanes.
  int x_errors = 0;
  int x_cycles = 0;
  int x_first_shown = 0;
  bit x_seen[string];

  function automatic void expect_known(string name, logic [127:0] value);
    if (!$isunknown(value)) return;
    x_errors++;
    if (!x_seen.exists(name) || x_first_shown < 20) begin
      $error("x-check: %s is unknown (%h) in cycle %0d, R + %0d", name, value, cycle,
             cycle - reset_end);
      x_first_shown++;
    end
    x_seen[name] = 1'b1;
  endfunction

  always @(negedge clk) begin
    if (reset_end >= 0 && rst_n) begin
      x_cycles++;

      // Valids, readies, last, interrupt and the APB response
      expect_known("o_pready", pready);
      expect_known("o_pslverr", pslverr);
      expect_known("o_awvalid", awvalid);
      expect_known("o_wvalid", wvalid);
      expect_known("o_wlast", wlast);
      expect_known("o_bready", bready);
      expect_known("o_arvalid", arvalid);
      expect_known("o_rready", rready);
      expect_known("o_irq", irq);

      // Payloads under their valid
      if (psel && penable && pready === 1'b1 && !pwrite) expect_known("o_prdata", prdata);
      if (awvalid === 1'b1)
        expect_known("aw payload", {awid, awaddr, awlen, awsize, awburst, awcache, awprot});
      if (arvalid === 1'b1)
        expect_known("ar payload", {arid, araddr, arlen, arsize, arburst, arcache, arprot});
      if (wvalid === 1'b1) begin
        expect_known("o_wstrb", wstrb);
        for (int lane = 0; lane < 16; lane++)
          if (wstrb[lane] === 1'b1) expect_known($sformatf("o_wdata lane %0d", lane), wdata[lane*8+:8]);
      end
    end
  end

  // Register map
  int unsigned REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_JOB_PUSH;
  int unsigned REG_RESULT_BYTES, REG_RESULT_QP_SUM, REG_RESULT_FLAGS, REG_RESULT_OFFSET;
  int unsigned REG_RESULT_POP, REG_RING_BASE, REG_RING_SIZE, REG_RING_WPTR, REG_RING_RPTR;
  int unsigned IRQ_FRAME_DONE, IRQ_ABORT_DONE, IRQ_ERROR, IRQ_QUEUE_SPACE, IRQ_RING_SPACE;
  int unsigned RESULT_VALID, RESULT_ERR_READ, RESULT_ERR_WRITE, RESULT_ABORTED;

  function automatic void load_register_map();
    REG_ID = jr_tb_reg("JR_REG_ID");
    REG_STATUS = jr_tb_reg("JR_REG_STATUS");
    REG_IRQ_STATUS = jr_tb_reg("JR_REG_IRQ_STATUS");
    REG_IRQ_ENABLE = jr_tb_reg("JR_REG_IRQ_ENABLE");
    REG_JOB_PUSH = jr_tb_reg("JR_REG_JOB_PUSH");
    REG_RESULT_BYTES = jr_tb_reg("JR_REG_RESULT_BYTES");
    REG_RESULT_QP_SUM = jr_tb_reg("JR_REG_RESULT_QP_SUM");
    REG_RESULT_FLAGS = jr_tb_reg("JR_REG_RESULT_FLAGS");
    REG_RESULT_OFFSET = jr_tb_reg("JR_REG_RESULT_OFFSET");
    REG_RESULT_POP = jr_tb_reg("JR_REG_RESULT_POP");
    REG_RING_BASE = jr_tb_reg("JR_REG_RING_BASE");
    REG_RING_SIZE = jr_tb_reg("JR_REG_RING_SIZE");
    REG_RING_WPTR = jr_tb_reg("JR_REG_RING_WPTR");
    REG_RING_RPTR = jr_tb_reg("JR_REG_RING_RPTR");
    IRQ_FRAME_DONE = jr_tb_reg("JR_IRQ_FRAME_DONE");
    IRQ_ABORT_DONE = jr_tb_reg("JR_IRQ_ABORT_DONE");
    IRQ_ERROR = jr_tb_reg("JR_IRQ_ERROR");
    IRQ_QUEUE_SPACE = jr_tb_reg("JR_IRQ_QUEUE_SPACE");
    IRQ_RING_SPACE = jr_tb_reg("JR_IRQ_RING_SPACE");
    RESULT_VALID = jr_tb_reg("JR_RESULT_VALID");
    RESULT_ERR_READ = jr_tb_reg("JR_RESULT_ERR_READ");
    RESULT_ERR_WRITE = jr_tb_reg("JR_RESULT_ERR_WRITE");
    RESULT_ABORTED = jr_tb_reg("JR_RESULT_ABORTED");
  endfunction

  function automatic void check(bit ok, string what, string name);
    host.check(ok, what, name);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Stream ring and the host that reads it
  logic [31:0] ring_base = 32'h4000_0000;
  int unsigned ring_size = 65536;
  int unsigned ring_rptr = 0;
  longint unsigned ring_origin = 0;
  bit reader_on = 1'b0;

  task automatic ring_reader();
    logic [31:0] wptr;
    logic error;
    int unsigned available;
    int unsigned first;
    forever begin
      wait_cycles(1 + int'($urandom_range(50, 0)));
      if (reader_on) begin
        host.read(12'(REG_RING_WPTR), wptr, error);
        if (!error && wptr != ring_rptr) begin
          available = (wptr + ring_size - ring_rptr) % ring_size;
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

  // The jobs of the top-level tests frame-basic and decision-64
  function automatic job_t pick_job(string name);
    job_t job;
    case (name)
      "frame-basic": job = default_job("frame-basic", "testsrc2", 64, 64, 1'b0);
      "decision-64": begin
        job = default_job("decision-64", "testsrc2", 64, 64, 1'b0);
        job.qp = 27;
        job.rough_only = 1'b0;
        job.deblock_disable = 1'b0;
      end
      default: begin
        job = default_job(name, "", 0, 0, 1'b0);
        check(1'b0, {"unknown job ", name}, "job");
      end
    endcase
    return job;
  endfunction

  task automatic run_job(job_t job, string out_dir, string cases_dir);
    string path;
    int status;
    bit model_ok;
    logic [31:0] value, flags, bytes, qp_sum, offset;
    longint start_cycle;
    longint unsigned start;
    int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
    int row = job.width * (job.p010 ? 2 : 1);

    // Source, guard pattern and model
    path = $sformatf("%s/%s_%0dx%0d_%s.yuv", cases_dir, job.source, job.width, job.height,
                     job.p010 ? "p010" : "nv12");
    jr_tb_mem_fill(job.rec_luma, job.rec_stride * 32'(job.height + 1), 'hA5);
    jr_tb_mem_fill(job.rec_chroma, job.rec_stride * 32'(job.height / 2 + 1), 'hA5);
    status = jr_tb_source_load(job.slot, path, job.frame, job.width, job.height, int'(job.p010),
                               job.src_luma, job.src_chroma, job.src_stride);
    check(status == 0, $sformatf("%s: source %s loaded", job.name, path), "source");
    jr_tb_model_job_extra(job.slice_bytes, int'(host.work_budget));
    status = jr_tb_model_run(job.slot, job.qp, job.qg_depth, job.slice_ctus,
                             int'(job.deblock_disable), job.beta, job.tc, int'(job.sao_luma),
                             int'(job.sao_chroma), int'(job.sign_hiding),
                             int'(job.transform_skip), job.cb_offset, job.cr_offset,
                             job.quant_offset, int'(job.rough_only), RDO_CAND,
                             int'(job.rc_enable), job.two_pass_ctus, job.target_bits,
                             job.cap_bits);
    model_ok = status == 0;
    check(model_ok, $sformatf("%s: reference model ran", job.name), "model-run");

    // Push and wait for the result
    u_mem.set_plane_bounds(1'b1, job.rec_luma, job.rec_chroma, int'(job.rec_stride), row,
                           job.height);
    host.program_job(job);
    host.wr(REG_JOB_PUSH, 1);
    start_cycle = cycle;
    do begin
      while (!irq && cycle - start_cycle < 500_000) @(posedge clk);
      wait_cycles(16);
      host.rd(REG_STATUS, value);
    end while ((value & jr_tb_reg("JR_STATUS_RESULTS_MASK")) == 0 && cycle - start_cycle < 500_000);
    check((value & jr_tb_reg("JR_STATUS_RESULTS_MASK")) != 0, $sformatf(
          "%s: a result entry within 500000 cycles", job.name), "result-wait");
    $display("%s: result after %0d cycles", job.name, cycle - start_cycle);
    host.rd(REG_IRQ_STATUS, value);
    check((value & IRQ_FRAME_DONE) != 0 && irq === 1'b1, $sformatf(
          "%s: FRAME_DONE raised with its result (IRQ_STATUS %h, o_irq %b)", job.name, value, irq),
          "frame-done-irq");
    host.rd(REG_RESULT_FLAGS, flags);
    host.rd(REG_RESULT_BYTES, bytes);
    host.rd(REG_RESULT_QP_SUM, qp_sum);
    host.rd(REG_RESULT_OFFSET, offset);
    host.wr(REG_RESULT_POP, 0);
    host.wr(REG_IRQ_STATUS, IRQ_FRAME_DONE | IRQ_QUEUE_SPACE | IRQ_RING_SPACE);

    // Result entry
    check((flags & RESULT_VALID) != 0, $sformatf("%s: result entry valid", job.name),
          "result-flags");
    check((flags & (RESULT_ERR_READ | RESULT_ERR_WRITE | RESULT_ABORTED)) == 0, $sformatf(
          "%s: result flags %h without error bits", job.name, flags), "result-flags");
    check(int'((flags & jr_tb_reg("JR_RESULT_CTUS_MASK")) >> jr_tb_reg("JR_RESULT_CTUS_SHIFT")) ==
          ctus, $sformatf("%s: result flags %h, %0d CTUs expected", job.name, flags, ctus),
          "result-ctus");
    if (model_ok)
      check(qp_sum == 32'(jr_tb_model_qp_sum(job.slot)), $sformatf(
            "%s: QP sum %0d, model %0d", job.name, qp_sum, jr_tb_model_qp_sum(job.slot)),
            "qp-sum");
    check(offset == 0, $sformatf("%s: frame starts at ring offset %h, expected 0", job.name,
          offset), "ring-offset");

    // Stream bytes, decode and model
    start = ring_origin + longint'(offset);
    while (jr_tb_stream_size() < start + bytes && cycle - start_cycle < 600_000) wait_cycles(100);
    check(jr_tb_stream_size() >= start + bytes, $sformatf(
          "%s: %0d stream bytes read from the ring", job.name, bytes), "stream-read");
    status = jr_tb_decode_check(out_dir, job.name, start, bytes, job.width, job.height,
                                int'(job.p010), job.rec_luma, job.rec_chroma, job.rec_stride);
    check(status == 0, $sformatf("%s: ffmpeg decodes the stream to the reconstruction", job.name),
          "ffmpeg");
    check(jr_tb_guard_check(job.rec_luma, job.rec_stride, row, job.height, 'hA5) == 0 &&
          jr_tb_guard_check(job.rec_chroma, job.rec_stride, row, job.height / 2, 'hA5) == 0,
          $sformatf("%s: no recon write outside the picture rows", job.name), "guard-bytes");
    if (model_ok) begin
      status = jr_tb_model_stream_check(job.slot, start, bytes, 1);
      check(status == 0, $sformatf("%s: stream equals the model's byte for byte", job.name),
            "stream");
      status = jr_tb_model_recon_check(job.slot, job.width, job.height, int'(job.p010),
                                       job.rec_luma, job.rec_chroma, job.rec_stride);
      check(status == 0, $sformatf("%s: reconstruction equals the model's", job.name), "recon");
    end
    $display("%s: %0dx%0d QP %0d, %0d bytes, %0d cycles", job.name, job.width, job.height,
             job.qp, bytes, cycle - start_cycle);
  endtask

  // Watchdog
  longint timeout_cycles = 800_000;
  always @(posedge clk) begin
    if (cycle == timeout_cycles) begin
      $error("watchdog: %0d cycles passed", cycle);
      $display("%0d passed, %0d failed", host.passed, host.failed + 1);
      $finish;
    end
  end

  initial begin
    int seed;
    int reset_cycles;
    string job_name;
    string out_dir;
    string cases_dir;
    job_t job;

    seed = 1;
    reset_cycles = 1;
    job_name = "decision-64";
    out_dir = ".";
    cases_dir = "build/cases";

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("job=%s", job_name));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("timeout=%d", timeout_cycles));
    void'($urandom(seed));
    void'(jr_tb_mkdir(out_dir));
    jr_tb_model_options(1, 0, 1, 0, 0, 0);
    jr_tb_model_allowances(0, 0, 0);
    load_register_map();
    host = new(u_apb);
    jr_tb_model_work_budget(int'(host.work_budget));
    $display("gate testbench: job %s, seed %0d, reset of %0d cycles", job_name, seed,
             reset_cycles);

    // Reset from the unknown start. Cycle R is the first cycle with i_rst_n high. The
    // block's own assertions stay off until reset has reached every register at the end of
    // R, because until then they sample registers that are still unknown.
    $assertoff(0, u_dut);
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_end = cycle;
    @(negedge clk);
    $asserton(0, u_dut);

    // Register accesses, then the ring and one job
    host.expect_reg(REG_ID, jr_tb_reg("JR_ID_VALUE"), "ID after reset");
    host.expect_reg(REG_STATUS, 0, "STATUS after reset");
    host.wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
    u_mem.set_ring_bounds(ring_base, ring_size);
    host.wr(REG_RING_BASE, ring_base);
    host.wr(REG_RING_SIZE, ring_size);
    host.wr(REG_RING_RPTR, 0);
    wait_cycles(2);
    host.expect_reg(REG_RING_WPTR, 0, "RING_WPTR when the ring is set up");
    ring_origin = jr_tb_stream_size();
    fork
      ring_reader();
    join_none
    reader_on = 1'b1;
    job = pick_job(job_name);
    if (job.width > 0) run_job(job, out_dir, cases_dir);
    reader_on = 1'b0;
    wait_cycles(100);

    // Summary
    check(x_errors == 0, $sformatf("%0d unknown control outputs or payloads in %0d cycles from R",
          x_errors, x_cycles), "known-outputs");
    check(u_mem.bounds_errors == 0, $sformatf("%0d AXI writes outside the ring and the planes",
          u_mem.bounds_errors), "write-bounds");
    $display("known outputs checked in %0d cycles from R (cycle %0d)", x_cycles, reset_end);
    $display("%0d passed, %0d failed", host.passed, host.failed);
    if (host.failed > 0) $error("%0d checks failed", host.failed);
    $finish;
  end

endmodule
