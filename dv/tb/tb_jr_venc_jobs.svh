// Job queue, abort, interrupt and unit-enable tests of tb_jr_venc

// Job placement
function automatic job_t placed_job(string name, string source, int width, int height, bit p010,
                                    int place);
  job_t job = default_job(name, source, width, height, p010 && BIT_DEPTH == 10);
  job.slot = place % 4;
  job.src_luma = 32'h1000_0000 + 32'(place) * 32'h0100_0000;
  job.src_chroma = job.src_luma + 32'h0080_0000;
  job.rec_luma = 32'h2000_0000 + 32'(place) * 32'h0100_0000;
  job.rec_chroma = job.rec_luma + 32'h0080_0000;
  job.deblock_disable = 1'b0;
  return job;
endfunction

function automatic int reg_field(logic [31:0] value, string mask, string shift);
  return int'((value & jr_tb_reg(mask)) >> jr_tb_reg(shift));
endfunction

task automatic read_head(output result_t result);
  rd(REG_RESULT_FLAGS, result.flags);
  rd(REG_RESULT_BYTES, result.bytes);
  rd(REG_RESULT_QP_SUM, result.qp_sum);
  rd(REG_RESULT_OFFSET, result.offset);
endtask

task automatic wait_results(int count, longint limit, string what);
  logic [31:0] status;
  longint start = cycle;
  do begin
    wait_cycles(100);
    rd(REG_STATUS, status);
  end while (reg_field(
      status, "JR_STATUS_RESULTS_MASK", "JR_STATUS_RESULTS_SHIFT"
  ) < count && cycle - start < limit);
  check(reg_field(status, "JR_STATUS_RESULTS_MASK", "JR_STATUS_RESULTS_SHIFT") >= count, $sformatf(
        "%s: %0d result entries within %0d cycles (STATUS %h)", what, count, limit, status));
endtask

task automatic expect_status(logic [31:0] mask, logic [31:0] expected, string what);
  logic [31:0] status;
  rd(REG_STATUS, status);
  check((status & mask) == expected, $sformatf(
        "%s: STATUS %h, expected %h under mask %h", what, status, expected, mask));
endtask

task automatic check_recon_kept(job_t job, string what);
  int row = job.width * (job.p010 ? 2 : 1);
  check(
      jr_tb_model_recon_check(
      job.slot, job.width, job.height, int'(job.p010), job.rec_luma, job.rec_chroma, job.rec_stride
      ) == 0, $sformatf("%s: recon of %s still equals the model's", what, job.name));
  check(jr_tb_guard_check(job.rec_luma, job.rec_stride, row, job.height, 'hA5
        ) == 0 && jr_tb_guard_check(job.rec_chroma, job.rec_stride, row, job.height / 2, 'hA5) == 0,
        $sformatf("%s: guard bytes around the recon of %s untouched", what, job.name));
endtask

// Queue of four behind a running frame, a refused fifth push, results in order
task automatic test_job_queue();
  job_t jobs[5];
  bit model_ok[5];
  result_t result;
  logic [31:0] queue_mask = jr_tb_reg("JR_STATUS_QUEUE_MASK");
  logic [31:0] busy = jr_tb_reg("JR_STATUS_BUSY");
  logic [31:0] results_mask = jr_tb_reg("JR_STATUS_RESULTS_MASK");
  int queue_shift = jr_tb_reg("JR_STATUS_QUEUE_SHIFT");
  int results_shift = jr_tb_reg("JR_STATUS_RESULTS_SHIFT");

  jobs[0] = placed_job("queue-0", "testsrc2", 64, 64, 1'b1, 0);
  jobs[1] = placed_job("queue-1", "mandelbrot", 200, 120, 1'b0, 1);
  jobs[2] = placed_job("queue-2", "noise", 100, 58, 1'b1, 2);
  jobs[3] = placed_job("queue-3", "testsrc2", 64, 200, 1'b0, 3);
  jobs[3].slice_ctus = 2;
  jobs[3].qp = 27;

  // The fifth job codes the first one's picture again into its own recon, so the two share
  // a model slot
  jobs[4] = jobs[0];
  jobs[4].name = "queue-4";
  jobs[4].rec_luma = 32'h2400_0000;
  jobs[4].rec_chroma = 32'h2480_0000;

  basic_setup();
  for (int i = 0; i < 5; i++) prepare_job(jobs[i], model_ok[i]);

  push_job(jobs[0]);
  expect_status(busy, busy, "first job started");
  for (int i = 1; i < 5; i++) push_job(jobs[i]);
  expect_status(busy | queue_mask, busy | (4 << queue_shift), "one running and four queued");

  push_job(jobs[4], 1'b1);
  expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_FULL"),
             "JOB_REFUSE after a push into a full queue");
  expect_status(queue_mask, 4 << queue_shift, "queue unchanged by the refused push");

  // Four results fill the FIFO, and the fifth job waits for room
  wait_results(4, 800_000, "four frames");
  wait_cycles(2000);
  expect_status(busy | queue_mask | results_mask, (1 << queue_shift) | (4 << results_shift),
                "result FIFO full, fifth job held in the queue");

  for (int i = 0; i < 4; i++) begin
    read_head(result);
    check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == i, $sformatf(
          "%s: result %0d carries tag %0d", jobs[i].name, i, i));
    check_frame(jobs[i], result, model_ok[i]);
    wr(REG_RESULT_POP, 0);
  end
  wait_result(result);
  check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == 0,
        "the fifth frame carries tag 0 again");
  check_frame(jobs[4], result, model_ok[4]);
  expect_status(busy | queue_mask | results_mask, 0, "idle and empty after five frames");

  for (int i = 0; i < 4; i++) check_recon_kept(jobs[i], "after five frames");
endtask

// Abort and its after-effects

task automatic wait_abort(string what, output logic [31:0] pending);
  logic [31:0] status;
  longint start = cycle;
  longint addresses;
  do begin
    wait_cycles(16);
    rd(REG_IRQ_STATUS, pending);
  end while ((pending & IRQ_ABORT_DONE) == 0 && cycle - start < 200_000);
  check((pending & IRQ_ABORT_DONE) != 0, {what, ": ABORT_DONE raised"});
  check(axi_writes_open == 0 && axi_reads_open == 0, $sformatf(
        "%s: nothing outstanding on AXI after ABORT_DONE (%0d writes, %0d reads)",
        what,
        axi_writes_open,
        axi_reads_open
        ));
  rd(REG_STATUS, status);
  check((status & (jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_ABORTING") | jr_tb_reg(
        "JR_STATUS_QUEUE_MASK"))) == 0, $sformatf(
        "%s: idle after the abort (STATUS %h)", what, status));
  addresses = axi_addresses;
  wait_cycles(300);
  check(axi_addresses == addresses, $sformatf("%s: no AXI request after the abort completed", what
        ));
endtask

// Checks the result rules of an abort, drops the incomplete picture from the ring and
// codes one more job, whose stream must decode
task automatic finish_abort(string what, job_t aborted, bit frame_ran, bit queue_dropped,
                            job_t follow);
  logic [31:0] pending;
  logic [31:0] status;
  logic [31:0] wptr;
  result_t result;
  int ctus = ((aborted.width + 63) / 64) * ((aborted.height + 63) / 64);

  wait_abort(what, pending);
  check(((pending & IRQ_QUEUE_SPACE) != 0) == queue_dropped, $sformatf(
        "%s: QUEUE_SPACE %0s by the abort (IRQ_STATUS %h)",
        what,
        queue_dropped ? "set" : "not set",
        pending
        ));
  rd(REG_STATUS, status);
  if (frame_ran) begin
    check(reg_field(status, "JR_STATUS_RESULTS_MASK", "JR_STATUS_RESULTS_SHIFT") == 1, $sformatf(
          "%s: one result entry (STATUS %h)", what, status));
    read_head(result);
    check((result.flags & (RESULT_VALID | RESULT_ABORTED)) == (RESULT_VALID | RESULT_ABORTED),
          $sformatf("%s: result flags %h have VALID and ABORTED", what, result.flags));
    check(reg_field(result.flags, "JR_RESULT_CTUS_MASK", "JR_RESULT_CTUS_SHIFT") == ctus, $sformatf(
          "%s: result CTU count %0d, expected %0d",
          what,
          reg_field(
              result.flags, "JR_RESULT_CTUS_MASK", "JR_RESULT_CTUS_SHIFT"
          ),
          ctus
          ));
    check(result.offset == 32'((stream_search - ring_origin) % ring_size), $sformatf(
          "%s: RESULT_OFFSET %h, expected the aborted frame's first byte at %h",
          what,
          result.offset,
          (stream_search - ring_origin) % ring_size
          ));
    wr(REG_RESULT_POP, 0);
  end else begin
    check(reg_field(status, "JR_STATUS_RESULTS_MASK", "JR_STATUS_RESULTS_SHIFT") == 0, $sformatf(
          "%s: no result entry (STATUS %h)", what, status));
  end

  // RING_WPTR must not move once the abort has completed
  ring_drain();
  rd(REG_RING_WPTR, wptr);
  check(wptr == ring_rptr, $sformatf("%s: ring drained to RING_WPTR %h", what, wptr));
  wait_cycles(200);
  expect_reg(REG_RING_WPTR, wptr, {what, ": RING_WPTR still after the abort"});
  stream_search = jr_tb_stream_size();
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE | IRQ_QUEUE_SPACE | IRQ_FRAME_DONE | IRQ_RING_SPACE);

  follow.name = {what, "-next"};
  run_frame(follow);
endtask

task automatic test_abort_states();
  job_t follow = placed_job("next", "testsrc2", 64, 64, 1'b0, 3);
  job_t long_job = placed_job("long", "mandelbrot", 200, 120, 1'b0, 1);
  job_t burst_job = placed_job("burst", "noise", 200, 120, 1'b0, 2);
  job_t queued = placed_job("queued", "testsrc2", 64, 64, 1'b0, 0);
  bit model_ok;
  longint start;
  logic [31:0] value;
  logic error;
  logic [31:0] unused;
  bit hit;
  int handovers;
  int coded;

  burst_job.qp = 22;
  wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
  ring_setup(32'h4000_0000, 4096);
  reader_max_delay = 300;
  reader_chunk = 512;
  reader_on = 1'b1;

  // Idle
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  finish_abort("abort-idle", follow, 1'b0, 1'b0, follow);

  // Prefetch: the first source read is out and no CTU has reached the rough decision
  prepare_job(long_job, model_ok);
  handovers = u_mon.handovers[0];
  push_job(long_job);
  start = cycle;
  while (!(arvalid && arready) && cycle - start < 10_000) @(posedge clk);
  check(u_mon.handovers[0] == handovers, "abort-prefetch: no CTU handed to the rough decision yet");
  wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  finish_abort("abort-prefetch", long_job, 1'b1, 1'b0, follow);

  // Mid-frame with four jobs queued behind it
  prepare_job(long_job, model_ok);
  prepare_job(queued, model_ok);
  push_job(long_job);
  for (int i = 0; i < 4; i++) push_job(queued);
  expect_status(jr_tb_reg("JR_STATUS_QUEUE_MASK"), 4 << jr_tb_reg("JR_STATUS_QUEUE_SHIFT"),
                "abort-full-queue: four queued");
  wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
  start = cycle;
  coded = u_mon.feedbacks;
  while (u_mon.feedbacks < coded + 3 && cycle - start < 400_000) wait_cycles(20);
  check(u_mon.feedbacks >= coded + 3, "abort-full-queue: the coder finished three CTUs");
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  finish_abort("abort-full-queue", long_job, 1'b1, 1'b1, follow);

  // Staged unit enables cleared while the frame runs, abort while only fetch and the rough
  // decision have work and the later units sit with their clocks gated
  push_job(long_job);
  wait_cycles(4);
  wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
  wr(REG_JOB_UNIT_EN, jr_tb_reg("JR_UNIT_EN_ALL") & ~32'h7F0);
  start = cycle;
  while (!(u_dut.fetch_desc_valid && u_dut.fetch_desc_ready) && cycle - start < 50_000)
    @(posedge clk);
  wait_cycles(200);
  check(!u_dut.rmd_desc_valid, "abort-gated: no CTU has left the rough decision yet");
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  wait_cycles(400);
  wr(REG_JOB_PUSH, 1, 1'b1);
  expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_UNIT_EN"),
             "abort-gated: push with units disabled refused");
  finish_abort("abort-gated", long_job, 1'b1, 1'b0, follow);

  // Stream write burst: the abort lands while a burst of ID 2 has beats left to send. The
  // memory takes W beats slowly meanwhile, because at its usual pace a short burst ends
  // before the access phase. The access starts at the edge that sees the trigger, so it is
  // taken only when the ring reader leaves the bus free.
  hit = 1'b0;
  for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
    prepare_job(burst_job, model_ok);
    push_job(burst_job);
    wait_cycles(4);
    wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
    u_mem.ready_percent = 10;
    start = cycle;
    do
    @(posedge clk);
    while (!(wvalid && wready && !wlast && w_burst_ids.size() > 0 && w_burst_ids[0] == 2 &&
             !host.busy) && cycle - start < 200_000);
    host.lock();
    abort_seen = 1'b0;
    host.transfer(1'b1, 12'(REG_CTRL), jr_tb_reg("JR_CTRL_ABORT"), 4'hF, unused, error, 1'b1);
    host.unlock();
    u_mem.ready_percent = 70;

    // The flags are set at the access edge, which this task may pass before they are
    wait_cycles(1);
    hit = abort_seen && abort_in_stream_burst;
    if (!hit)
      $display(
          "  abort-burst-%0d: missed, %0d W bursts queued, front ID %0d, beat %0d",
          attempt,
          w_burst_ids.size(),
          w_burst_ids.size() > 0 ? w_burst_ids[0] : -1,
          w_beat
      );
    finish_abort($sformatf("abort-burst-%0d", attempt), burst_job, 1'b1, 1'b0, follow);
  end
  check(hit, "abort-burst: an abort landed inside a stream write burst");
endtask

// Interrupts

// One source, already pending with the block idle: enable, status, level and W1C
task automatic check_irq_source(logic [31:0] mask, string name);
  logic [31:0] all = IRQ_FRAME_DONE | IRQ_QUEUE_SPACE | IRQ_RING_SPACE | IRQ_ERROR | IRQ_ABORT_DONE;
  wr(REG_IRQ_ENABLE, 0);
  wr(REG_IRQ_STATUS, all & ~mask);
  expect_reg(REG_IRQ_STATUS, mask, {name, ": only its own bit left in IRQ_STATUS"});
  check(irq == 1'b0, {name, ": o_irq low with every enable clear"});
  wr(REG_IRQ_ENABLE, all & ~mask);
  wait_cycles(2);
  check(irq == 1'b0, {name, ": o_irq low with every other source enabled"});
  wr(REG_IRQ_ENABLE, mask);
  wait_cycles(2);
  check(irq == 1'b1, {name, ": o_irq high once enabled"});
  wr(REG_IRQ_STATUS, all & ~mask);
  expect_reg(REG_IRQ_STATUS, mask, {name, ": kept by a W1C of the other bits"});
  wr(REG_IRQ_STATUS, mask, 1'b0, 4'b1110);
  expect_reg(REG_IRQ_STATUS, mask, {name, ": kept by a W1C without byte 0"});
  check(irq == 1'b1, {name, ": o_irq still high"});
  wr(REG_IRQ_STATUS, mask);
  expect_reg(REG_IRQ_STATUS, 0, {name, ": cleared by W1C"});
  wait_cycles(2);
  check(irq == 1'b0, {name, ": o_irq low after W1C"});
  wr(REG_IRQ_ENABLE, 0);
endtask

task automatic take_bytes(int unsigned count);
  int unsigned first = ring_size - ring_rptr;
  if (first > count) first = count;
  jr_tb_stream_take(ring_base + ring_rptr, first);
  if (count > first) jr_tb_stream_take(ring_base, count - first);
  ring_rptr = (ring_rptr + count) % ring_size;
  wr(REG_RING_RPTR, ring_rptr);
endtask

task automatic test_interrupts();
  job_t first = placed_job("irq-first", "testsrc2", 64, 64, 1'b0, 0);
  job_t second = placed_job("irq-second", "mandelbrot", 64, 64, 1'b0, 1);
  job_t faulty = placed_job("irq-error", "testsrc2", 64, 64, 1'b0, 2);
  bit first_ok, second_ok, faulty_ok;
  result_t result;
  logic [31:0] value;
  logic [31:0] wptr;
  int unsigned available;
  longint start;

  wr(REG_IRQ_ENABLE, 0);
  ring_setup(32'h4000_0000, 65536);
  reader_on = 1'b0;
  prepare_job(first, first_ok);
  prepare_job(second, second_ok);
  prepare_job(faulty, faulty_ok);

  // FRAME_DONE and QUEUE_SPACE. The first job leaves the queue as it starts, and the second
  // one only when the first frame ends.
  wr(REG_RING_THRESH, ring_size);
  push_job(first);
  wait_cycles(20);
  expect_reg(REG_IRQ_STATUS, IRQ_QUEUE_SPACE, "QUEUE_SPACE once the first job started");
  wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
  push_job(second);
  wait_cycles(20);
  expect_reg(REG_IRQ_STATUS, 0, "nothing pending while the second job waits in the queue");
  check(irq == 1'b0, "o_irq low with every enable clear");
  wait_results(2, 400_000, "irq frames");
  rd(REG_IRQ_STATUS, value);
  check((value & (IRQ_FRAME_DONE | IRQ_QUEUE_SPACE)) == (IRQ_FRAME_DONE | IRQ_QUEUE_SPACE),
        $sformatf("FRAME_DONE and QUEUE_SPACE after two frames (IRQ_STATUS %h)", value));
  check((value & IRQ_RING_SPACE) == 0, $sformatf(
        "no RING_SPACE while the ring only filled (IRQ_STATUS %h)", value));
  check_irq_source(IRQ_QUEUE_SPACE, "QUEUE_SPACE");
  wr(REG_IRQ_STATUS, IRQ_FRAME_DONE);
  wr(REG_RESULT_POP, 0);
  wait_cycles(4);
  expect_reg(REG_IRQ_STATUS, 0, "a pop sets no interrupt");
  wr(REG_RESULT_POP, 0);
  push_job(first);
  wait_results(1, 200_000, "irq third frame");
  check_irq_source(IRQ_FRAME_DONE | IRQ_QUEUE_SPACE, "FRAME_DONE with QUEUE_SPACE");
  wr(REG_RESULT_POP, 0);

  // RING_SPACE rises only when the free space reaches the threshold, here an empty ring
  rd(REG_RING_WPTR, wptr);
  available = (wptr + ring_size - ring_rptr) % ring_size;
  check(available > 64, $sformatf("three frames left %0d bytes in the ring", available));
  take_bytes(available / 2);
  wait_cycles(10);
  expect_reg(REG_IRQ_STATUS, 0, "no RING_SPACE with half the bytes read");
  take_bytes(available - available / 2);
  wait_cycles(6);
  expect_reg(REG_IRQ_STATUS, IRQ_RING_SPACE, "RING_SPACE once the ring is empty");
  check_irq_source(IRQ_RING_SPACE, "RING_SPACE");
  wr(REG_RING_THRESH, 0);

  // ERROR from a source read with an error response
  u_mem.set_read_errors(faulty.src_luma, faulty.src_luma + 15);
  reader_on = 1'b1;
  push_job(faulty);
  wait_results(1, 200_000, "irq error frame");
  rd(REG_IRQ_STATUS, value);
  check((value & IRQ_ERROR) != 0, $sformatf("ERROR with the read error (IRQ_STATUS %h)", value));
  check_irq_source(IRQ_ERROR, "ERROR");
  u_mem.set_read_errors('1, '0);
  wr(REG_RESULT_POP, 0);

  // ABORT_DONE while idle
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  wait_cycles(40);
  check_irq_source(IRQ_ABORT_DONE, "ABORT_DONE");
endtask

// RING_SPACE from writes of RING_THRESH alone, with both pointers still
task automatic expect_ring_space(bit expected, string what);
  logic [31:0] value;
  wait_cycles(6);
  rd(REG_IRQ_STATUS, value);
  check(((value & IRQ_RING_SPACE) != 0) == expected, $sformatf(
        "%s: RING_SPACE %s (IRQ_STATUS %h)", what, expected ? "set" : "clear", value));
  check(irq == expected, $sformatf("%s: o_irq %0d with RING_SPACE enabled", what, expected));
  if (expected) wr(REG_IRQ_STATUS, IRQ_RING_SPACE);
endtask

task automatic test_ring_threshold();
  job_t job = placed_job("ring-thresh", "testsrc2", 64, 64, 1'b0, 0);
  bit job_ok;
  logic [31:0] wptr;
  int unsigned used;
  int unsigned space;

  wr(REG_IRQ_ENABLE, 0);
  ring_setup(32'h4000_0000, 65536);
  reader_on = 1'b0;
  wr(REG_RING_THRESH, ring_size);
  prepare_job(job, job_ok);
  push_job(job);
  wait_results(1, 200_000, "ring-thresh frame");
  wr(REG_IRQ_STATUS,
     IRQ_FRAME_DONE | IRQ_QUEUE_SPACE | IRQ_RING_SPACE | IRQ_ERROR | IRQ_ABORT_DONE);
  wr(REG_IRQ_ENABLE, IRQ_RING_SPACE);

  rd(REG_RING_WPTR, wptr);
  used  = (wptr + ring_size - ring_rptr) % ring_size;
  space = ring_size - used;
  check(used > 64, $sformatf("the frame left %0d bytes in the ring", used));
  expect_ring_space(1'b0, "threshold above the free space");

  // The comparison turns true by the threshold alone
  wr(REG_RING_THRESH, space + 1);
  expect_ring_space(1'b0, "threshold one byte above the free space");
  wr(REG_RING_THRESH, space);
  expect_ring_space(1'b1, "threshold lowered to the free space");

  // Lower still while it holds: no new event
  wr(REG_RING_THRESH, space / 2);
  expect_ring_space(1'b0, "threshold lowered further");
  wr(REG_RING_THRESH, 0);
  expect_ring_space(1'b0, "threshold cleared");

  // From above the free space straight to 1
  wr(REG_RING_THRESH, ring_size);
  expect_ring_space(1'b0, "threshold raised to the ring size");
  wr(REG_RING_THRESH, 1);
  expect_ring_space(1'b1, "threshold lowered from the ring size to 1");

  // The pointers still raise it
  wr(REG_RING_THRESH, ring_size);
  expect_ring_space(1'b0, "threshold at the ring size again");
  take_bytes(used);
  expect_ring_space(1'b1, "ring emptied by the reader");

  wr(REG_RING_THRESH, 0);
  wr(REG_IRQ_ENABLE, 0);
  wr(REG_RESULT_POP, 0);
  reader_on = 1'b1;
endtask

// Unit enables: staged changes under traffic reach only jobs pushed after them
task automatic test_unit_enables();
  job_t running = placed_job("unit-en-running", "mandelbrot", 200, 120, 1'b0, 0);
  job_t queued = placed_job("unit-en-queued", "testsrc2", 64, 64, 1'b1, 1);
  job_t later = placed_job("unit-en-later", "noise", 100, 58, 1'b0, 2);
  bit running_ok, queued_ok, later_ok;
  result_t result;
  logic [31:0] all = jr_tb_reg("JR_UNIT_EN_ALL");
  longint start;

  basic_setup();
  prepare_job(running, running_ok);
  prepare_job(queued, queued_ok);
  prepare_job(later, later_ok);
  push_job(running);
  push_job(queued);

  // Every single enable cleared in turn while the first frame codes its CTUs
  start = cycle;
  while (u_mon.feedbacks < 2 && cycle - start < 300_000) wait_cycles(20);
  for (int unit = 0; unit < 11; unit++) begin
    wr(REG_JOB_UNIT_EN, all & ~(32'h1 << unit));
    expect_reg(REG_JOB_UNIT_EN, all & ~(32'h1 << unit), $sformatf(
               "JOB_UNIT_EN with unit %0d off", unit));
    wr(REG_JOB_PUSH, 1, 1'b1);
    expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_UNIT_EN"), $sformatf(
               "push with unit %0d off refused", unit));
    wait_cycles(int'($urandom_range(1200, 200)));
  end
  wr(REG_JOB_UNIT_EN, 0);
  expect_status(jr_tb_reg("JR_STATUS_QUEUE_MASK"), 1 << jr_tb_reg("JR_STATUS_QUEUE_SHIFT"),
                "only the earlier job queued");

  wait_result(result);
  check_frame(running, result, running_ok);
  wait_result(result);
  check_frame(queued, result, queued_ok);
  run_frame(later);
endtask

// Aborts of one small frame at the moments where the control between units changes: a unit
// state, a descriptor handshake or a slot release. Each moment is aimed at twice, so that the
// pulse lands in the cycle before it and in its own cycle. Every abort is followed by a frame
// that must equal the model's, and every assertion must stay quiet. +abort_stride=N takes
// every Nth moment (4 by default, 1 for all of them), and +abort_at=N aims at cycle N after
// the frame start alone.
task automatic test_abort_sweep();
  job_t job = placed_job("sweep", "mandelbrot", 76, 52, 1'b1, 1);
  job_t follow = placed_job("next", "testsrc2", 64, 64, 1'b0, 3);
  bit model_ok;
  result_t result;
  longint start;
  longint moments[$];
  longint aimed;
  longint landed;
  int stride = 4;
  longint filter_in[$];
  longint filter_out[$];
  longint entry;
  int lf_state = 0;
  int abort_at = 0;
  int lag = 0;
  int hits = 0;
  int errors;
  logic [31:0] watched;
  logic [31:0] last;
  bit reachable;
  longint done_at;
  bit waiting;
  bit writing;
  int waiting_hits = 0;
  int writing_hits = 0;

  job.qp = 41;
  job.sao_luma = 1'b1;
  void'($value$plusargs("abort_stride=%d", stride));
  void'($value$plusargs("abort_at=%d", abort_at));
  wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
  ring_setup(32'h4000_0000, 65536);
  reader_on = 1'b1;
  u_mem.ready_percent = 100;
  u_mem.max_latency = 0;

  // The whole frame once, recording the moments from its start
  prepare_job(job, model_ok);
  push_job(job);
  do @(posedge clk); while (!u_dut.frame_start);
  start = cycle;
  last  = '0;
  while (!irq && cycle - start < 1_000_000) begin
    @(posedge clk);
    watched = {
      16'(u_dut.u_lf.state_r),
      u_dut.u_rdo.state_r,
      u_dut.s2_desc_valid,
      u_dut.s2_desc_ready,
      u_dut.rmd_desc_valid,
      u_dut.rmd_desc_ready,
      u_dut.fetch_desc_valid,
      u_dut.fetch_desc_ready,
      u_dut.recon_release,
      u_dut.src_slot_release,
      u_dut.cand_release
    };
    if (watched != last) moments.push_back(cycle - start);
    if (u_dut.u_lf.state_r == 2 && lf_state != 2) filter_in.push_back(cycle - start);
    if (u_dut.u_lf.state_r != 2 && lf_state == 2) filter_out.push_back(cycle - start);
    lf_state = int'(u_dut.u_lf.state_r);
    last = watched;
  end
  done_at = cycle - start;
  wait_result(result);
  check_frame(job, result, model_ok);

  // A moment in the last cycles may pass before the abort, and the frame then ends normally
  while (moments.size() > 0 && moments[$] > done_at - 50) void'(moments.pop_back());
  if (abort_at > 0) moments = '{abort_at};
  $display("abort-sweep: the frame takes %0d cycles and has %0d moments before its end", done_at,
           moments.size());

  for (int k = 0; k < 2 * moments.size(); k += 2 * stride) begin
    aimed = moments[k/2] - 1 + longint'(k % 2);
    errors = jr_tb_error_count();

    // The ring reader pauses until the abort, so that the host's accesses take a fixed time
    reader_on = 1'b0;
    push_job(job);
    do @(posedge clk); while (!u_dut.frame_start);
    start = cycle;
    wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
    reachable = cycle - start <= aimed - lag;
    while (cycle - start < aimed - lag) @(posedge clk);
    landed = -1;
    fork
      begin
        do @(posedge clk); while (!u_dut.abort);
        landed  = cycle - start;
        waiting = u_dut.s2_desc_valid && !u_dut.s2_desc_ready;
        writing = u_dut.u_lf.wb_run;
      end
    join_none
    wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
    while (landed < 0) @(posedge clk);
    reader_on = 1'b1;
    if (landed == aimed) hits++;
    else if (reachable) lag += int'(landed - aimed);
    $display("abort-sweep: aimed at %0d, landed at %0d", aimed, landed);
    waiting_hits += int'(waiting);
    writing_hits += int'(writing);
    finish_abort($sformatf("abort-sweep-%0d", landed), job, 1'b1, 1'b0, follow);
    check(jr_tb_error_count() == errors, $sformatf(
          "abort-sweep-%0d: no assertion fired (descriptor waiting %0d, write-back %0d)",
          landed,
          waiting,
          writing
          ));
  end
  $display(
      "abort-sweep: %0d of %0d aborts landed where aimed, %0d with a descriptor waiting, %0d during write-back",
      hits, (2 * moments.size() + 2 * stride - 1) / (2 * stride), waiting_hits, writing_hits);
  if (stride == 1)
    check(waiting_hits > 0 && writing_hits > 0,
          "abort-sweep: aborts landed with a descriptor waiting and during write-back");

  // The cycles around the end of each CTU's filter pass, timed from the pass's own start,
  // because the start moves by a few cycles from run to run. State 2 is ST_FILTER.
  for (int c = 0; c < filter_out.size() && c < filter_in.size(); c++) begin
    for (int shift = -2; shift <= 1; shift++) begin
      int entries = 0;
      int state_after;
      bit release_after;
      aimed = filter_out[c] - filter_in[c] + shift;
      errors = jr_tb_error_count();
      reader_on = 1'b0;
      push_job(job);
      wr(REG_IRQ_STATUS, IRQ_QUEUE_SPACE);
      do begin
        @(posedge clk);
        if (u_dut.u_lf.state_r == 2 && lf_state != 2) entries++;
        lf_state = int'(u_dut.u_lf.state_r);
      end while (entries <= c);
      entry  = cycle;
      landed = -1;
      while (cycle - entry < aimed - lag) @(posedge clk);
      fork
        begin
          do @(posedge clk); while (!u_dut.abort);
          landed = cycle - entry;
          @(posedge clk);
          state_after   = int'(u_dut.u_lf.state_r);
          release_after = u_dut.recon_release;
        end
      join_none
      wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
      while (landed < 0) @(posedge clk);
      @(posedge clk);
      reader_on = 1'b1;
      $display(
          "abort-sweep: CTU %0d filter pass of %0d cycles, abort at %0d, then state %0d, recon release %0d",
          c, filter_out[c] - filter_in[c], landed, state_after, release_after);
      finish_abort($sformatf("abort-filter-end-%0d-%0d", c, landed), job, 1'b1, 1'b0, follow);
      check(jr_tb_error_count() == errors, $sformatf(
            "abort-filter-end-%0d-%0d: no assertion fired", c, landed));
    end
  end
endtask
