// Aborts at a two-pass job's run boundary and inside the loop filter's handshakes

// Events of the job under test, each kept as the cycle count of the edge that sampled it
longint abort_edge = -1;
longint push_edge = -1;
logic [31:0] watched_source;
longint source_reads[$];
longint recon_beats[$];
int abort_write_ids[$];
longint ahead_cycles[$];
int ahead_bursts[$];
int w_bursts_done;
longint run_starts[$];
longint wait_begins[$];
longint wait_ends[$];
bit wait_at_access;
bit events_started;

task automatic record_abort_events();
  bit waiting = 1'b0;
  bit wait_now;
  forever begin
    @(posedge clk);
    if (psel && penable && pready && pwrite) begin
      if (paddr == 12'(REG_CTRL) && pstrb[0] && pwdata[0]) abort_edge = cycle;
      if (paddr == 12'(REG_JOB_PUSH)) push_edge = cycle;
    end
    if (arvalid && arready && arid == 4'd0 && araddr == watched_source)
      source_reads.push_back(cycle);

    // W bursts follow their addresses in order, but a burst's data may come before its
    // address, so such beats wait here until the address names them
    if (!mem_rst_n) begin
      abort_write_ids.delete();
      ahead_cycles.delete();
      ahead_bursts.delete();
      w_bursts_done = 0;
    end
    if (awvalid && awready) begin
      abort_write_ids.push_back(int'(awid));
      while (ahead_bursts.size() > 0 && ahead_bursts[0] < abort_write_ids.size()) begin
        if (abort_write_ids[ahead_bursts[0]] == 1) recon_beats.push_back(ahead_cycles[0]);
        void'(ahead_bursts.pop_front());
        void'(ahead_cycles.pop_front());
      end
    end
    if (wvalid && wready) begin
      if (w_bursts_done < abort_write_ids.size()) begin
        if (abort_write_ids[w_bursts_done] == 1) recon_beats.push_back(cycle);
      end else begin
        ahead_cycles.push_back(cycle);
        ahead_bursts.push_back(w_bursts_done);
      end
      if (wlast) w_bursts_done++;
    end
    if (rst_n && u_dut.frame_start) run_starts.push_back(cycle);

    // Stage 2 offers a CTU that the loop filter does not take
    wait_now = rst_n && u_dut.s2_desc_valid && !u_dut.s2_desc_ready;
    if (wait_now && !waiting) wait_begins.push_back(cycle);
    if (!wait_now && waiting) wait_ends.push_back(cycle - 1);
    waiting = wait_now;
    if (cycle == abort_edge) wait_at_access = wait_now;
  end
endtask

// The push's access edge is recorded by the event process at that edge, after the write
// itself has returned
task automatic push_watched(job_t job);
  push_job(job);
  wait_cycles(1);
endtask

function automatic void clear_abort_events();
  source_reads.delete();
  recon_beats.delete();
  run_starts.delete();
  wait_begins.delete();
  wait_ends.delete();
  wait_at_access = 1'b0;
endfunction

task automatic start_abort_events();
  if (!events_started)
    fork
      record_abort_events();
    join_none
  events_started = 1'b1;
endtask

// The APB write of CTRL.ABORT is placed so that its access phase ends at the edge counted
// as target. The host is taken early, because the ring reader may hold the bus for a few
// cycles.
task automatic abort_at_edge(longint target, string what);
  logic [31:0] unused;
  logic error;
  if (cycle < target - 24) wait_cycles(int'(target - 24 - cycle));
  host.lock();
  while (cycle < target - 2) @(posedge clk);
  check(cycle == target - 2, $sformatf(
        "%s: abort setup phase starts at edge %0d, wanted %0d", what, cycle, target - 2));
  host.transfer(1'b1, 12'(REG_CTRL), jr_tb_reg("JR_CTRL_ABORT"), 4'hF, unused, error, 1'b1);
  host.unlock();
  wait_cycles(1);
  check(!error && abort_edge == target, $sformatf(
        "%s: abort access phase ends at edge %0d, wanted %0d (PSLVERR %0d)", what, abort_edge,
        target, error));
endtask

// Checks an abort of a running job: ABORT_DONE within the limit, nothing outstanding,
// exactly one ABORTED entry that points at the frame's first byte, and an idle block. A
// block that never completes the abort is reset with the memory, and hung is set.
task automatic expect_aborted(string what, job_t job, longint limit, output bit hung);
  logic [31:0] pending;
  logic [31:0] status;
  logic [31:0] wptr;
  result_t result;
  longint start = cycle;
  longint addresses;
  int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);

  do begin
    wait_cycles(16);
    rd(REG_IRQ_STATUS, pending);
  end while ((pending & IRQ_ABORT_DONE) == 0 && cycle - start < limit);
  hung = (pending & IRQ_ABORT_DONE) == 0;
  if (hung) begin
    rd(REG_STATUS, status);
    check(1'b0, $sformatf(
          "%s: ABORT_DONE not raised within %0d cycles (STATUS %h, %0d AXI writes and %0d reads open, %s)",
          what, limit, status, axi_writes_open, axi_reads_open, u_mon.progress()));
    reader_on = 1'b0;
    do_reset();
    basic_setup();
    return;
  end
  $display("  %s: ABORT_DONE seen %0d cycles after the abort", what, cycle - abort_edge);

  check(axi_writes_open == 0 && axi_reads_open == 0, $sformatf(
        "%s: nothing outstanding on AXI after ABORT_DONE (%0d writes, %0d reads)", what,
        axi_writes_open, axi_reads_open));
  rd(REG_STATUS, status);
  check((status & (jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_ABORTING") | jr_tb_reg(
        "JR_STATUS_QUEUE_MASK"))) == 0 && reg_field(
        status, "JR_STATUS_RESULTS_MASK", "JR_STATUS_RESULTS_SHIFT") == 1, $sformatf(
        "%s: idle with one result entry after the abort (STATUS %h)", what, status));
  read_head(result);
  check((result.flags & (RESULT_VALID | RESULT_ABORTED)) == (RESULT_VALID | RESULT_ABORTED),
        $sformatf("%s: result flags %h have VALID and ABORTED", what, result.flags));
  check(reg_field(result.flags, "JR_RESULT_CTUS_MASK", "JR_RESULT_CTUS_SHIFT") == ctus, $sformatf(
        "%s: result CTU count %0d, expected %0d", what, reg_field(
        result.flags, "JR_RESULT_CTUS_MASK", "JR_RESULT_CTUS_SHIFT"), ctus));
  check(result.offset == 32'((stream_search - ring_origin) % ring_size), $sformatf(
        "%s: RESULT_OFFSET %h, expected the aborted frame's first byte at %h", what,
        result.offset, (stream_search - ring_origin) % ring_size));
  wr(REG_RESULT_POP, 0);
  expect_status(jr_tb_reg("JR_STATUS_RESULTS_MASK"), 0, {what, ": no second result entry"});

  // A CTU that the loop filter took in the abort pulse is dropped without SAO parameters,
  // so the SAO monitor must forget it or it pairs the next frame's sets one CTU late
  u_sao_mon.pending.delete();

  addresses = axi_addresses;
  wait_cycles(300);
  check(axi_addresses == addresses, $sformatf("%s: no AXI request after the abort completed", what
        ));

  // The aborted frame's bytes are dropped up to RING_WPTR, which must then stay put
  ring_drain();
  rd(REG_RING_WPTR, wptr);
  check(wptr == ring_rptr, $sformatf("%s: ring drained to RING_WPTR %h", what, wptr));
  expect_reg(REG_RING_WPTR, wptr, {what, ": RING_WPTR still after the abort"});
  stream_search = jr_tb_stream_size();
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE | IRQ_QUEUE_SPACE | IRQ_FRAME_DONE | IRQ_RING_SPACE);
endtask

// Memory that is always ready with a fixed latency, so that a job takes the same cycles
// each time it runs from an idle block
function automatic void steady_memory();
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  u_mem.max_latency   = 0;
endfunction

// Two-pass job aborted at every edge around its first run's end. A clean run gives the
// edge of the second run's first source read, counted from the push, and the abort's
// access phase then steps across it one edge at a time. Every case must end in one
// ABORTED entry and be followed by a frame that passes every check.
localparam int RUN_END_BEFORE = 16;
localparam int RUN_END_AFTER = 4;
localparam int RUN_END_ABORT_LIMIT = 30_000;

task automatic test_abort_run_end();
  job_t job = placed_job("two-pass", "testsrc2", 64, 64, 1'b0, 0);
  job_t follow = placed_job("run-end-next", "testsrc2", 64, 64, 1'b0, 1);
  bit model_ok;
  bit hung;
  result_t result;
  longint second_read;
  longint second_start = -1;
  int errors_before;
  int before_read = 0;
  int after_read = 0;
  int hangs = 0;

  job.rc_enable = 1'b1;
  job.two_pass_ctus = 64;
  job.target_bits = 6000;
  steady_memory();
  basic_setup();
  start_abort_events();
  watched_source = job.src_luma;

  // Clean run
  prepare_job(job, model_ok);
  clear_abort_events();
  push_watched(job);
  wait_result(result);
  check_frame(job, result, model_ok);
  check(source_reads.size() == 2, $sformatf(
        "clean run: the source's first row read %0d times, once in each run",
        source_reads.size()));
  if (source_reads.size() != 2) return;
  second_read = source_reads[1] - push_edge;
  if (run_starts.size() >= 2) second_start = run_starts[1] - push_edge;
  $display("  clean run: second run's first source read at push + %0d, its frame start at push + %0d",
           second_read, second_start);

  for (int offset = -RUN_END_BEFORE; offset <= RUN_END_AFTER; offset++) begin
    string what = $sformatf("run-end%0s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset
                            );
    errors_before = jr_tb_error_count();
    clear_abort_events();
    push_watched(job);
    abort_at_edge(push_edge + second_read + offset, what);
    expect_aborted(what, job, RUN_END_ABORT_LIMIT, hung);

    // A second run that started must have started as in the clean run
    if (source_reads.size() > 1) begin
      after_read++;
      check(source_reads[1] - push_edge == second_read, $sformatf(
            "%s: second run read its source at push + %0d, %0d in the clean run", what,
            source_reads[1] - push_edge, second_read));
    end else begin
      before_read++;
    end
    $display("  %s: abort at push + %0d, %0s", what, abort_edge - push_edge,
             source_reads.size() > 1 ? "after the second run's first read" :
             "before any read of the second run");
    if (hung) begin
      hangs++;
      continue;
    end

    follow.name = {what, "-next"};
    run_frame(follow);
    check(jr_tb_error_count() == errors_before, $sformatf(
          "%s: %0d assertion errors", what, jr_tb_error_count() - errors_before));
  end
  check(before_read > 0 && after_read > 0, $sformatf(
        "the sweep crosses the run boundary: %0d aborts before the second run's first read, %0d after",
        before_read, after_read));
  check(hangs == 0, $sformatf("%0d of %0d aborts never completed", hangs,
                              RUN_END_BEFORE + RUN_END_AFTER + 1));
endtask

// Aborts inside the loop filter's handshakes. A clean run of the job finds the windows in
// which stage 2 offers a CTU that the loop filter does not take (+case=wait) or in which
// reconstruction data goes out (+case=write). Each case aborts in one of them, on each of
// the first lf_run cycles of every window and then every lf_step cycles up to its end. The
// same job must then pass every frame check.
localparam int LF_ABORT_LIMIT = 30_000;
localparam int RECON_GAP = 256;

task automatic test_abort_loop_filter(string name);
  job_t job = placed_job({"lf-", name}, "mandelbrot", 76, 52, 1'b1, 0);
  bit model_ok;
  bit hung;
  result_t result;
  longint window_begin[$];
  longint window_end[$];
  longint pulses[$];
  longint calibration[$];
  longint reached;
  longint last;
  int errors_before;
  int hits = 0;
  int run = 8;
  int step = 97;

  job.qp = 41;
  job.sao_luma = 1'b1;
  void'($value$plusargs("lf_run=%d", run));
  void'($value$plusargs("lf_step=%d", step));
  steady_memory();
  basic_setup();
  start_abort_events();
  watched_source = job.src_luma;

  // Clean run
  prepare_job(job, model_ok);
  clear_abort_events();
  push_watched(job);
  wait_result(result);
  check_frame(job, result, model_ok);
  if (name == "wait") begin
    foreach (wait_begins[i]) begin
      window_begin.push_back(wait_begins[i] - push_edge);
      window_end.push_back((i < wait_ends.size() ? wait_ends[i] : wait_begins[i]) - push_edge);
    end
  end else begin
    foreach (recon_beats[i]) begin
      if (i == 0 || recon_beats[i] - recon_beats[i-1] > RECON_GAP) begin
        window_begin.push_back(recon_beats[i] - push_edge);
        window_end.push_back(recon_beats[i] - push_edge);
      end else begin
        window_end[window_end.size()-1] = recon_beats[i] - push_edge;
      end
    end
  end
  calibration = recon_beats;
  foreach (calibration[i]) calibration[i] -= push_edge;
  check(window_begin.size() > 0, $sformatf("clean run: %0d %s windows found", window_begin.size(),
                                           name));
  foreach (window_begin[i]) begin
    $display("  clean run: %s window %0d at push + %0d to %0d", name, i, window_begin[i],
             window_end[i]);
    last = name == "write" ? window_end[i] - 1 : window_end[i] + 1;
    for (longint pulse = window_begin[i] + 1; pulse <= last; pulse++) begin
      if (pulse - window_begin[i] <= run || pulse == last ||
          (step > 0 && (pulse - window_begin[i] - run) % step == 0))
        pulses.push_back(pulse);
    end
  end

  foreach (pulses[p]) begin
    string what = $sformatf("lf-%s-%0d", name, p);
    bit hit;
    errors_before = jr_tb_error_count();
    prepare_job(job, model_ok);
    clear_abort_events();
    push_watched(job);

    // The pulse is the cycle after the access phase. A beat may already be held back in the
    // pulse cycle, so the beats are compared up to the access phase.
    abort_at_edge(push_edge + pulses[p] - 1, what);
    if (name == "wait") begin
      hit = wait_at_access;
    end else begin
      reached = 0;
      foreach (recon_beats[i]) if (recon_beats[i] - push_edge < pulses[p]) reached++;

      // The job's timing can drift by a few cycles from the clean run, so the case's own
      // beats must show the write-back under way
      hit = reached > 0 && reached < calibration.size();
      if (hit) begin
        longint last_beat = recon_beats[reached-1];
        hit = push_edge + pulses[p] - last_beat <= RECON_GAP;
      end
      if (!hit)
        $display("  %s: %0d of the clean run's %0d reconstruction beats before the pulse", what,
                 reached, calibration.size());
    end
    if (hit) hits++;
    $display("  %s: abort pulse at push + %0d, %0s", what, pulses[p], hit ? "hit" : "missed");
    check(hit, $sformatf("%s: the abort pulse falls where the clean run had the %s window", what,
                         name));
    expect_aborted(what, job, LF_ABORT_LIMIT, hung);
    if (hung) continue;

    job.name = {what, "-next"};
    prepare_job(job, model_ok);
    push_watched(job);
    wait_result(result);
    check_frame(job, result, model_ok);
    job.name = {"lf-", name};
    check(jr_tb_error_count() == errors_before, $sformatf(
          "%s: %0d assertion errors", what, jr_tb_error_count() - errors_before));
  end
  check(hits > 0, $sformatf("%0d of %0d aborts hit a %s window", hits, pulses.size(), name));
endtask
