// Slice segments, mid-row slices and the work limit

typedef struct {
  int address;
  int ctus;
  int bytes;
  bit dependent;
} segment_t;

// Splits the frame's stream into slice segments, compares them with the model's and holds
// each to the byte limit. The wanted cases must appear in the RTL's own segments.
task automatic check_segments(job_t job, result_t result, string wanted[$]);
  int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
  int columns = (job.width + 63) / 64;
  int tag = int'((result.flags & jr_tb_reg("JR_RESULT_TAG_MASK")) >> jr_tb_reg(
      "JR_RESULT_TAG_SHIFT"));
  longint unsigned start = stream_search - result.bytes;
  int count;
  int model_count;
  int differ = 0;
  int over = 0;
  int misplaced = 0;
  int filled = 0;
  int fill_sum = 0;
  bit oversize = 1'b0;
  bit flagged;
  bit found[string];
  segment_t segments[$];
  int segment_of[];
  logic [31:0] pending;

  // Segments as the stream has them
  count = jr_tb_stream_segments(start, result.bytes, job.slice_bytes != 0, $clog2(ctus));
  check(count > 0, $sformatf("%s: %0d slice segments read from the stream", job.name, count));
  for (int i = 0; i < count; i++) begin
    segment_t segment;
    segment.address = jr_tb_segment_address(i);
    segment.bytes = jr_tb_segment_bytes(i);
    segment.dependent = jr_tb_segment_dependent(i) == 1;
    segment.ctus = (i + 1 < count ? jr_tb_segment_address(i + 1) : ctus) - segment.address;
    segments.push_back(segment);
  end

  // Order and slice starts
  segment_of = new[ctus];
  foreach (segments[i]) begin
    bit slice_start = job.slice_ctus == 0 ? segments[i].address == 0 :
        segments[i].address % job.slice_ctus == 0;
    if (segments[i].ctus < 1 || segments[i].dependent == slice_start ||
        (i == 0 && segments[i].address != 0))
      misplaced++;
    for (int k = 0; k < segments[i].ctus && segments[i].address + k < ctus; k++)
      segment_of[segments[i].address + k] = i;
  end
  for (int address = 0; address < ctus; address += job.slice_ctus == 0 ? ctus : job.slice_ctus) begin
    bit seen = 1'b0;
    foreach (segments[i]) if (segments[i].address == address && !segments[i].dependent) seen = 1'b1;
    if (!seen) misplaced++;
  end
  check(misplaced == 0, $sformatf(
        "%s: every slice starts an independent segment and every other segment is dependent",
        job.name));

  // Against the model
  model_count = jr_tb_model_segment_count(job.slot);
  check(model_count == count, $sformatf(
        "%s: %0d segments in the stream, model has %0d", job.name, count, model_count));
  foreach (segments[i]) begin
    string seen;
    string expected = jr_tb_model_segment(job.slot, i);
    seen = $sformatf("segment %0d address %0d ctus %0d bytes %0d", i, segments[i].address,
                     segments[i].ctus, segments[i].bytes);
    if (segments[i].dependent) seen = {seen, " dependent"};
    else seen = {seen, " independent"};
    if (job.slice_bytes != 0 && segments[i].bytes > job.slice_bytes) seen = {seen, " oversize"};
    if (seen != expected) begin
      if (differ < 3) begin
        $display("  segment %0d differs", i);
        $display("    model: %s", expected);
        $display("    RTL:   %s", seen);
      end
      differ++;
    end
  end
  check(differ == 0, $sformatf("%s: %0d segments differ from the model", job.name, differ));

  // Byte limit and fill
  if (job.slice_bytes != 0) begin
    $fdisplay(report, "%s: segments against a limit of %0d bytes", job.name, job.slice_bytes);
    foreach (segments[i]) begin
      bit big = segments[i].bytes > job.slice_bytes;
      if (big) oversize = 1'b1;
      if (big && segments[i].ctus != 1) over++;
      if (!big && i + 1 < count && segments[i + 1].dependent) begin
        filled++;
        fill_sum += 100 * segments[i].bytes / job.slice_bytes;
      end
      $fdisplay(report, "  segment %3d address %4d ctus %3d bytes %6d fill %3d%% oversize %0d", i,
                segments[i].address, segments[i].ctus, segments[i].bytes,
                100 * segments[i].bytes / job.slice_bytes, big);
    end
    if (filled > 0)
      $fdisplay(report, "  mean fill %0d%% over the %0d segments within the limit that it ended",
                fill_sum / filled, filled);
    check(over == 0, $sformatf(
          "%s: %0d segments of more than one CTU pass the limit of %0d bytes",
          job.name,
          over,
          job.slice_bytes
          ));
  end
  flagged = (result.flags & jr_tb_reg("JR_RESULT_OVERSIZE_SEG")) != 0;
  check(flagged == oversize, $sformatf(
        "%s: OVERSIZE_SEG %0d, segment over the limit %0d", job.name, flagged, oversize));
  check(jr_tb_model_oversize(job.slot) == int'(oversize), $sformatf(
        "%s: the model's oversize flag %0d", job.name, jr_tb_model_oversize(job.slot)));
  rd(REG_IRQ_STATUS, pending);
  check(((pending & IRQ_ERROR) != 0) == oversize, $sformatf(
        "%s: IRQ_STATUS.ERROR %0d, segment over the limit %0d",
        job.name,
        (pending & IRQ_ERROR) != 0,
        oversize
        ));
  wr(REG_IRQ_STATUS, IRQ_ERROR);

  // Cases the test was made for
  foreach (segments[i]) begin
    if (segments[i].dependent && segments[i].address % columns != 0) found["mid-row"] = 1'b1;
    if (segments[i].dependent) found["dependent"] = 1'b1;
    if (segments[i].bytes > job.slice_bytes && job.slice_bytes != 0) found["oversize"] = 1'b1;
    if (!segments[i].dependent && segments[i].address % columns != 0)
      found["mid-row slice"] = 1'b1;
  end
  if (u_sao_mon.params.exists(tag))
    foreach (u_sao_mon.params[tag][i]) begin
      int address = u_sao_mon.addrs[tag][i];
      if (address >= ctus) continue;
      if (u_sao_mon.params[tag][i].merge_left && segment_of[address] != segment_of[address - 1])
        found["merge left across a segment"] = 1'b1;
      if (u_sao_mon.params[tag][i].merge_up &&
          segment_of[address] != segment_of[address - columns])
        found["merge up across a segment"] = 1'b1;
    end
  foreach (wanted[i])
    check(found.exists(wanted[i]), $sformatf("%s: the RTL's segments show %s", job.name, wanted[i]));
endtask

task automatic run_segment_frame(job_t job, string wanted[$]);
  bit model_ok;
  result_t result;
  prepare_job(job, model_ok);
  push_job(job);
  wait_result(result);
  check_frame(job, result, model_ok);
  check_segments(job, result, wanted);
  if (job.slice_bytes != 0) check_ctu_bounds(job.name);
endtask

// Byte-limited dependent segments. The 416x240 pictures take the rough decision only, to keep
// within the test runner's time limit.
task automatic test_segments(string name);
  job_t job;
  string wanted[$];
  bit rough_only = 1'b0;
  case (name)
    "mid-row": begin
      job = default_job("seg-mid-row", "mandelbrot", 416, 240, 1'b0);
      job.slice_bytes = 1400;
      rough_only = 1'b1;
      wanted = '{"mid-row"};
    end
    "small": begin
      job = default_job("seg-small", "mandelbrot", 200, 120, BIT_DEPTH == 10);
      job.slice_bytes = 100;
      wanted = '{"oversize", "mid-row"};
    end
    "merge": begin
      job = default_job("seg-merge", "saorepeat", 320, 192, 1'b0);
      job.slice_bytes = 1100;
      wanted = '{"merge left across a segment", "merge up across a segment"};
    end
    "noise": begin
      job = default_job("seg-noise", "noise", 200, 120, 1'b0);
      job.qp = 22;
      job.slice_bytes = 1400;
      wanted = '{"dependent"};
    end
    "slices": begin
      job = default_job("seg-slices", "testsrc2", 416, 240, 1'b0);
      job.slice_ctus = 10;
      job.slice_bytes = 1000;
      rough_only = 1'b1;
      wanted = '{"mid-row", "mid-row slice"};
    end
    default: begin
      check(1'b0, {"unknown segment case ", name});
      return;
    end
  endcase
  job.rough_only = rough_only;
  job.deblock_disable = 1'b0;
  job.sao_luma = 1'b1;
  job.sao_chroma = 1'b1;
  basic_setup();
  run_segment_frame(job, wanted);
endtask

// Slices that start in mid-row by CTU count, with SAO and deblocking across their edges
task automatic test_slices(string name);
  job_t job;
  string wanted[$] = '{"mid-row slice"};
  bit rough_only = 1'b0;
  case (name)
    "416x240": begin
      job = default_job("slices-416x240", "testsrc2", 416, 240, 1'b0);
      job.slice_ctus = 5;
      rough_only = 1'b1;
    end
    "200x120": begin
      job = default_job("slices-200x120", "mandelbrot", 200, 120, BIT_DEPTH == 10);
      job.slice_ctus = 5;
      job.qp = 27;
      job.beta = 2;
      job.tc = -1;
    end
    "200x120-one": begin
      job = default_job("slices-200x120-one", "mandelbrot", 200, 120, 1'b0);
      job.slice_ctus = 1;
      job.qg_depth = 1;
    end
    default: begin
      check(1'b0, {"unknown slice case ", name});
      return;
    end
  endcase
  job.rough_only = rough_only;
  job.deblock_disable = 1'b0;
  job.sao_luma = 1'b1;
  job.sao_chroma = 1'b1;
  basic_setup();
  run_segment_frame(job, wanted);
endtask

// Work limit on noise, where the plan must drop candidates. Run with +work_limit=1 and
// +work_budget=0, so that the block and the model both take the default budget.
function automatic bit plan_acts(int slot, int ctus);
  for (int i = 0; i < ctus; i++) begin
    string line = jr_tb_model_work(slot, i);
    if (contains(line, " steps ") && !contains(line, " steps 0 ")) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic job_t work_job(string name);
  job_t job;
  case (name)
    "qp0": begin
      job = default_job("work-qp0", "noise", 100, 58, BIT_DEPTH == 10);
      job.qp = 0;
    end
    default: begin
      job = default_job("work-qp22", "noise", 100, 58, 1'b0);
      job.qp = 22;
    end
  endcase
  job.rough_only = 1'b0;
  job.deblock_disable = 1'b0;
  return job;
endfunction

task automatic test_work_limit(string name);
  job_t job = work_job(name);
  check(host.work_budget == 0, $sformatf(
        "%s: run with the default work budget (JOB_WORK_BUDGET %0d)", job.name, host.work_budget), "setup");
  basic_setup();
  run_frame(job);
  check(plan_acts(job.slot, 2), $sformatf("%s: the model's plan drops candidates", job.name), "model-case");
endtask

// A work-limit picture under three memory latencies, ready rates and host delays must give
// one stream and one set of records
task automatic test_work_seeds(string name);
  int latency[3] = '{0, 100, 60};
  int ready[3] = '{100, 70, 25};
  int reader_delay[3] = '{1, 50, 400};
  int first_tag = -1;
  longint unsigned first_start = 0;
  int unsigned first_bytes = 0;

  basic_setup();
  for (int run = 0; run < 3; run++) begin
    job_t job = work_job(name);
    bit model_ok;
    result_t result;
    int tag;
    u_mem.max_latency = latency[run];
    u_mem.ready_percent = ready[run];
    u_mem.valid_percent = ready[run];
    reader_max_delay = reader_delay[run];
    job.name = $sformatf("%s-seeds-%0d", job.name, run);
    prepare_job(job, model_ok);
    if (run == 0)
      check(plan_acts(job.slot, 2), $sformatf("%s: the model's plan drops candidates", job.name), "model-case");
    push_job(job);
    wait_result(result);
    check_frame(job, result, model_ok);
    tag = int'((result.flags & jr_tb_reg("JR_RESULT_TAG_MASK")) >> jr_tb_reg(
        "JR_RESULT_TAG_SHIFT"));
    if (first_tag < 0) begin
      first_tag = tag;
      first_start = stream_search - result.bytes;
      first_bytes = result.bytes;
    end else begin
      check(same_records(tag, first_tag), $sformatf(
            "%s: records equal those of run 0 (latency %0d, ready %0d%%)",
            job.name,
            latency[run],
            ready[run]
            ), "records-same");
      check(result.bytes == first_bytes && jr_tb_stream_compare(
            first_start, stream_search - result.bytes, result.bytes) == 0, $sformatf(
            "%s: stream equals that of run 0 (%0d and %0d bytes)",
            job.name,
            result.bytes,
            first_bytes
            ), "stream-same");
    end
  end
endtask

// Stage 3 of every CTU runs from the loop filter's start on it to the coder's last bin of it,
// less the coder's waits for stream space, as the checker bound into the block counts it. It
// goes into the report of every test, and with +stage3_target a CTU over 6,400 cycles or
// without a figure fails the test.
localparam int STAGE3_TARGET = 6400;

task automatic check_stage3(job_t job, int tag);
  int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
  int over = 0;
  int missing = 0;
  longint worst = 0;
  string line = "";
  for (int addr = 0; addr < ctus; addr++) begin
    int k = tag * 8192 + addr;
    longint cycles = -1;
    if (u_mon.feedback.exists(k) && u_mon.feedback[k].seen) cycles = u_mon.feedback[k].stage3;
    if (cycles < 0) missing++;
    else if (cycles > STAGE3_TARGET) over++;
    if (cycles > worst) worst = cycles;
    line = {line, $sformatf(" %0d", cycles)};
  end
  $fdisplay(report, "%s: stage-3 cycles per CTU, at most %0d, %0d over %0d:%s", job.name,
            worst, over, STAGE3_TARGET, line);
  if ($test$plusargs("stage3_target"))
    check(over == 0 && missing == 0, $sformatf(
          "%s: %0d CTUs over %0d stage-3 cycles and %0d without a figure (worst %0d)",
          job.name,
          over,
          STAGE3_TARGET,
          missing,
          worst
          ), "stage3-cycles");
endtask
