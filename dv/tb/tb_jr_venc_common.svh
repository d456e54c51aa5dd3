// Register helpers, the stream host and the checks on every frame, for the test class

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

function automatic void check(bit ok, string what, string name = "unnamed");
  host.check(ok, what, name);
endfunction

// Each assertion error names itself in the simulator's own message, which the test runner
// reads, so only its count is printed here.
task automatic finish();
  int assertion_errors = jr_tb_error_count();
  if (assertion_errors > 0) begin
    $display("FAIL %0d assertion errors counted by the simulator", assertion_errors);
    host.failed++;
  end
  if (u_mon.record_errors > 0)
    check(1'b0, $sformatf("%0d record monitor errors", u_mon.record_errors), "record-monitor");
  if (u_sao_mon.orphans > 0)
    check(1'b0, $sformatf("%0d SAO sets without a CTU", u_sao_mon.orphans), "sao-orphans");
  if (u_mem.bounds_errors > 0)
    check(1'b0, $sformatf("%0d AXI writes outside the ring and the planes", u_mem.bounds_errors),
          "write-bounds");
  if (u_mem.order_errors > 0)
    check(1'b0, $sformatf("%0d stream writes out of byte order", u_mem.order_errors),
          "write-order");
  if (report) $fclose(report);
  if (sizes) $fclose(sizes);
  $display("%0d passed, %0d failed", host.passed, host.failed);
  jr_tb_finish(host.failed > 0 ? 1 : 0);
endtask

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
  check(status == 0, $sformatf("%s: source %s loaded", job.name, source_path(job)), "source");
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
  check(model_ok, $sformatf("%s: reference model ran", job.name), "model-run");
endtask

task automatic push_job(job_t job, bit expect_refuse = 1'b0);
  program_job(job);
  wr(REG_JOB_PUSH, 1, expect_refuse);
endtask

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
        "a result entry within %0d cycles", limit), "result-wait");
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
        "FRAME_DONE raised with its result (IRQ_STATUS %h, o_irq %0d)", pending, irq), "frame-done-irq");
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
// Coder cycles and bins of a frame, summed over its CTUs
typedef struct {
  int ctus;
  int cycles;
  int worst;
  int walker;
  int residual;
  int sao_wait;
  int stream;
  int regular;
  int bypass;
  int bypass_steps;
  int short_steps;
  int control_steps;
} jr_coder_sum_t;

// Steps are the counted cycles less the CTU-start bubbles, and each regular bin takes a
// step of its own, so regular plus bypass steps plus control steps is every step
function automatic void report_coder_sum(job_t job, jr_coder_sum_t sum);
  int steps = sum.regular + sum.bypass_steps + sum.control_steps;
  int bin_count = sum.regular + sum.bypass;
  string line;
  line = $sformatf("%s: coder %0d cycles over %0d CTUs (worst %0d), ", job.name, sum.cycles,
                   sum.ctus, sum.worst);
  line = {line, $sformatf("%0d regular and %0d bypass bins in %0d steps ", sum.regular,
                          sum.bypass, steps)};
  line = {line, $sformatf("(%0d bypass-only, %0d of them short, %0d control), ",
                          sum.bypass_steps, sum.short_steps, sum.control_steps)};
  line = {line, $sformatf("%0d.%02d bins a step, ", steps == 0 ? 0 : bin_count / steps,
                          steps == 0 ? 0 : (bin_count * 100 / steps) % 100)};
  line = {line, $sformatf("walker %0d, residual %0d, sao wait %0d, stream %0d", sum.walker,
                          sum.residual, sum.sao_wait, sum.stream)};
  $fdisplay(report, "%s", line);
endfunction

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
  jr_coder_sum_t coder_sum = '{default: 0};
  int status;
  int expected_qp_sum;
  longint wait_start = cycle;
  int columns;
  longint run_after;
  int rough_misses = 0;
  int fetch_short = 0;

  check((result.flags & RESULT_VALID) != 0, $sformatf("%s: result entry valid", job.name), "result-flags");
  check((result.flags & (RESULT_ERR_READ | RESULT_ERR_WRITE | RESULT_ABORTED)) == error_flags,
        $sformatf(
        "%s: result flags %h, error bits expected %h", job.name, result.flags, error_flags), "result-flags");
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
        ), "result-ctus");
  expected_qp_sum = model_ok ? jr_tb_model_qp_sum(job.slot) : ctus * job.qp;
  check(result.qp_sum == 32'(expected_qp_sum), $sformatf(
        "%s: QP sum %0d, expected %0d", job.name, result.qp_sum, expected_qp_sum), "qp-sum");

  start = frame_start(result.offset);
  check(start == stream_search, $sformatf(
        "%s: frame starts at ring offset %h, right after the previous frame (%h)",
        job.name,
        result.offset,
        (stream_search - ring_origin) % ring_size
        ), "ring-offset");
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
        ), "ffmpeg");
  check(jr_tb_guard_check(job.rec_luma, job.rec_stride, row, job.height, 'hA5
        ) == 0 && jr_tb_guard_check(job.rec_chroma, job.rec_stride, row, job.height / 2, 'hA5
        ) == 0, $sformatf("%s: no recon write outside the picture rows", job.name), "guard-bytes");

  if (!model_ok) begin
    check(1'b0, $sformatf("%s: model comparisons not run, the model did not encode", job.name), "model-run");
  end else begin
    status = jr_tb_model_stream_check(job.slot, start, result.bytes, 1);
    check(status == 0, $sformatf("%s: stream equals the model's byte for byte", job.name), "stream");
    status = jr_tb_model_recon_check(
        job.slot,
        job.width,
        job.height,
        int'(job.p010),
        job.rec_luma,
        job.rec_chroma,
        job.rec_stride
    );
    check(status == 0, $sformatf("%s: RTL recon equals the model's", job.name), "recon");
    model_lines = jr_tb_model_records(job.slot);
    check(u_mon.records.exists(tag) && u_mon.records[tag].size() == model_lines, $sformatf(
          "%s: %0d CTU records seen, model has %0d",
          job.name,
          u_mon.records.exists(
              tag
          ) ? u_mon.records[tag].size() : 0,
          model_lines
          ), "records");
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
        ), "records");
    if (job.sao_luma || job.sao_chroma) check_sao(job, tag);
  end

  // Per-CTU size and stage cycles
  $fdisplay(report, "%s: %0dx%0d %s QP %0d, %0d bytes", job.name, job.width, job.height,
            job.p010 ? "P010" : "NV12", job.qp, result.bytes);
  $fdisplay(report,
            "  ctu    fetch    rough       rc   stage2   loop filter    coder   stage3     bits     bin_total    reuse  drops  counted      ops   walker  residual  sao wait   stream     ring  regular   bypass  bypass steps  short  control");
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
    jr_tb_bin_split_t split = '0;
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
      split = u_mon.feedback[k].split;
      coder_sum.ctus++;
      coder_sum.cycles += coder;
      coder_sum.walker += int'(obs.walk_bubbles);
      coder_sum.residual += int'(obs.resid_bubbles);
      coder_sum.sao_wait += int'(obs.sao_wait);
      coder_sum.stream += int'(obs.stream_wait);
      coder_sum.regular += int'(split.regular);
      coder_sum.bypass += int'(split.bypass);
      coder_sum.bypass_steps += int'(split.bypass_steps);
      coder_sum.short_steps += int'(split.short_steps);
      coder_sum.control_steps += int'(split.control_steps);
      if (coder > coder_sum.worst) coder_sum.worst = coder;
    end
    // Every CTU's rough figure runs from the later of its handover and the previous CTU's
    // output, so a CTU that found the stage idle (marked *) is held to 4,096 as well
    idle_start = !(u_mon.stages[1].exists(k) && !u_mon.stages[1][k].from_input);
    if (cycles[1] != 4096) begin
      miss = {miss, " rough"};
      rough_misses++;
    end
    if (cycles[0] < 0 || cycles[0] > 6400) miss = {miss, " fetch"};

    // The fetch figure cannot be shorter than the CTU's read beats on the one data bus
    begin
      int rows = job.height - 64 * (addr / columns) < 64 ? job.height - 64 * (addr / columns) : 64;
      int bytes = (job.width - 64 * (addr % columns) < 64 ? job.width - 64 * (addr % columns) : 64) *
          (job.p010 ? 2 : 1);
      int beats = (rows + (rows + 1) / 2) * ((bytes + 15) / 16);
      if (cycles[0] >= 0 && cycles[0] < beats) begin
        if (fetch_short < 3)
          $display("  %s: CTU %0d fetch figure %0d below its %0d read beats", job.name, addr,
                   cycles[0], beats);
        fetch_short++;
      end
    end
    if (cycles[2] < 0 || cycles[2] > 6400) miss = {miss, " rc"};
    if (cycles[3] < 0 || cycles[3] > 6400) miss = {miss, " stage2"};
    if (cycles[4] < 0 || cycles[4] > 6400) miss = {miss, " lf"};
    if (stage2_target)
      check(cycles[3] >= 0 && cycles[3] <= 6400, $sformatf(
            "%s: CTU %0d takes %0d stage-2 cycles, target 6400", job.name, addr, cycles[3]), "stage2-cycles");
    if (coder < 0 || coder > 6400) miss = {miss, " coder"};
    if (stage3 < 0 || stage3 > 6400) miss = {miss, " stage3"};
    if (bits < 0 || bits > limit_bits) miss = {miss, " size"};
    $fdisplay(report,
              "  %3d %8d %8d%s %8d %8d %13d %8d %8d %8d %13d %8d %s %8d %8d %8d %9d %9d %8d %8d %8d %8d %13d %6d %8d%s",
              addr, cycles[0], cycles[1], idle_start ? "*" : " ", cycles[2], cycles[3], cycles[4],
              coder, stage3, bits, bin_total, reuse, drops, counted, obs.op_cycles,
              obs.walk_bubbles, obs.resid_bubbles, obs.sao_wait, obs.stream_wait, obs.ring_wait,
              split.regular, split.bypass, split.bypass_steps, split.short_steps,
              split.control_steps, miss == "" ? "" : {"  MISS", miss});
    if (miss != "") misses++;
    if (model_ok)
      check(reuse == jr_tb_model_reuse(job.slot, addr), $sformatf(
            "%s: CTU %0d reuse saved %0d blocks, model %0d", job.name, addr, reuse,
            jr_tb_model_reuse(job.slot, addr)), "reuse");
    if (model_ok) check_plan(job, addr, k, cycles[3]);
    if (cycles[0] < 0 || cycles[1] < 0 || cycles[2] < 0 || cycles[3] < 0 || cycles[4] < 0 ||
        coder < 0 || stage3 < 0)
      unmeasured++;
    check(bits >= 0 && bits <= limit_bits, $sformatf(
          "%s: CTU %0d coded in %0d bits, limit %0d", job.name, addr, bits, limit_bits), "ctu-size");
  end
  check(unmeasured == 0, $sformatf(
        "%s: %0d CTUs have a stage figure missing", job.name, unmeasured), "stage-figures");
  report_coder_sum(job, coder_sum);
  check(fetch_short == 0, $sformatf(
        "%s: %0d CTUs have a fetch figure below their read beats", job.name, fetch_short), "fetch-figure");
  if ($test$plusargs("rough_target"))
    check(rough_misses == 0, $sformatf(
          "%s: %0d of %0d CTUs miss the rough decision's 4,096 cycles", job.name, rough_misses,
          ctus), "rough-cycles");

  // Under the model's work limit at a budget that bounds the stage, at least one CTU must
  // have a plan within the budget, or the stage-2 check above held nothing
  if (model_ok && model_work_limit && (host.work_budget == 0 || host.work_budget <= 6336))
    check(plans_held > 0, $sformatf(
          "%s: %0d CTUs plan within the work budget, so their stage-2 cycles were checked",
          job.name, plans_held), "work-plan-held");
  if (job.rc_enable) check_frame_size(job, result, tag, model_ok);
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
          ), "cycle-targets");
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
    check(1'b0, $sformatf("%s: CTU %0d has no work line in the model", job.name, addr), "work-plan");
    return;
  end
  if (model_work_limit)
    check(seen[0] == plan && seen[1] == steps && seen[2] == removed, $sformatf(
          "%s: CTU %0d plans %0d cycles in %0d steps removing %0d, model %0d in %0d removing %0d",
          job.name, addr, seen[0], seen[1], seen[2], plan, steps, removed), "work-plan");
  else
    check(seen[0] + seen[2] == plan && seen[0] >= 0, $sformatf(
          "%s: CTU %0d plans %0d cycles before its steps, model %0d", job.name, addr,
          seen[0] + seen[2], plan), "work-plan");
  if (seen[0] >= 0 && seen[0] <= budget && budget <= 6336) plans_held++;
  if (seen[0] >= 0 && seen[0] <= budget && budget <= 6336)
    check(stage2_cycles >= 0 && stage2_cycles <= 6400, $sformatf(
          "%s: CTU %0d takes %0d stage-2 cycles with a plan of %0d, target 6400", job.name,
          addr, stage2_cycles, seen[0]), "stage2-plan-cycles");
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
        ), "sao");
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
        ), "sao");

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
        ), "sao-fields");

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
        ), "sao-delay");
endtask

// +sao=N switches SAO on in the frame and decision tests: bit 0 luma, bit 1 chroma
function automatic void sao_plusarg(ref job_t job);
  int flags;
  if (!$value$plusargs("sao=%d", flags)) return;
  job.sao_luma   = flags[0];
  job.sao_chroma = flags[1];
endfunction

// Frame size against the job's target and cap (0 is no cap), headers included. Only the
// cap fails the test. The deviation goes to the report and, with +sizes, to the summary,
// with the CTUs whose QPs the coder floor raised and the residuals that the coder allowance
// dropped. Stage 2 reports its drops without their reason, so the coder's share is the
// model's, whose records the frame has already matched.
task automatic check_frame_size(job_t job, result_t result, int tag = -1, bit model_ok = 1'b0);
  longint bits = longint'(result.bytes) * 8;
  real deviation = 100.0 * (real'(bits) - real'(job.target_bits)) / real'(job.target_bits);
  bit over_cap = job.cap_bits != 0 && bits > longint'(job.cap_bits);
  int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
  int floor_ctus = 0;
  int coder_drops = 0;
  string miss = "";
  for (int addr = 0; addr < ctus && tag >= 0; addr++) begin
    int key = tag * 8192 + addr;
    int minimal;
    int cycles;
    int limit_drops;
    int room_drops;
    int drops;
    longint coded;
    longint bound;
    if (u_mon.feedback.exists(key) && u_mon.feedback[key].floor) floor_ctus++;
    if (model_ok && jr_tb_model_allowance(job.slot, addr, minimal, cycles, limit_drops,
                                          room_drops, drops, coded, bound) == 0)
      coder_drops += drops;
  end
  if (over_cap) miss = "  MISS cap";
  else if (deviation > 5.0 || deviation < -5.0) miss = "  MISS target";
  $fdisplay(report, "  frame %0d bits, target %0d (%0.2f%%), cap %0d%s, %0d CTUs at the coder floor, %0d coder drops",
            bits, job.target_bits, deviation, job.cap_bits, miss, floor_ctus, coder_drops);
  if (sizes != 0)
    $fdisplay(sizes, "%s %s %0dx%0d %s %0d %0d %0d %0.2f %0d %0d", job.name, job.source, job.width,
              job.height, job.p010 ? "p010" : "nv12", job.target_bits, job.cap_bits, bits,
              deviation, floor_ctus, coder_drops);
  check(!over_cap, $sformatf(
        "%s: frame of %0d bits within its cap of %0d", job.name, bits, job.cap_bits), "frame-cap");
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
