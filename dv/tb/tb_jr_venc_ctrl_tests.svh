// Job mix, APB read phases, pushes during an abort and resets under traffic

// Jobs of every kind back to back: the build's widest picture between small ones, both
// formats, QP 0 and 51, slices, QG depth 2, SAO and the full decision, with jobs always
// waiting in the queue
task automatic test_job_mix();
  job_t jobs[6];
  bit model_ok[6];
  result_t result;
  bit p010 = BIT_DEPTH == 10;

  jobs[0] = placed_job("mix-extreme", "extreme", 72, 40, 1'b0, 0);
  jobs[0].qp = 0;
  jobs[0].sign_hiding = 1'b1;
  jobs[1] = placed_job("mix-widest", "stripes", MAX_PIC_WIDTH, 16, p010, 1);
  jobs[2] = placed_job("mix-qp51", "noise", 64, 64, p010, 2);
  jobs[2].qp = 51;
  jobs[3] = placed_job("mix-slices", "testsrc2", 416, 56, 1'b0, 3);
  jobs[3].slice_ctus = 3;
  jobs[3].qp = 22;
  jobs[4] = placed_job("mix-decision", "mandelbrot", 64, 200, p010, 4);
  jobs[4].rough_only = 1'b0;
  jobs[4].qg_depth = 2;
  jobs[4].qp = 27;
  jobs[5] = placed_job("mix-sao", "testsrc2", 100, 58, p010, 5);
  jobs[5].sao_luma = 1'b1;
  jobs[5].sao_chroma = 1'b1;

  basic_setup();
  for (int i = 0; i < 4; i++) prepare_job(jobs[i], model_ok[i]);
  for (int i = 0; i < 4; i++) push_job(jobs[i]);
  expect_status(jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_QUEUE_MASK"), jr_tb_reg(
                "JR_STATUS_BUSY") | (3 << jr_tb_reg("JR_STATUS_QUEUE_SHIFT")),
                "one running and three queued");

  // Jobs 4 and 5 reuse the model slots of jobs 0 and 1, so each is prepared and pushed once
  // its slot's frame has been checked, while the frames before it still run
  for (int i = 0; i < 6; i++) begin
    wait_result(result);
    check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == i % 4,
          $sformatf("%s: result %0d carries tag %0d", jobs[i].name, i, i % 4));
    check_frame(jobs[i], result, model_ok[i]);
    if (i < 2) begin
      prepare_job(jobs[i+4], model_ok[i+4]);
      push_job(jobs[i+4]);
    end
  end
  expect_status(jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_QUEUE_MASK") | jr_tb_reg(
                "JR_STATUS_RESULTS_MASK"), 0, "idle and empty after the mix");
  for (int i = 2; i < 6; i++) check_recon_kept(jobs[i], "after the mix");
endtask

// APB read phases

// Back-to-back reads of IRQ_STATUS, each setup phase right after the previous access phase
task automatic poll_irq_status(int reads);
  logic [31:0] value;
  logic error;
  host.lock();
  host.transfer(1'b0, 12'(REG_IRQ_STATUS), '0, '0, value, error);
  for (int i = 1; i < reads; i++)
    host.transfer(1'b0, 12'(REG_IRQ_STATUS), '0, '0, value, error, 1'b1);
  host.unlock();
endtask

// Read data must be the register as it stands in the access phase. The APB interface checks
// every IRQ_STATUS read against o_irq, and here the interrupts rise while IRQ_STATUS is
// polled back to back, so that some reads see the status change between setup and access.
task automatic test_apb_phase();
  job_t job = placed_job("apb-phase", "testsrc2", 64, 64, 1'b0, 0);
  bit job_ok;
  result_t result;
  logic [31:0] all = IRQ_FRAME_DONE | IRQ_QUEUE_SPACE | IRQ_RING_SPACE | IRQ_ERROR |
      IRQ_ABORT_DONE;
  logic [31:0] status;
  int phase_reads;
  longint start;

  basic_setup();
  wr(REG_IRQ_ENABLE, all);

  // ABORT_DONE of an idle abort, with the polling shifted by one cycle at a time
  for (int offset = 0; offset < 4; offset++) begin
    wr(REG_IRQ_STATUS, all);
    wait_cycles(2);
    check(irq == 1'b0, $sformatf("abort %0d: o_irq low before the abort", offset));
    wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
    wait_cycles(offset);
    poll_irq_status(24);
    wait_cycles(2);
    check(irq == 1'b1, $sformatf("abort %0d: ABORT_DONE raised o_irq", offset));
  end
  phase_reads = u_apb.irq_phase_reads;
  $display("  %0d of %0d IRQ_STATUS reads saw o_irq change between setup and access",
           phase_reads, u_apb.irq_reads);
  check(phase_reads > 0, "an IRQ_STATUS read saw o_irq rise between its setup and access phases"
        );
  wr(REG_IRQ_STATUS, all);

  // QUEUE_SPACE at frame start and FRAME_DONE at the end, polled through the whole frame
  prepare_job(job, job_ok);
  push_job(job);
  poll_irq_status(24);
  wait_cycles(2);
  check(irq == 1'b1, "QUEUE_SPACE raised o_irq once the job started");

  // The clear reaches o_irq after the edge that ends its access phase
  wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
  wait_cycles(2);
  check(irq == 1'b0, "o_irq low once QUEUE_SPACE is cleared");
  start = cycle;
  while (!irq && cycle - start < 400_000) poll_irq_status(64);
  wait_cycles(2);
  check(irq == 1'b1, "FRAME_DONE raised o_irq while IRQ_STATUS was polled");
  $display("  %0d of %0d IRQ_STATUS reads saw o_irq change between setup and access",
           u_apb.irq_phase_reads, u_apb.irq_reads);
  check(u_apb.irq_read_errors == 0, $sformatf(
        "%0d IRQ_STATUS reads disagree with o_irq in their access phase", u_apb.irq_read_errors));
  wait_result(result);
  check_frame(job, result, job_ok);
endtask

// An abort while a write burst has beats left and the memory is slow. With +case=push a
// staged job is pushed while the abort runs, and it must be kept, start after the abort and
// write its stream after the aborted frame's bytes. The job queued before the abort is
// dropped and takes no tag.
task automatic test_abort_push(string name);
  job_t aborted = placed_job("aborted", "mandelbrot", 200, 120, 1'b0, 1);
  job_t dropped = placed_job("dropped", "noise", 64, 64, 1'b0, 2);
  job_t kept = placed_job("kept", "testsrc2", 64, 64, 1'b0, 3);
  bit aborted_ok, dropped_ok, kept_ok;
  logic [31:0] status;
  logic [31:0] pending;
  logic [31:0] wptr_before;
  logic [31:0] unused;
  logic abort_error, push_error, status_error;
  result_t head;
  result_t result;
  longint start;
  longint unsigned aborted_start;
  int unsigned written;
  int unsigned written_before;
  int coded;
  bit push = name == "push";

  basic_setup();
  prepare_job(aborted, aborted_ok);
  prepare_job(dropped, dropped_ok);
  prepare_job(kept, kept_ok);
  aborted_start = stream_search;
  push_job(aborted);
  push_job(dropped);
  start = cycle;
  coded = u_mon.feedbacks;
  while (u_mon.feedbacks < coded + 3 && cycle - start < 400_000) wait_cycles(20);
  check(u_mon.feedbacks >= coded + 3, "the coder finished three CTUs of the aborted frame");
  program_job(kept);
  rd(REG_RING_WPTR, wptr_before);

  // The abort goes out while a write burst still has beats to send and the memory takes
  // one beat in twenty, so that the push and the status read come before it completes
  reader_on = 1'b0;
  u_mem.ready_percent = 5;
  start = cycle;
  do @(posedge clk);
  while (!(wvalid && w_burst_ids.size() > 0 && !host.busy) && cycle - start < 100_000);
  host.lock();
  host.transfer(1'b1, 12'(REG_CTRL), jr_tb_reg("JR_CTRL_ABORT"), 4'hF, unused, abort_error, 1'b1);
  push_error = 1'b0;
  if (push) host.transfer(1'b1, 12'(REG_JOB_PUSH), 1, 4'hF, unused, push_error, 1'b1);
  host.transfer(1'b0, 12'(REG_STATUS), '0, '0, status, status_error, 1'b1);
  host.unlock();
  u_mem.ready_percent = 70;
  check(!abort_error && !push_error && !status_error, $sformatf(
        "abort, push and status read answered without PSLVERR (%0d %0d %0d)", abort_error,
        push_error, status_error));
  check((status & jr_tb_reg("JR_STATUS_ABORTING")) != 0 && reg_field(
        status, "JR_STATUS_QUEUE_MASK", "JR_STATUS_QUEUE_SHIFT") == int'(push), $sformatf(
        "ABORTING set with %0d jobs queued (STATUS %h)", int'(push), status));

  start = cycle;
  do begin
    wait_cycles(16);
    rd(REG_IRQ_STATUS, pending);
  end while ((pending & IRQ_ABORT_DONE) == 0 && cycle - start < 200_000);
  check((pending & IRQ_ABORT_DONE) != 0, "ABORT_DONE raised");
  if ((pending & IRQ_ABORT_DONE) == 0)
    $display(
        "  AXI after the abort: %0d writes and %0d reads open, %0d W bursts queued (front ID %0d, beat %0d), valid aw %0d w %0d ar %0d, ready aw %0d w %0d",
        axi_writes_open, axi_reads_open, w_burst_ids.size(),
        w_burst_ids.size() > 0 ? w_burst_ids[0] : -1, w_beat, awvalid, wvalid, arvalid, awready,
        wready);
  check((pending & IRQ_QUEUE_SPACE) != 0, $sformatf(
        "QUEUE_SPACE set by the dropped job (IRQ_STATUS %h)", pending));
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE | IRQ_QUEUE_SPACE);

  // The aborted frame's entry comes first
  wait_results(1, 10_000, "aborted frame");
  read_head(head);
  wr(REG_RESULT_POP, 0);
  reader_on = 1'b1;
  check((head.flags & (RESULT_VALID | RESULT_ABORTED)) == (RESULT_VALID | RESULT_ABORTED),
        $sformatf("aborted frame's result flags %h have VALID and ABORTED", head.flags));
  check(reg_field(head.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == 0, $sformatf(
        "aborted frame carries tag 0 (flags %h)", head.flags));
  check(head.offset == 32'((aborted_start - ring_origin) % ring_size), $sformatf(
        "RESULT_OFFSET %h, expected the aborted frame's first byte at %h", head.offset,
        (aborted_start - ring_origin) % ring_size));

  // Without the push, the block must stay idle, and the staged job runs once pushed now
  if (!push) begin
    wait_cycles(200);
    expect_status(jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_ABORTING") | jr_tb_reg(
                  "JR_STATUS_QUEUE_MASK") | jr_tb_reg("JR_STATUS_RESULTS_MASK"), 0,
                  "idle and empty after the abort");
    wr(REG_JOB_PUSH, 1);
  end

  // The kept job starts where the aborted frame's writes ended, never before a byte that
  // RING_WPTR had already passed
  wait_result(result);
  check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == 1, $sformatf(
        "kept job carries tag 1, since the dropped job never started (flags %h)", result.flags));
  written = (result.offset + ring_size - head.offset) % ring_size;
  written_before = (wptr_before + ring_size - head.offset) % ring_size;
  check(written >= written_before && written > 0, $sformatf(
        "kept job starts %0d bytes after the aborted frame's start, RING_WPTR was %0d bytes past it before the abort",
        written, written_before));
  start = cycle;
  while (jr_tb_stream_size() < aborted_start + written && cycle - start < 100_000)
    wait_cycles(100);
  if (aborted_ok)
    check(jr_tb_model_stream_check(aborted.slot, aborted_start, written, 0) == 0, $sformatf(
          "the aborted frame's %0d bytes equal the start of the model's stream", written));
  stream_search = aborted_start + written;
  check_frame(kept, result, kept_ok);
  expect_status(jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_ABORTING") | jr_tb_reg(
                "JR_STATUS_QUEUE_MASK") | jr_tb_reg("JR_STATUS_RESULTS_MASK"), 0,
                "idle and empty after the kept job");
endtask

// Resets under traffic

// Holds reset for the given cycles with the bus kept by the test, so that no transfer spans
// it, then starts one transfer in the first cycle after reset. Every unit clock must run in
// each reset cycle, and no AXI request or interrupt may be up in the first cycle after it.
task automatic reset_and_access(int cycles, bit block_only, bit write, int unsigned addr,
                                logic [31:0] data, output logic [31:0] rdata,
                                output logic error);
  int gated = 0;
  reader_on = 1'b0;
  host.lock();
  @(posedge clk);
  rst_n <= 1'b0;
  if (!block_only) mem_rst_n <= 1'b0;
  repeat (cycles) begin
    @(posedge clk);
    if (u_dut.unit_clk_en != '1) gated++;
  end
  rst_n <= 1'b1;
  mem_rst_n <= 1'b1;
  fork
    begin
      @(posedge clk);
      check(!awvalid && !wvalid && !arvalid && !irq, $sformatf(
            "%0d-cycle reset: no AXI request and no interrupt in the first cycle after it (aw %0d w %0d ar %0d irq %0d)",
            cycles, awvalid, wvalid, arvalid, irq));
    end
  join_none
  host.transfer(write, 12'(addr), data, 4'hF, rdata, error, 1'b1);
  host.unlock();
  check(gated == 0, $sformatf("%0d-cycle reset: every unit clock enabled in each reset cycle (%0d cycles with one gated)",
                              cycles, gated));
  ring_rptr = 0;
  stream_search = jr_tb_stream_size();
endtask

// A frame after a reset: it must carry tag 0 and pass every frame check
task automatic frame_after_reset(job_t job, string what);
  bit model_ok;
  result_t result;
  basic_setup();
  job.name = what;
  prepare_job(job, model_ok);
  push_job(job);
  wait_result(result);
  check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == 0, $sformatf(
        "%s: the first frame after reset carries tag 0 (flags %h)", what, result.flags));
  check_frame(job, result, model_ok);
endtask

task automatic test_reset_traffic();
  job_t short_job = placed_job("reset-small", "testsrc2", 64, 64, 1'b0, 0);
  job_t long_job = placed_job("reset-large", "mandelbrot", 200, 120, 1'b0, 1);
  bit short_ok, long_ok;
  logic [31:0] value;
  logic error;
  longint start;
  int coded;

  // One cycle of reset with a result waiting, a frame running and three jobs queued. The
  // first transfer reads STATUS.
  basic_setup();
  prepare_job(short_job, short_ok);
  prepare_job(long_job, long_ok);
  push_job(short_job);
  for (int i = 0; i < 4; i++) push_job(long_job);
  wait_results(1, 200_000, "first frame before the reset");
  start = cycle;
  coded = u_mon.feedbacks;
  while (u_mon.feedbacks < coded + 2 && cycle - start < 300_000) wait_cycles(20);
  check(u_mon.feedbacks >= coded + 2, "the second frame coded two CTUs before the reset");
  expect_status(jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_QUEUE_MASK") | jr_tb_reg(
                "JR_STATUS_RESULTS_MASK"), jr_tb_reg("JR_STATUS_BUSY") | (3 << jr_tb_reg(
                "JR_STATUS_QUEUE_SHIFT")) | (1 << jr_tb_reg("JR_STATUS_RESULTS_SHIFT")),
                "one result, one frame running and three queued before the reset");
  reset_and_access(1, 1'b0, 1'b0, REG_STATUS, 0, value, error);
  check(!error && value == 0, $sformatf(
        "STATUS read in the first cycle after a one-cycle reset: %h, PSLVERR %0d", value, error));
  check_reset_values("after a one-cycle reset in mid-traffic");
  frame_after_reset(short_job, "after-one-cycle-reset");

  // Reset while a stream write burst has beats left, with a push as the first transfer. The
  // staging set and RING_SIZE are back at their reset values, so the push is refused for SIZE
  // and RING.
  prepare_job(long_job, long_ok);
  push_job(long_job);
  u_mem.ready_percent = 10;
  start = cycle;
  do @(posedge clk);
  while (!(wvalid && w_beat > 0 && w_burst_ids.size() > 0 && w_burst_ids[0] == 2) &&
         cycle - start < 400_000);
  check(stream_burst_open(), "a stream write burst had beats left when reset came");
  reset_and_access(3, 1'b0, 1'b1, REG_JOB_PUSH, 1, value, error);
  u_mem.ready_percent = 70;
  check(error === 1'b1, $sformatf("push in the first cycle after reset: PSLVERR %0d", error));
  expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_SIZE") | jr_tb_reg("JR_REFUSE_RING"),
             "JOB_REFUSE of the reset staging set pushed in the first cycle after reset");
  expect_reg(REG_STATUS, 0, "STATUS after the refused push");
  expect_reg(REG_RING_WPTR, 0, "RING_WPTR after a reset in a stream burst");
  frame_after_reset(short_job, "after-burst-reset");

  // The block alone, idle with two results waiting and nothing outstanding on AXI. The
  // first transfer writes IRQ_ENABLE.
  push_job(short_job);
  push_job(short_job);
  wait_results(2, 300_000, "two frames before the block reset");
  wait_cycles(200);
  check(axi_writes_open == 0 && axi_reads_open == 0, "nothing outstanding before the block reset");
  reset_and_access(2, 1'b1, 1'b1, REG_IRQ_ENABLE, IRQ_ABORT_DONE, value, error);
  check(!error, "IRQ_ENABLE write in the first cycle after a block reset: no PSLVERR");
  expect_reg(REG_IRQ_ENABLE, IRQ_ABORT_DONE, "IRQ_ENABLE written in the first cycle");
  expect_reg(REG_RESULT_FLAGS, 0, "result FIFO emptied by the block reset");
  expect_reg(REG_STATUS, 0, "STATUS after the block reset");
  wr(REG_IRQ_ENABLE, 0);
  frame_after_reset(short_job, "after-block-reset");
endtask
