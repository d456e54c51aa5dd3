// Unit testbench for jr_regs: APB host model and a frame-side stub
module tb_regs;
  import jr_pkg::*;

  import "DPI-C" function int unsigned jr_hdr(input string name);

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;
  parameter int RDO_CAND = 3;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // The block's reset register, as the top level has it
  logic block_rst_n = 1'b0;
  always @(posedge clk) block_rst_n <= rst_n;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Frame side
  jr_cfg_t cfg;
  logic frame_start;
  logic frame_active;
  logic abort;
  logic frame_idle = 1'b1;
  logic [NUM_UNITS-1:0] unit_en;
  logic [31:0] frame_bytes = '0;
  logic [31:0] qp_sum = '0;
  logic err_read = 1'b0;
  logic err_write = 1'b0;
  logic oversize_seg = 1'b0;
  logic [31:0] frame_offset = '0;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [AXI_ADDR_W-1:0] ring_size;
  logic [AXI_ADDR_W-1:0] ring_rptr;
  logic [AXI_ADDR_W-1:0] ring_wptr = '0;
  logic ring_set;
  int ring_sets = 0;

  jr_regs #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .RDO_CAND     (RDO_CAND)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (block_rst_n),
      .i_apb_rst_n   (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (3'b000),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_cfg         (cfg),
      .o_frame_start (frame_start),
      .o_frame_active(frame_active),
      .o_abort       (abort),
      .i_frame_idle  (frame_idle),
      .o_unit_en     (unit_en),
      .i_frame_bytes (frame_bytes),
      .i_qp_sum      (qp_sum),
      .i_err_read    (err_read),
      .i_err_write   (err_write),
      .i_oversize_seg(oversize_seg),
      .i_frame_offset(frame_offset),
      .o_ring_base   (ring_base),
      .o_ring_size   (ring_size),
      .o_ring_rptr   (ring_rptr),
      .o_ring_set    (ring_set),
      .i_ring_wptr   (ring_wptr)
  );

  // Results bookkeeping
  int passed = 0;
  int failed = 0;
  int unsigned seed = 1;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) if (rst_n && ring_set) ring_sets++;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_regs: watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned h(input string name);
    return jr_hdr(name);
  endfunction

  // APB host model: drive on the falling edge, sample 1 ns later. The wait states of the
  // last access are kept in apb_waits. Only the reset tests expect any.
  int apb_waits = 0;
  bit waits_allowed = 1'b0;

  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(addr);
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    apb_waits = 0;
    #1;
    while (!pready && apb_waits < 8) begin
      apb_waits++;
      @(negedge clk);
      #1;
    end
    if (apb_waits != 0 && !waits_allowed) begin
      failed++;
      $display("FAIL @%0d: %0d wait states in an access phase", cycle, apb_waits);
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input int unsigned addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    apb(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic wr_ok(input int unsigned addr, input logic [31:0] data);
    logic err;
    wr(addr, data, err);
    check(!err, $sformatf("write 0x%03x without PSLVERR", addr));
  endtask

  task automatic rd(input int unsigned addr, output logic [31:0] data, output logic err);
    apb(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic rd_expect(input int unsigned addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    logic err;
    rd(addr, data, err);
    check(!err && data == expected, $sformatf(
          "%s: read 0x%03x = 0x%08x err %0b, expected 0x%08x", what, addr, data, err, expected));
  endtask

  // Job model
  typedef struct {
    int unsigned src_luma;
    int unsigned src_chroma;
    int unsigned src_stride;
    int unsigned pic_size;
    int unsigned format;
    int unsigned rec_luma;
    int unsigned rec_chroma;
    int unsigned rec_stride;
    int unsigned qp;
    int unsigned target_bits;
    int unsigned cap_bits;
    int unsigned slice;
    int unsigned lf;
    int unsigned coding;
    int unsigned work_budget;
    int unsigned coder_budget;
    int unsigned unit_en;
  } job_t;

  function automatic int unsigned rnd(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom() % (hi - lo + 1));
  endfunction

  function automatic int unsigned field(input int value, input int unsigned shift,
                                        input int unsigned mask);
    return (int'(value) << shift) & mask;
  endfunction

  function automatic job_t random_job();
    job_t j;
    int unsigned w;
    int unsigned ht;
    int unsigned p010;
    p010 = (BIT_DEPTH == 10) ? rnd(0, 1) : 0;
    w = 2 * rnd(4, MAX_PIC_WIDTH / 2);
    ht = 2 * rnd(4, 2048);
    // Small pictures now and then, so that two-pass jobs come up
    if (rnd(0, 2) == 0) begin
      w  = 2 * rnd(4, 256);
      ht = 2 * rnd(4, 256);
    end
    j.src_luma = rnd(0, 32'h0FFF_FFFF) << 4;
    j.src_chroma = rnd(0, 32'h0FFF_FFFF) << 4;
    j.src_stride = ((w * (p010 + 1) + 15) / 16 + rnd(0, 8)) * 16;
    if (j.src_stride > 16'hFFF0) j.src_stride = 16'hFFF0;
    j.pic_size = w | (ht << h("JR_PIC_HEIGHT_SHIFT"));
    j.format = p010 ? h("JR_FORMAT_P010") : 0;
    j.rec_luma = rnd(0, 32'h0FFF_FFFF) << 4;
    j.rec_chroma = rnd(0, 32'h0FFF_FFFF) << 4;
    j.rec_stride = j.src_stride | (rnd(0, 1) ? h("JR_REC_ENABLE") : 0);
    j.qp = rnd(0, 51) | (rnd(0, 2) << h("JR_QP_QG_DEPTH_SHIFT")) |
        (rnd(0, 1) ? h("JR_QP_RC_ENABLE") : 0) |
        field(rnd(0, 127), h("JR_QP_TWO_PASS_SHIFT"), h("JR_QP_TWO_PASS_MASK"));
    j.target_bits = $urandom();
    j.cap_bits = $urandom();
    j.slice = rnd(0, 4095) |
        field(rnd(0, 65535), h("JR_SLICE_BYTES_SHIFT"), h("JR_SLICE_BYTES_MASK"));
    j.lf = rnd(0, 1) | field(int'(rnd(0, 12)) - 6, h("JR_LF_BETA_SHIFT"), h("JR_LF_BETA_MASK")) |
        field(int'(rnd(0, 12)) - 6, h("JR_LF_TC_SHIFT"), h("JR_LF_TC_MASK")) |
        (rnd(0, 1) ? h("JR_LF_SAO_LUMA") : 0) | (rnd(0, 1) ? h("JR_LF_SAO_CHROMA") : 0);
    j.coding = rnd(0, 7) | field(int'(rnd(0, 24)) - 12, h("JR_CODING_CB_OFFSET_SHIFT"),
                                 h("JR_CODING_CB_OFFSET_MASK")) | field(
        int'(rnd(0, 24)) - 12, h("JR_CODING_CR_OFFSET_SHIFT"), h("JR_CODING_CR_OFFSET_MASK")) |
        field(int'(rnd(0, 511)), h("JR_CODING_QOFFSET_SHIFT"), h("JR_CODING_QOFFSET_MASK"));
    j.work_budget = rnd(0, 8191);
    j.coder_budget = rnd(0, 65535);
    j.unit_en = h("JR_UNIT_EN_ALL");
    return j;
  endfunction

  function automatic int unsigned job_word(input job_t j, input int idx);
    case (idx)
      0: return j.src_luma;
      1: return j.src_chroma;
      2: return j.src_stride;
      3: return j.pic_size;
      4: return j.format;
      5: return j.rec_luma;
      6: return j.rec_chroma;
      7: return j.rec_stride;
      8: return j.qp;
      9: return j.target_bits;
      10: return j.cap_bits;
      11: return j.slice;
      12: return j.lf;
      13: return j.coding;
      14: return j.work_budget;
      15: return j.unit_en;
      default: return j.coder_budget;
    endcase
  endfunction

  string job_names[17] = '{
      "JR_REG_JOB_SRC_LUMA",
      "JR_REG_JOB_SRC_CHROMA",
      "JR_REG_JOB_SRC_STRIDE",
      "JR_REG_JOB_PIC_SIZE",
      "JR_REG_JOB_FORMAT",
      "JR_REG_JOB_REC_LUMA",
      "JR_REG_JOB_REC_CHROMA",
      "JR_REG_JOB_REC_STRIDE",
      "JR_REG_JOB_QP",
      "JR_REG_JOB_TARGET_BITS",
      "JR_REG_JOB_CAP_BITS",
      "JR_REG_JOB_SLICE",
      "JR_REG_JOB_LF",
      "JR_REG_JOB_CODING",
      "JR_REG_JOB_WORK_BUDGET",
      "JR_REG_JOB_UNIT_EN",
      "JR_REG_JOB_CODER_BUDGET"
  };

  task automatic stage_job(input job_t j);
    for (int i = 0; i < 17; i++) wr_ok(h(job_names[i]), job_word(j, i));
  endtask

  // Expected shadow-set fields, decoded from the header masks and shifts
  // first: the frame is the first pass of a two-pass job, which runs with recon writes off
  function automatic string cfg_diff(input job_t j, input jr_cfg_t c, input bit first);
    string s = "";
    if (c.first_pass != first) s = {s, " first_pass"};
    if (c.src_luma_base != j.src_luma) s = {s, " src_luma"};
    if (c.src_chroma_base != j.src_chroma) s = {s, " src_chroma"};
    if (c.src_stride != 16'(j.src_stride)) s = {s, " src_stride"};
    if (c.pic_w != PIC_DIM_W'(j.pic_size & h("JR_PIC_WIDTH_MASK"))) s = {s, " pic_w"};
    if (c.pic_h != PIC_DIM_W'((j.pic_size & h("JR_PIC_HEIGHT_MASK")) >> h("JR_PIC_HEIGHT_SHIFT")))
      s = {s, " pic_h"};
    if (c.fmt_p010 != ((j.format & h("JR_FORMAT_P010")) != 0)) s = {s, " fmt"};
    if (c.rec_luma_base != j.rec_luma) s = {s, " rec_luma"};
    if (c.rec_chroma_base != j.rec_chroma) s = {s, " rec_chroma"};
    if (c.rec_stride != 16'(j.rec_stride & h("JR_REC_STRIDE_MASK"))) s = {s, " rec_stride"};
    if (c.rec_en != (((j.rec_stride & h("JR_REC_ENABLE")) != 0) && !first)) s = {s, " rec_en"};
    if (c.qp != QP_W'(j.qp & h("JR_QP_QP_MASK"))) s = {s, " qp"};
    if (c.qg_depth != 2'((j.qp & h("JR_QP_QG_DEPTH_MASK")) >> h("JR_QP_QG_DEPTH_SHIFT")))
      s = {s, " qg_depth"};
    if (c.rc_en != ((j.qp & h("JR_QP_RC_ENABLE")) != 0)) s = {s, " rc_en"};
    if (c.two_pass_ctus != 7'((j.qp & h("JR_QP_TWO_PASS_MASK")) >> h("JR_QP_TWO_PASS_SHIFT")))
      s = {s, " two_pass"};
    if (c.target_bits != j.target_bits) s = {s, " target"};
    if (c.cap_bits != j.cap_bits) s = {s, " cap"};
    if (c.slice_ctus != CTU_ADDR_W'(j.slice & h("JR_SLICE_CTUS_MASK"))) s = {s, " slice_ctus"};
    if (c.slice_bytes != 16'((j.slice & h("JR_SLICE_BYTES_MASK")) >> h("JR_SLICE_BYTES_SHIFT")))
      s = {s, " slice_bytes"};
    if (c.deblock_dis != ((j.lf & h("JR_LF_DEBLOCK_DISABLE")) != 0)) s = {s, " deblock"};
    if (c.beta_offset_div2 != 4'((j.lf & h("JR_LF_BETA_MASK")) >> h("JR_LF_BETA_SHIFT")))
      s = {s, " beta"};
    if (c.tc_offset_div2 != 4'((j.lf & h("JR_LF_TC_MASK")) >> h("JR_LF_TC_SHIFT"))) s = {s, " tc"};
    if (c.sao_luma != ((j.lf & h("JR_LF_SAO_LUMA")) != 0)) s = {s, " sao_luma"};
    if (c.sao_chroma != ((j.lf & h("JR_LF_SAO_CHROMA")) != 0)) s = {s, " sao_chroma"};
    if (c.sdh_en != ((j.coding & h("JR_CODING_SDH")) != 0)) s = {s, " sdh"};
    if (c.rough_only != ((j.coding & h("JR_CODING_ROUGH_ONLY")) != 0)) s = {s, " rough_only"};
    if (c.ts_en != ((j.coding & h("JR_CODING_TS")) != 0)) s = {s, " ts"};
    if (c.cb_qp_offset != 5'((j.coding & h(
            "JR_CODING_CB_OFFSET_MASK"
        )) >> h(
            "JR_CODING_CB_OFFSET_SHIFT"
        )))
      s = {s, " cb_off"};
    if (c.cr_qp_offset != 5'((j.coding & h(
            "JR_CODING_CR_OFFSET_MASK"
        )) >> h(
            "JR_CODING_CR_OFFSET_SHIFT"
        )))
      s = {s, " cr_off"};
    if (c.quant_offset != 9'((j.coding & h(
            "JR_CODING_QOFFSET_MASK"
        )) >> h(
            "JR_CODING_QOFFSET_SHIFT"
        )))
      s = {s, " qoffset"};
    if (c.work_budget != 13'(j.work_budget & h("JR_WORK_BUDGET_MASK"))) s = {s, " budget"};
    if (c.coder_budget != 16'(j.coder_budget & h("JR_CODER_BUDGET_MASK"))) s = {s, " coder_budget"};
    if (c.unit_en != NUM_UNITS'(j.unit_en)) s = {s, " unit_en"};
    return s;
  endfunction

  function automatic int unsigned ctus_of(input job_t j);
    int unsigned w = j.pic_size & h("JR_PIC_WIDTH_MASK");
    int unsigned ht = (j.pic_size & h("JR_PIC_HEIGHT_MASK")) >> h("JR_PIC_HEIGHT_SHIFT");
    return ((w + 63) / 64) * ((ht + 63) / 64);
  endfunction

  function automatic bit two_pass_of(input job_t j);
    int unsigned limit = (j.qp & h("JR_QP_TWO_PASS_MASK")) >> h("JR_QP_TWO_PASS_SHIFT");
    return (j.qp & h("JR_QP_RC_ENABLE")) != 0 && limit != 0 && ctus_of(j) <= limit;
  endfunction

  typedef struct {
    int unsigned bytes;
    int unsigned qp_sum;
    int unsigned flags;
    int unsigned offset;
  } result_t;

  // Frame-side stub and monitor. Inputs change on the falling edge, so the value
  // set in cycle c is what the block samples at the end of cycle c.
  job_t exp_jobs[$];
  job_t running_job;
  result_t exp_results[$];
  int busy_min = 2;
  int busy_max = 30;
  int busy_left = 0;
  bit hold_busy = 1'b0;
  longint start_cycle = -100;
  longint end_cycle = -100;
  longint abort_cycle = -100;
  bit model_active = 1'b0;
  bit model_aborting = 1'b0;
  bit model_first = 1'b0;
  bit model_second_due = 1'b0;
  int coded_passes = 0;
  int unsigned next_tag = 0;
  int frames_started = 0;
  int frames_ended = 0;
  int results_model = 0;
  jr_cfg_t cfg_at_start;
  bit monitor_on = 1'b0;
  bit aborting_now;
  bit ends_now;
  int aborted_results = 0;
  int aborts_done = 0;

  always @(negedge clk) begin
    if (block_rst_n && monitor_on) begin
      // Outputs of this cycle
      if (frame_start && model_second_due) begin
        // The coded pass of a two-pass job follows its first pass at once
        check(!model_active, "frame start while a frame runs");
        check(frame_active, "o_frame_active with o_frame_start");
        check(cycle == end_cycle + 1, "coded pass one cycle after the first pass");
        check(cfg_diff(running_job, cfg, 1'b0) == "", $sformatf(
              "coded pass shadow set fields differ:%s", cfg_diff(running_job, cfg, 1'b0)));
        check(cfg.tag == FRAME_TAG_W'(next_tag + 3), "coded pass keeps the frame tag");
        model_second_due = 1'b0;
        model_first = 1'b0;
        coded_passes++;
      end else if (frame_start) begin
        check(!model_active, "frame start while a frame runs");
        check(frame_active, "o_frame_active with o_frame_start");
        check(cycle - end_cycle >= 1, "next frame at least one cycle after frame end");
        check(results_model < 4, "frame start with a full result FIFO");
        check(!(model_aborting && cycle > abort_cycle), "frame start while aborting");
        check(exp_jobs.size() > 0, "frame start with an empty job queue");
        if (exp_jobs.size() > 0) begin
          running_job = exp_jobs.pop_front();
          model_first = two_pass_of(running_job);
          check(cfg_diff(running_job, cfg, model_first) == "", $sformatf(
                "shadow set fields differ:%s", cfg_diff(running_job, cfg, model_first)));
        end
        check(cfg.tag == FRAME_TAG_W'(next_tag), "frame tag");
        check(unit_en == cfg.unit_en, "unit enables follow the job");
        next_tag = (next_tag + 1) % 4;
        frames_started++;
      end
      if (frame_start) begin
        cfg_at_start = cfg;
        start_cycle = cycle;
        model_active = 1'b1;
        busy_left = rnd(busy_min, busy_max);
        frame_bytes = $urandom();
        qp_sum = $urandom();
        frame_offset = $urandom();
        err_read = ($urandom() % 4) == 0;
        err_write = ($urandom() % 4) == 0;
        oversize_seg = ($urandom() % 4) == 0;
      end else begin
        check(frame_active == model_active, "o_frame_active matches the model");
        if (model_active) check(cfg == cfg_at_start, "shadow set stable while the frame runs");
        if (!model_active) check(unit_en == '1, "unit enables all ones while idle");
      end
      if (abort) begin
        check(cycle == abort_cycle + 1, "o_abort one cycle after the CTRL write");
        check(!frame_start, "no frame start with the abort pulse");
      end

      // Inputs of this cycle
      if (busy_left > 0) busy_left--;
      frame_idle = (busy_left == 0) && !hold_busy;

      // Predicted frame end in this cycle. While STATUS.ABORTING is set the frame ends with
      // the abort, in the first idle cycle after the pulse. A first pass does not end in the
      // cycle CTRL.ABORT is written.
      aborting_now = model_aborting && cycle > abort_cycle;
      if (aborting_now) begin
        ends_now = model_active && frame_idle && cycle > abort_cycle + 1;
      end else begin
        ends_now = model_active && frame_idle && (cycle - start_cycle >= 4) &&
            !(model_first && model_aborting && cycle == abort_cycle);
      end
      if (ends_now && model_first && !aborting_now) begin
        model_active = 1'b0;
        end_cycle = cycle;
        model_second_due = 1'b1;
      end else if (ends_now) begin
        model_active = 1'b0;
        end_cycle = cycle;
        frames_ended++;
        exp_results.push_back('{bytes: frame_bytes, qp_sum: qp_sum, offset: frame_offset,
                              flags:
                              h
                              (
                                  "JR_RESULT_VALID"
                              ) | (
                              err_read ? h("JR_RESULT_ERR_READ") : 0
                              ) | (
                              err_write ? h("JR_RESULT_ERR_WRITE") : 0
                              ) | (
                              aborting_now ? h("JR_RESULT_ABORTED") : 0
                              ) | (
                              oversize_seg ? h("JR_RESULT_OVERSIZE_SEG") : 0
                              ) | (
                              cfg.tag << h("JR_RESULT_TAG_SHIFT")
                              ) | (
                              ctus_of(running_job) << h("JR_RESULT_CTUS_SHIFT")
                              )
                              });
        results_model++;
        if (aborting_now) aborted_results++;
      end
      if (model_aborting && frame_idle && cycle > abort_cycle + 1) begin
        model_aborting = 1'b0;
        aborts_done++;
      end
    end
  end

  // Every access in the testbench goes through these, so the model follows pushes and pops
  task automatic push_job(input job_t j, input bit expect_ok);
    logic err;
    stage_job(j);
    wr(h("JR_REG_JOB_PUSH"), 32'h1, err);
    check(err == !expect_ok, $sformatf("JOB_PUSH PSLVERR %0b, expected %0b", err, !expect_ok));
    if (!err) exp_jobs.push_back(j);
  endtask

  task automatic pop_and_check();
    result_t r;
    logic [31:0] d;
    logic err;
    if (exp_results.size() == 0) begin
      rd_expect(h("JR_REG_RESULT_FLAGS"), 0, "empty result flags");
      wr_ok(h("JR_REG_RESULT_POP"), 1);
      return;
    end
    r = exp_results.pop_front();
    rd_expect(h("JR_REG_RESULT_BYTES"), r.bytes, "result bytes");
    rd_expect(h("JR_REG_RESULT_QP_SUM"), r.qp_sum, "result qp_sum");
    rd_expect(h("JR_REG_RESULT_FLAGS"), r.flags, "result flags");
    rd_expect(h("JR_REG_RESULT_OFFSET"), r.offset, "result offset");
    // The pop and the model step stay in one cycle window
    @(negedge clk);
    wr(h("JR_REG_RESULT_POP"), 1, err);
    results_model--;
    check(!err, "RESULT_POP");
  endtask

  task automatic wait_idle(input int limit);
    int n = 0;
    while ((model_active || model_second_due || exp_jobs.size() > 0 || model_aborting) &&
           n < limit) begin
      if (exp_results.size() == 4) pop_and_check();
      @(negedge clk);
      n++;
    end
    check(n < limit, "frames drain");
  endtask

  task automatic do_abort();
    @(negedge clk);
    abort_cycle = cycle + 2;
    model_aborting = 1'b1;
    wr_ok(h("JR_REG_CTRL"), h("JR_CTRL_ABORT"));
    exp_jobs.delete();
  endtask

  // Register table: name, reset, writable mask, kind (0 RO, 1 RW, 2 WO, 3 W1C)
  typedef struct {
    string name;
    int unsigned reset;
    int unsigned mask;
    int kind;
  } reg_t;

  reg_t regs[$];

  function automatic void build_table();
    int unsigned build;
    build = (BIT_DEPTH << h("JR_BUILD_BIT_DEPTH_SHIFT")) |
        ((MAX_PIC_WIDTH / 64) << h("JR_BUILD_MAX_W64_SHIFT")) |
        (RDO_CAND << h("JR_BUILD_RDO_CAND_SHIFT"));
    regs.push_back('{"JR_REG_ID", h("JR_ID_VALUE"), 0, 0});
    regs.push_back('{"JR_REG_BUILD", build, 0, 0});
    regs.push_back('{"JR_REG_STATUS", 0, 0, 0});
    regs.push_back('{"JR_REG_IRQ_STATUS", 0, 0, 3});
    regs.push_back('{"JR_REG_IRQ_ENABLE", 0, 32'h1F, 1});
    regs.push_back('{"JR_REG_JOB_REFUSE", 0, 0, 0});
    regs.push_back('{"JR_REG_RESULT_BYTES", 0, 0, 0});
    regs.push_back('{"JR_REG_RESULT_QP_SUM", 0, 0, 0});
    regs.push_back('{"JR_REG_RESULT_FLAGS", 0, 0, 0});
    regs.push_back('{"JR_REG_RESULT_OFFSET", 0, 0, 0});
    regs.push_back('{"JR_REG_RESULT_POP", 0, 0, 2});
    regs.push_back('{"JR_REG_RING_BASE", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_RING_SIZE", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_RING_WPTR", 0, 0, 0});
    regs.push_back('{"JR_REG_RING_RPTR", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_RING_THRESH", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_SRC_LUMA", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_SRC_CHROMA", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_SRC_STRIDE", 0, 32'h0000_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_PIC_SIZE", 0, h("JR_PIC_WIDTH_MASK") | h("JR_PIC_HEIGHT_MASK"), 1
                   });
    regs.push_back('{"JR_REG_JOB_FORMAT", 0, h("JR_FORMAT_P010"), 1});
    regs.push_back('{"JR_REG_JOB_REC_LUMA", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_REC_CHROMA", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_REC_STRIDE", 0, h("JR_REC_STRIDE_MASK") | h("JR_REC_ENABLE"), 1});
    regs.push_back('{"JR_REG_JOB_QP", 0,
                   h
                   (
                       "JR_QP_QP_MASK"
                   ) |
                   h
                   (
                       "JR_QP_QG_DEPTH_MASK"
                   ) |
                   h
                   (
                       "JR_QP_RC_ENABLE"
                   ) |
                   h
                   (
                       "JR_QP_TWO_PASS_MASK"
                   ),
                   1});
    regs.push_back('{"JR_REG_JOB_TARGET_BITS", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_CAP_BITS", 0, 32'hFFFF_FFFF, 1});
    regs.push_back('{"JR_REG_JOB_SLICE", 0, h("JR_SLICE_CTUS_MASK") | h("JR_SLICE_BYTES_MASK"), 1});
    regs.push_back('{"JR_REG_JOB_LF", 0,
                   h
                   (
                       "JR_LF_DEBLOCK_DISABLE"
                   ) |
                   h
                   (
                       "JR_LF_BETA_MASK"
                   ) |
                   h
                   (
                       "JR_LF_TC_MASK"
                   ) |
                   h
                   (
                       "JR_LF_SAO_LUMA"
                   ) |
                   h
                   (
                       "JR_LF_SAO_CHROMA"
                   ),
                   1});
    regs.push_back('{"JR_REG_JOB_CODING", 32'h5580_0000,
                   h
                   (
                       "JR_CODING_SDH"
                   ) |
                   h
                   (
                       "JR_CODING_TS"
                   ) |
                   h
                   (
                       "JR_CODING_ROUGH_ONLY"
                   ) |
                   h
                   (
                       "JR_CODING_CB_OFFSET_MASK"
                   ) |
                   h
                   (
                       "JR_CODING_CR_OFFSET_MASK"
                   ) |
                   h
                   (
                       "JR_CODING_QOFFSET_MASK"
                   ),
                   1});
    regs.push_back('{"JR_REG_JOB_WORK_BUDGET", 0, h("JR_WORK_BUDGET_MASK"), 1});
    regs.push_back('{"JR_REG_JOB_UNIT_EN", h("JR_UNIT_EN_ALL"), h("JR_UNIT_EN_ALL"), 1});
    regs.push_back('{"JR_REG_JOB_CODER_BUDGET", 0, h("JR_CODER_BUDGET_MASK"), 1});
  endfunction

  task automatic check_reset_values(input string when);
    foreach (regs[i])
      rd_expect(h(regs[i].name), regs[i].reset, {when, " reset value ", regs[i].name});
    rd_expect(h("JR_REG_CTRL"), 0, {when, " CTRL reads 0"});
    rd_expect(h("JR_REG_JOB_PUSH"), 0, {when, " JOB_PUSH reads 0"});
  endtask

  // Reset released together with the setup phase of a read, so the read's setup
  // falls in the first cycle out of reset
  task automatic release_reset_with_read();
    logic [31:0] d;
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_W'(h("JR_REG_ID"));
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready && !pslverr && prdata == h("JR_ID_VALUE"),
          "ID read in the first cycle after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reset_model();
    exp_jobs.delete();
    exp_results.delete();
    model_active = 1'b0;
    model_aborting = 1'b0;
    model_first = 1'b0;
    model_second_due = 1'b0;
    next_tag = 0;
    results_model = 0;
    busy_left = 0;
    hold_busy = 1'b0;
    end_cycle = -100;
    frames_ended = frames_started;
  endtask

  // Tests
  task automatic test_access_types();
    logic [31:0] d;
    logic err;
    foreach (regs[i]) begin
      if (regs[i].kind == 1) begin
        wr_ok(h(regs[i].name), 32'hFFFF_FFFF);
        rd_expect(h(regs[i].name), regs[i].mask, {"RW all ones ", regs[i].name});
        wr_ok(h(regs[i].name), 32'h0);
        rd_expect(h(regs[i].name), 0, {"RW zeros ", regs[i].name});
        // Byte strobes
        for (int b = 0; b < 4; b++) begin
          wr_ok(h(regs[i].name), 32'h0);
          apb(1'b1, h(regs[i].name), 32'hFFFF_FFFF, 4'(1 << b), d, err);
          check(!err, "strobe write");
          rd_expect(h(regs[i].name), regs[i].mask & (32'hFF << (8 * b)), $sformatf(
                    "strobe %0d on %s", b, regs[i].name));
        end
        wr_ok(h(regs[i].name), regs[i].reset);
      end else if (regs[i].kind == 0) begin
        wr(h(regs[i].name), 32'hFFFF_FFFF, err);
        check(!err, {"RO write without error ", regs[i].name});
        rd_expect(h(regs[i].name), regs[i].reset, {"RO write ignored ", regs[i].name});
      end
    end
  endtask

  task automatic test_unmapped();
    int unsigned bad[] = '{
        32'h034,
        32'h038,
        32'h03C,
        32'h054,
        32'h0FC,
        32'h144,
        32'h800,
        32'hFFC,
        32'h001,
        32'h102
    };
    logic [31:0] d;
    logic err;
    foreach (bad[i]) begin
      rd(bad[i], d, err);
      check(err, $sformatf("PSLVERR on read of unmapped 0x%03x", bad[i]));
      wr(bad[i], 32'hFFFF_FFFF, err);
      check(err, $sformatf("PSLVERR on write of unmapped 0x%03x", bad[i]));
    end
  endtask

  typedef struct {
    string reg_name;
    int unsigned value;
    string reason;
  } refusal_t;

  task automatic test_refusals();
    job_t j;
    logic err;
    refusal_t cases[$];
    j = random_job();
    cases.push_back('{"JR_REG_JOB_SRC_LUMA", j.src_luma | 4, "JR_REFUSE_ALIGN"});
    cases.push_back('{"JR_REG_JOB_SRC_CHROMA", j.src_chroma | 8, "JR_REFUSE_ALIGN"});
    cases.push_back('{"JR_REG_JOB_SRC_STRIDE", j.src_stride | 1, "JR_REFUSE_ALIGN"});
    cases.push_back('{"JR_REG_JOB_REC_LUMA", j.rec_luma | 2, "JR_REFUSE_ALIGN"});
    cases.push_back('{"JR_REG_JOB_REC_STRIDE", j.rec_stride | 4, "JR_REFUSE_ALIGN"});
    cases.push_back('{"JR_REG_JOB_PIC_SIZE", 6 | (64 << 16), "JR_REFUSE_SIZE"});
    cases.push_back('{"JR_REG_JOB_PIC_SIZE", 64 | (6 << 16), "JR_REFUSE_SIZE"});
    cases.push_back('{"JR_REG_JOB_PIC_SIZE", (MAX_PIC_WIDTH + 2) | (64 << 16), "JR_REFUSE_SIZE"});
    cases.push_back('{"JR_REG_JOB_PIC_SIZE", 64 | (4098 << 16), "JR_REFUSE_SIZE"});
    cases.push_back('{"JR_REG_JOB_PIC_SIZE", 65 | (64 << 16), "JR_REFUSE_SIZE"});
    cases.push_back('{"JR_REG_JOB_QP", 52, "JR_REFUSE_QP"});
    cases.push_back('{"JR_REG_JOB_QP", 30 | (3 << 8), "JR_REFUSE_QP"});
    cases.push_back('{"JR_REG_JOB_UNIT_EN", h("JR_UNIT_EN_ALL") & ~32'h4, "JR_REFUSE_UNIT_EN"});
    cases.push_back('{"JR_REG_JOB_LF", 7 << 4, "JR_REFUSE_RANGE"});
    cases.push_back('{"JR_REG_JOB_LF", (16 - 7) << 8, "JR_REFUSE_RANGE"});
    cases.push_back('{"JR_REG_JOB_CODING", 13 << 8, "JR_REFUSE_RANGE"});
    cases.push_back('{"JR_REG_JOB_CODING", (32 - 13) << 16, "JR_REFUSE_RANGE"});
    foreach (cases[i]) begin
      stage_job(j);
      wr_ok(h("JR_REG_JOB_PIC_SIZE"), j.pic_size);
      wr_ok(h(cases[i].reg_name), cases[i].value);
      wr(h("JR_REG_JOB_PUSH"), 1, err);
      check(err, $sformatf("refused push %0d (%s)", i, cases[i].reason));
      rd_expect(h("JR_REG_JOB_REFUSE"), h(cases[i].reason), $sformatf("refuse reason %0d", i));
    end
    // Stride shorter than a row
    stage_job(j);
    wr_ok(h("JR_REG_JOB_PIC_SIZE"), 1024 | (64 << 16));
    wr_ok(h("JR_REG_JOB_FORMAT"), 0);
    wr_ok(h("JR_REG_JOB_SRC_STRIDE"), 1008);
    wr(h("JR_REG_JOB_PUSH"), 1, err);
    check(err, "stride shorter than a row refused");
    rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_SIZE"), "short stride reason");
    if (BIT_DEPTH == 10) begin
      wr_ok(h("JR_REG_JOB_SRC_STRIDE"), 1024);
      wr_ok(h("JR_REG_JOB_REC_STRIDE"), 2048);
      wr_ok(h("JR_REG_JOB_FORMAT"), h("JR_FORMAT_P010"));
      wr(h("JR_REG_JOB_PUSH"), 1, err);
      check(err, "P010 stride shorter than a row refused");
    end
    if (BIT_DEPTH == 8) begin
      stage_job(j);
      wr_ok(h("JR_REG_JOB_SRC_STRIDE"), 16'hFFF0);
      wr_ok(h("JR_REG_JOB_REC_STRIDE"), 16'hFFF0);
      wr_ok(h("JR_REG_JOB_FORMAT"), h("JR_FORMAT_P010"));
      wr(h("JR_REG_JOB_PUSH"), 1, err);
      check(err, "P010 refused in an 8-bit build");
      rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_FORMAT"), "format reason");
    end
    // Ring geometry: at least 32 bytes at a base that is a multiple of 16
    stage_job(j);
    wr_ok(h("JR_REG_RING_SIZE"), 32'd31);
    wr(h("JR_REG_JOB_PUSH"), 1, err);
    check(err, "ring of 31 bytes refused");
    rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_RING"), "ring size reason");
    wr_ok(h("JR_REG_RING_SIZE"), 32'd0);
    wr(h("JR_REG_JOB_PUSH"), 1, err);
    check(err, "ring of 0 bytes refused");
    wr_ok(h("JR_REG_RING_SIZE"), 32'd32);
    wr_ok(h("JR_REG_RING_BASE"), 32'h0010_0008);
    wr(h("JR_REG_JOB_PUSH"), 1, err);
    check(err, "ring base off 16 bytes refused");
    rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_RING"), "ring base reason");
    wr_ok(h("JR_REG_RING_BASE"), 32'h0);
    wr_ok(h("JR_REG_JOB_QP"), 52);
    wr(h("JR_REG_JOB_PUSH"), 1, err);
    rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_QP"), "a ring of 32 bytes is not refused");
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1_0000);
    rd_expect(h("JR_REG_STATUS"), 0, "nothing queued after refusals");
  endtask

  task automatic test_queue_and_results();
    job_t j;
    logic err;
    logic [31:0] d;
    // Hold the frame busy so four jobs fill the queue behind the running one
    hold_busy = 1'b1;
    for (int i = 0; i < 5; i++) push_job(random_job(), 1'b1);
    rd_expect(h("JR_REG_STATUS"), h("JR_STATUS_BUSY") | (4 << h("JR_STATUS_QUEUE_SHIFT")),
              "status with a running frame and a full queue");
    j = random_job();
    stage_job(j);
    wr(h("JR_REG_JOB_PUSH"), 1, err);
    check(err, "push into a full queue refused");
    rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_FULL"), "full reason");
    ring_sets = 0;
    wr(h("JR_REG_RING_BASE"), 32'h1000, err);
    check(err, "RING_BASE write refused while a frame runs");
    wr(h("JR_REG_RING_SIZE"), 32'h1000, err);
    check(err, "RING_SIZE write refused while a frame runs");
    repeat (2) @(negedge clk);
    check(ring_sets == 0, "no ring restart on a refused ring write");
    rd_expect(h("JR_REG_RING_BASE"), 0, "refused RING_BASE write ignored");
    // Empty result FIFO
    rd_expect(h("JR_REG_RESULT_BYTES"), 0, "empty head bytes");
    rd_expect(h("JR_REG_RESULT_FLAGS"), 0, "empty head flags");
    wr_ok(h("JR_REG_RESULT_POP"), 1);
    rd_expect(h("JR_REG_STATUS"), h("JR_STATUS_BUSY") | (4 << h("JR_STATUS_QUEUE_SHIFT")),
              "pop of an empty FIFO ignored");
    // Let the frames run; the fifth frame waits for a pop
    hold_busy = 1'b0;
    repeat (400) @(negedge clk);
    check(frames_started == 4 && !model_active, "four frames, then a stop on a full result FIFO");
    rd_expect(h("JR_REG_STATUS"), (1 << h("JR_STATUS_QUEUE_SHIFT")) | (4 << h(
              "JR_STATUS_RESULTS_SHIFT")), "status with a full result FIFO");
    pop_and_check();
    repeat (100) @(negedge clk);
    check(frames_started == 5, "fifth frame runs after a pop");
    wait_idle(2000);
    while (exp_results.size() > 0) pop_and_check();
    rd_expect(h("JR_REG_STATUS"), 0, "idle after the results are read");
    wr_ok(h("JR_REG_RING_BASE"), 32'h0010_0000);
    rd_expect(h("JR_REG_RING_BASE"), 32'h0010_0000, "RING_BASE write accepted while idle");
    check(ring_sets == 1, "one ring restart on a RING_BASE write");
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1_0000);
    repeat (2) @(negedge clk);
    check(ring_sets == 2, "one ring restart on a RING_SIZE write");
  endtask

  task automatic test_random_traffic(input int jobs);
    int pushed = 0;
    busy_min = 0;
    busy_max = 60;
    while (pushed < jobs) begin
      logic [31:0] d;
      logic err;
      rd(h("JR_REG_STATUS"), d, err);
      if (((d & h(
              "JR_STATUS_QUEUE_MASK"
          )) >> h(
              "JR_STATUS_QUEUE_SHIFT"
          )) < 4 && ($urandom() % 2)) begin
        push_job(random_job(), 1'b1);
        pushed++;
      end
      if (exp_results.size() > 0 && ($urandom() % 3 == 0)) pop_and_check();
      repeat ($urandom() % 20) @(negedge clk);
    end
    wait_idle(20000);
    while (exp_results.size() > 0) pop_and_check();
    busy_min = 2;
    busy_max = 30;
  endtask

  task automatic test_interrupts();
    logic [31:0] d;
    logic err;
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    rd_expect(h("JR_REG_IRQ_STATUS"), 0, "status cleared");
    wr_ok(h("JR_REG_IRQ_ENABLE"), 0);
    // Frame done and queue space
    busy_min = 20;
    busy_max = 20;
    err_read = 1'b0;
    push_job(random_job(), 1'b1);
    wait_idle(1000);
    rd(h("JR_REG_IRQ_STATUS"), d, err);
    check((d & (h("JR_IRQ_FRAME_DONE") | h("JR_IRQ_QUEUE_SPACE"))) == (h("JR_IRQ_FRAME_DONE") | h(
          "JR_IRQ_QUEUE_SPACE")), "frame done and queue space set");
    check(!irq, "no irq while disabled");
    wr_ok(h("JR_REG_IRQ_ENABLE"), h("JR_IRQ_FRAME_DONE"));
    #1;
    check(irq, "irq follows the enable");
    wr_ok(h("JR_REG_IRQ_STATUS"), h("JR_IRQ_QUEUE_SPACE"));
    rd(h("JR_REG_IRQ_STATUS"), d, err);
    check((d & h("JR_IRQ_QUEUE_SPACE")) == 0 && (d & h("JR_IRQ_FRAME_DONE")) != 0,
          "W1C clears only its bit");
    apb(1'b1, h("JR_REG_IRQ_STATUS"), h("JR_IRQ_FRAME_DONE"), 4'b0010, d, err);
    rd(h("JR_REG_IRQ_STATUS"), d, err);
    check((d & h("JR_IRQ_FRAME_DONE")) != 0, "W1C honours byte strobes");
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    #1;
    check(!irq, "irq low after clear");
    // Error flag
    while (exp_results.size() > 0) pop_and_check();
    wr_ok(h("JR_REG_IRQ_ENABLE"), h("JR_IRQ_ERROR"));
    push_job(random_job(), 1'b1);
    wait_idle(1000);
    rd(h("JR_REG_IRQ_STATUS"), d, err);
    check(((d & h("JR_IRQ_ERROR")) != 0) == ((exp_results[0].flags & 32'h16) != 0),
          "error interrupt follows the result flags");
    while (exp_results.size() > 0) pop_and_check();
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    // Ring space: free = size - (wptr - rptr) modulo size
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1000);
    wr_ok(h("JR_REG_RING_THRESH"), 32'h800);
    wr_ok(h("JR_REG_RING_RPTR"), 32'h0);
    @(negedge clk);
    ring_wptr = 32'hC00;
    repeat (6) @(negedge clk);
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    rd_expect(h("JR_REG_IRQ_STATUS"), 0, "no ring space with 0x400 free");
    wr_ok(h("JR_REG_RING_RPTR"), 32'h300);
    repeat (6) @(negedge clk);
    rd_expect(h("JR_REG_IRQ_STATUS"), 0, "no ring space with 0x700 free");
    wr_ok(h("JR_REG_RING_RPTR"), 32'h400);
    repeat (6) @(negedge clk);
    rd_expect(h("JR_REG_IRQ_STATUS"), h("JR_IRQ_RING_SPACE"), "ring space at threshold");
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    // Wrapped pointers: wptr 0x200 and rptr 0xF00 leave 0xD00 free
    @(negedge clk);
    ring_wptr = 32'h200;
    repeat (6) @(negedge clk);
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    rd_expect(h("JR_REG_IRQ_STATUS"), 0, "no ring space with 0x200 free");
    wr_ok(h("JR_REG_RING_RPTR"), 32'hF00);
    repeat (6) @(negedge clk);
    rd_expect(h("JR_REG_IRQ_STATUS"), h("JR_IRQ_RING_SPACE"), "ring space after wrap");
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    wr_ok(h("JR_REG_RING_RPTR"), 32'hE00);
    repeat (6) @(negedge clk);
    rd_expect(h("JR_REG_IRQ_STATUS"), 0, "no new edge while above the threshold");
    @(negedge clk);
    ring_wptr = 32'h0;
    wr_ok(h("JR_REG_RING_RPTR"), 32'h0);
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1_0000);
    wr_ok(h("JR_REG_RING_THRESH"), 32'h0);
    repeat (6) @(negedge clk);
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    wr_ok(h("JR_REG_IRQ_ENABLE"), 0);
    busy_min = 2;
    busy_max = 30;
  endtask

  task automatic test_abort();
    logic [31:0] d;
    logic err;
    hold_busy = 1'b1;
    for (int i = 0; i < 3; i++) push_job(random_job(), 1'b1);
    repeat (10) @(negedge clk);
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    do_abort();
    rd(h("JR_REG_STATUS"), d, err);
    check((d & h("JR_STATUS_ABORTING")) != 0 && (d & h("JR_STATUS_QUEUE_MASK")) == 0,
          "aborting with the queue discarded");
    repeat (20) @(negedge clk);
    check(model_active, "aborted frame waits for idle");
    hold_busy = 1'b0;
    repeat (10) @(negedge clk);
    check(!model_active && !model_aborting, "aborted frame ended");
    rd(h("JR_REG_STATUS"), d, err);
    check(d == (1 << h("JR_STATUS_RESULTS_SHIFT")), "status after abort");
    rd(h("JR_REG_IRQ_STATUS"), d, err);
    check((d & h("JR_IRQ_ABORT_DONE")) != 0 && (d & h("JR_IRQ_FRAME_DONE")) != 0 && (d & h(
          "JR_IRQ_QUEUE_SPACE")) != 0, "abort done, frame done, queue space");
    check((exp_results[0].flags & h("JR_RESULT_ABORTED")) != 0, "model marks the abort");
    pop_and_check();
    // Abort with nothing running
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    do_abort();
    repeat (5) @(negedge clk);
    rd_expect(h("JR_REG_IRQ_STATUS"), h("JR_IRQ_ABORT_DONE"), "abort done while idle");
    rd_expect(h("JR_REG_STATUS"), 0, "idle after an idle abort");
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    // Abort right after a push, racing the frame start
    for (int k = 0; k < 8; k++) begin
      push_job(random_job(), 1'b1);
      repeat (k) @(negedge clk);
      do_abort();
      repeat (80) @(negedge clk);
      check(!model_active && !model_aborting, $sformatf("abort race %0d settles", k));
      while (exp_results.size() > 0) pop_and_check();
    end
    rd_expect(h("JR_REG_STATUS"), 0, "idle after abort races");
    // The block takes new jobs after an abort
    push_job(random_job(), 1'b1);
    wait_idle(1000);
    while (exp_results.size() > 0) pop_and_check();
  endtask

  // A read returns the register as it stands in the access phase: the write
  // pointer moves at the edge between setup and access
  task automatic test_read_in_access();
    logic [31:0] data;
    ring_wptr = 32'h0000_1000;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_W'(h("JR_REG_RING_WPTR"));
    pstrb = 4'b0000;
    @(posedge clk);
    #1;
    ring_wptr = 32'h0000_2340;
    @(negedge clk);
    penable = 1'b1;
    #1;
    data = prdata;
    check(pready && !pslverr && data == 32'h0000_2340, $sformatf(
          "RING_WPTR read in the access phase: 0x%08x, expected 0x00002340", data));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    ring_wptr = '0;
  endtask

  task automatic test_reset_in_traffic();
    hold_busy = 1'b1;
    for (int i = 0; i < 3; i++) push_job(random_job(), 1'b1);
    wr_ok(h("JR_REG_IRQ_ENABLE"), 32'h1F);
    wr_ok(h("JR_REG_RING_RPTR"), 32'h1230);
    repeat (5) @(negedge clk);
    // Reset in the middle of an APB write
    fork
      begin
        logic err;
        wr(h("JR_REG_JOB_QP"), 32'h7F, err);
      end
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    monitor_on = 1'b0;
    repeat (3) @(negedge clk);
    check(!frame_active && !frame_start && !abort && !irq, "outputs reset");
    reset_model();
    release_reset_with_read();
    monitor_on = 1'b1;
    check_reset_values("after reset in traffic:");
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1_0000);
    push_job(random_job(), 1'b1);
    wait_idle(1000);
    check(cfg.tag == 0, "tags restart at 0");
    while (exp_results.size() > 0) pop_and_check();
  endtask

  // Abort swept over the cycles around the end of a two-pass job's first run. Every case
  // ends with ABORT_DONE, one result entry with ABORTED set and an idle block.
  function automatic job_t two_pass_job();
    job_t j = random_job();
    j.pic_size = 128 | (128 << h("JR_PIC_HEIGHT_SHIFT"));
    j.format = 0;
    j.src_stride = 128;
    j.rec_stride = 128 | h("JR_REC_ENABLE");
    j.qp = 30 | h("JR_QP_RC_ENABLE") | (64 << h("JR_QP_TWO_PASS_SHIFT"));
    return j;
  endfunction

  task automatic abort_in(input longint access_cycle);
    while (cycle < access_cycle - 3) @(negedge clk);
    check(cycle == access_cycle - 3, "abort scheduled in time");
    do_abort();
  endtask

  task automatic test_abort_at_pass_end();
    logic [31:0] d;
    logic err;
    longint first_start;
    longint pass_cycles;
    busy_min = 12;
    busy_max = 12;
    // Measure the first run once without an abort
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    push_job(two_pass_job(), 1'b1);
    wait (frame_start);
    @(negedge clk);
    #1;
    first_start = start_cycle;
    wait (model_second_due);
    pass_cycles = end_cycle - first_start;
    check(pass_cycles >= 4 && pass_cycles < 40, $sformatf("first run of %0d cycles", pass_cycles));
    wait_idle(1000);
    while (exp_results.size() > 0) pop_and_check();
    for (int offset = -4; offset <= 4; offset++) begin
      int aborted_before = aborted_results;
      int done_before = aborts_done;
      wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
      push_job(two_pass_job(), 1'b1);
      wait (frame_start);
      @(negedge clk);
      #1;
      abort_in(start_cycle + pass_cycles + offset);
      repeat (60) @(negedge clk);
      check(!model_active && !model_aborting && !model_second_due, $sformatf(
            "abort at first-run end %0d settles", offset));
      check(exp_results.size() == 1 && aborted_results == aborted_before + 1 &&
            aborts_done == done_before + 1, $sformatf(
            "abort at first-run end %0d: %0d entries, %0d aborted, %0d aborts done", offset,
            exp_results.size(), aborted_results - aborted_before, aborts_done - done_before));
      rd(h("JR_REG_IRQ_STATUS"), d, err);
      check((d & h("JR_IRQ_ABORT_DONE")) != 0, $sformatf(
            "abort at first-run end %0d sets ABORT_DONE", offset));
      rd(h("JR_REG_STATUS"), d, err);
      check(d == (1 << h("JR_STATUS_RESULTS_SHIFT")), $sformatf(
            "abort at first-run end %0d leaves the block idle with one entry", offset));
      while (exp_results.size() > 0) pop_and_check();
      // The next job runs both passes
      push_job(two_pass_job(), 1'b1);
      wait_idle(1000);
      check(exp_results.size() == 1, $sformatf("job after abort at %0d ends", offset));
      while (exp_results.size() > 0) pop_and_check();
    end
    busy_min = 2;
    busy_max = 30;
  endtask

  // RING_SPACE against a reference that compares the free space and RING_THRESH as all of
  // RING_SIZE, RING_WPTR, RING_RPTR and RING_THRESH stood in one cycle, and sets the bit
  // three cycles later. A write takes effect at the end of its access phase.
  int unsigned ref_size = 0;
  int unsigned ref_rptr = 0;
  int unsigned ref_thresh = 0;
  bit ref_above = 1'b0;
  bit ref_armed = 1'b0;
  longint ref_event = -1;
  longint irq_rise = -1;
  bit irq_before = 1'b0;

  function automatic int unsigned ref_free(input int unsigned size, input int unsigned wptr,
                                           input int unsigned rptr);
    longint used = (longint'(wptr) - longint'(rptr) + longint'(size)) % longint'(size);
    return size - int'(used);
  endfunction

  always @(posedge clk) begin
    bit above;
    if (ref_size != 0) begin
      above = ref_free(ref_size, ring_wptr, ref_rptr) >= ref_thresh;
      if (ref_armed && above && !ref_above && ref_event < 0) ref_event = cycle;
      ref_above = above;
    end
    if (ref_armed && irq && !irq_before && irq_rise < 0) irq_rise = cycle;
    irq_before = irq;
    if (rst_n && block_rst_n && psel && penable && pwrite && pready && !pslverr) begin
      if (paddr == APB_ADDR_W'(h("JR_REG_RING_SIZE"))) ref_size = pwdata;
      if (paddr == APB_ADDR_W'(h("JR_REG_RING_RPTR"))) ref_rptr = pwdata;
      if (paddr == APB_ADDR_W'(h("JR_REG_RING_THRESH"))) ref_thresh = pwdata;
    end
  end

  typedef enum int {
    RING_WRITE_RPTR,
    RING_WRITE_THRESH,
    RING_WRITE_SIZE,
    RING_MOVE_WPTR
  } ring_step_e;

  typedef struct {
    ring_step_e step;
    int unsigned value;
  } ring_write_t;

  task automatic ring_case(input int unsigned size, input int unsigned wptr,
                           input int unsigned rptr, input int unsigned thresh,
                           input ring_write_t writes[$], input string name);
    logic [31:0] d;
    logic err;
    ref_armed = 1'b0;
    @(negedge clk);
    ring_wptr = wptr;
    wr_ok(h("JR_REG_RING_SIZE"), size);
    wr_ok(h("JR_REG_RING_RPTR"), rptr);
    wr_ok(h("JR_REG_RING_THRESH"), thresh);
    repeat (8) @(negedge clk);
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    repeat (2) @(negedge clk);
    ref_event = -1;
    irq_rise  = -1;
    ref_armed = 1'b1;
    foreach (writes[i]) begin
      case (writes[i].step)
        RING_WRITE_RPTR:   wr_ok(h("JR_REG_RING_RPTR"), writes[i].value);
        RING_WRITE_THRESH: wr_ok(h("JR_REG_RING_THRESH"), writes[i].value);
        RING_WRITE_SIZE:   wr_ok(h("JR_REG_RING_SIZE"), writes[i].value);
        default: begin
          // Same spacing as the writes, with the pointer moving in the access cycle
          @(negedge clk);
          @(negedge clk);
          ring_wptr = writes[i].value;
          @(posedge clk);
          #1;
        end
      endcase
    end
    repeat (10) @(negedge clk);
    ref_armed = 1'b0;
    rd(h("JR_REG_IRQ_STATUS"), d, err);
    check(((d & h("JR_IRQ_RING_SPACE")) != 0) == (ref_event >= 0), $sformatf(
          "%s: RING_SPACE %0d, reference %0d", name, (d & h("JR_IRQ_RING_SPACE")) != 0,
          ref_event >= 0));
    if (ref_event >= 0) begin
      check(irq_rise == ref_event + 3, $sformatf(
            "%s: interrupt in cycle %0d, reference edge in cycle %0d", name, irq_rise, ref_event));
    end
  endtask

  task automatic test_ring_lag();
    ring_write_t writes[$];
    ring_step_e order[3];
    wr_ok(h("JR_REG_IRQ_ENABLE"), h("JR_IRQ_RING_SPACE"));
    // Raise of the threshold behind a pointer write that frees space
    writes = '{'{RING_WRITE_RPTR, 2000}, '{RING_WRITE_THRESH, 3000}};
    ring_case(4096, 0, 500, 1000, writes, "pointer frees space, then a raise");
    // Lowered threshold behind a pointer write that takes space
    writes = '{'{RING_WRITE_RPTR, 500}, '{RING_WRITE_THRESH, 400}};
    ring_case(4096, 0, 2000, 1000, writes, "pointer takes space, then a lower threshold");
    // The block's own write pointer takes space before software lowers the threshold
    writes = '{'{RING_MOVE_WPTR, 3596}, '{RING_WRITE_THRESH, 400}};
    ring_case(4096, 0, 0, 1000, writes, "write pointer takes space, then a lower threshold");
    // Every order of the three writes, and every pair, on random values
    for (int trial = 0; trial < 240; trial++) begin
      int unsigned sizes[2];
      int unsigned low;
      int count = 2 + (trial % 2);
      sizes[0] = rnd(64, 4096);
      sizes[1] = rnd(64, 4096);
      low = (sizes[0] < sizes[1]) ? sizes[0] : sizes[1];
      case ((trial / 2) % 6)
        0: order = '{RING_WRITE_RPTR, RING_WRITE_THRESH, RING_WRITE_SIZE};
        1: order = '{RING_WRITE_RPTR, RING_WRITE_SIZE, RING_WRITE_THRESH};
        2: order = '{RING_WRITE_THRESH, RING_WRITE_RPTR, RING_WRITE_SIZE};
        3: order = '{RING_WRITE_THRESH, RING_WRITE_SIZE, RING_WRITE_RPTR};
        4: order = '{RING_WRITE_SIZE, RING_WRITE_RPTR, RING_WRITE_THRESH};
        default: order = '{RING_WRITE_SIZE, RING_WRITE_THRESH, RING_WRITE_RPTR};
      endcase
      writes.delete();
      for (int k = 0; k < count; k++) begin
        case (order[k])
          RING_WRITE_RPTR: writes.push_back('{RING_WRITE_RPTR, rnd(0, low - 1)});
          RING_WRITE_THRESH: writes.push_back('{RING_WRITE_THRESH, rnd(1, 4096)});
          default: writes.push_back('{RING_WRITE_SIZE, sizes[1]});
        endcase
      end
      ring_case(sizes[0], rnd(0, low - 1), rnd(0, low - 1), rnd(1, 4096), writes,
                $sformatf("ring trial %0d", trial));
    end
    @(negedge clk);
    ring_wptr = 0;
    wr_ok(h("JR_REG_RING_RPTR"), 0);
    wr_ok(h("JR_REG_RING_THRESH"), 0);
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1_0000);
    ref_size = 32'h1_0000;
    repeat (6) @(negedge clk);
    wr_ok(h("JR_REG_IRQ_STATUS"), 32'h1F);
    wr_ok(h("JR_REG_IRQ_ENABLE"), 0);
  endtask

  // APB around the end of reset: an access while i_rst_n is low completes with PSLVERR and
  // has no effect; an access phase in the first cycle after i_rst_n rises waits one cycle and
  // then completes normally; later accesses have no wait states.
  task automatic test_apb_reset();
    logic [31:0] d;
    logic err;
    wr_ok(h("JR_REG_IRQ_ENABLE"), 32'h3);
    @(negedge clk);
    rst_n = 1'b0;
    monitor_on = 1'b0;
    // In reset, first with the block's own reset not yet asserted
    wr(h("JR_REG_IRQ_ENABLE"), 32'h1C, err);
    check(err && apb_waits == 0, "write while i_rst_n is low gets PSLVERR");
    rd(h("JR_REG_ID"), d, err);
    check(err && apb_waits == 0, "read while i_rst_n is low gets PSLVERR");
    wr(h("JR_REG_RING_THRESH"), 32'h1230, err);
    check(err, "second write in reset gets PSLVERR");
    reset_model();
    // Setup phase in the last reset cycle, access phase in the first cycle after it
    waits_allowed = 1'b1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = APB_ADDR_W'(h("JR_REG_IRQ_ENABLE"));
    pwdata = 32'h15;
    pstrb = 4'hF;
    @(negedge clk);
    rst_n = 1'b1;
    penable = 1'b1;
    #1;
    check(!pready, "access phase in the first cycle after reset waits");
    @(negedge clk);
    #1;
    check(pready && !pslverr, "access completes in the second cycle after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    rd(h("JR_REG_IRQ_ENABLE"), d, err);
    check(!err && apb_waits == 0 && d == 32'h15, $sformatf(
          "write across the end of reset took effect: 0x%08x", d));
    rd_expect(h("JR_REG_RING_THRESH"), 0, "write in reset had no effect");
    // A read whose access phase is the first cycle after reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_W'(h("JR_REG_ID"));
    pstrb = 4'h0;
    @(negedge clk);
    rst_n = 1'b1;
    penable = 1'b1;
    #1;
    check(!pready, "read in the first cycle after reset waits");
    @(negedge clk);
    #1;
    check(pready && !pslverr && prdata == h("JR_ID_VALUE"),
          "read completes with the ID after one wait state");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    waits_allowed = 1'b0;
    rd_expect(h("JR_REG_IRQ_ENABLE"), 0, "IRQ_ENABLE reset");
    check_reset_values("after a reset across a read:");
    // A one-cycle reset with an interrupt up. The interrupt drops with i_rst_n and stays
    // low in the first cycle after it.
    monitor_on = 1'b1;
    wr_ok(h("JR_REG_IRQ_ENABLE"), h("JR_IRQ_ABORT_DONE"));
    do_abort();
    repeat (4) @(negedge clk);
    check(irq, "ABORT_DONE raises the interrupt");
    monitor_on = 1'b0;
    rst_n = 1'b0;
    #1;
    check(!irq, "interrupt low while i_rst_n is low");
    @(negedge clk);
    rst_n = 1'b1;
    reset_model();
    #1;
    check(!irq, "interrupt low in the first cycle after reset");
    // A push set up in the first cycle after it is refused for the reset staging set's size
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = APB_ADDR_W'(h("JR_REG_JOB_PUSH"));
    pwdata = 32'h1;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready && pslverr, "push of the reset staging set right after a one-cycle reset refused");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    rd_expect(h("JR_REG_JOB_REFUSE"), h("JR_REFUSE_SIZE") | h("JR_REFUSE_RING"),
              "reset staging set refused for SIZE and RING");
    rd_expect(h("JR_REG_STATUS"), 0, "no job queued after the refused push");
    monitor_on = 1'b1;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    build_table();
    repeat (4) @(negedge clk);
    release_reset_with_read();
    monitor_on = 1'b1;
    check_reset_values("after power-on reset:");
    test_access_types();
    wr_ok(h("JR_REG_RING_SIZE"), 32'h1_0000);
    test_unmapped();
    test_read_in_access();
    test_refusals();
    test_queue_and_results();
    test_interrupts();
    test_random_traffic(40);
    test_abort();
    test_abort_at_pass_end();
    test_ring_lag();
    test_reset_in_traffic();
    test_apb_reset();
    check(frames_started == frames_ended, "every started frame ended");
    check(coded_passes > 0, "two-pass jobs ran");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs failed");
    $finish;
  end
endmodule
