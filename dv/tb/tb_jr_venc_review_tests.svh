// Directed tests of the two-lane review cases, methods of the test class

// The text after a field's name in the model's work line of one CTU, empty when missing
function automatic string work_text(int slot, int ctu, string name);
  string line = jr_tb_model_work(slot, ctu);
  string key = {" ", name, " "};
  for (int i = 0; i + key.len() <= line.len(); i++)
  if (line.substr(i, i + key.len() - 1) == key) return line.substr(i + key.len(), line.len() - 1);
  return "";
endfunction

// A field of the model's work line of one CTU, -1 when missing
function automatic int work_field(int slot, int ctu, string name);
  string text = work_text(slot, ctu, name);
  int value = -1;
  if (text == "" || $sscanf(text, "%d", value) != 1) value = -1;
  return value;
endfunction

// The partition that a winning 64x64 CU replaces: CUs, NxN CUs, and quadrant 2's TBs in the
// small and the large lane. Returns 0 when the 64x64 CU does not win.
function automatic bit work_spec64(int slot, int ctu, output int cus, output int nxn,
                                   output int small_tbs, output int large_tbs);
  string text = work_text(slot, ctu, "spec64");
  cus = 0;
  nxn = 0;
  small_tbs = 0;
  large_tbs = 0;
  if (text == "") return 1'b0;
  return $sscanf(text, "%d,%d,%d,%d", cus, nxn, small_tbs, large_tbs) == 4;
endfunction

// A record line that holds 16x16 CUs and 8x8 CUs
function automatic bit mixed_record(string line);
  return contains(line, " 16 2nx2n ") && (contains(line, " 8 2nx2n ") || contains(line, " 8 nxn "));
endfunction

// The RTL's records must hold a CTU of 16x16 and 8x8 CUs
task automatic check_mixed_coverage(string name);
  int hits = 0;
  foreach (u_mon.records[tag])
    foreach (u_mon.records[tag][i]) if (mixed_record(u_mon.records[tag][i])) hits++;
  check(hits > 0, $sformatf("%s: %0d CTUs in the RTL's records hold 16x16 and 8x8 CUs", name, hits
        ), "case-reached");
endtask

// The same job three times, with memory latency up to 0, 100 and 60 cycles and ready and
// valid rates of 100%, 70% and 25%. Every run takes the frame checks and must give the
// records of the first.
task automatic run_memory_seeds(job_t job, bit check_cap = 1'b0);
  int latency[3] = '{0, 100, 60};
  int ready[3] = '{100, 70, 25};
  string name = job.name;
  int first_tag = -1;
  for (int run = 0; run < 3; run++) begin
    bit model_ok;
    result_t result;
    int tag;
    u_mem.max_latency = latency[run];
    u_mem.ready_percent = ready[run];
    u_mem.valid_percent = ready[run];
    job.name = $sformatf("%s-%0d", name, run);
    prepare_job(job, model_ok);
    push_job(job);
    wait_result(result);
    check_frame(job, result, model_ok);
    if (check_cap) check_frame_size(job, result);
    tag =
        int'((result.flags & jr_tb_reg("JR_RESULT_TAG_MASK")) >> jr_tb_reg("JR_RESULT_TAG_SHIFT"));
    if (first_tag < 0) first_tag = tag;
    else
      check(same_records(tag, first_tag), $sformatf(
            "%s: run %0d (latency %0d, ready %0d%%) has the records of run 0",
            name,
            run,
            latency[run],
            ready[run]
            ), "records-same");
  end
endtask

task automatic test_lanes(string name);
  job_t job;
  int   ctus;
  int   hits = 0;
  case (name)
    "order-bits", "order-coder": job = default_job({"lanes-", name}, "interleave", 128, 128, 1'b0);
    "spec64": job = default_job("lanes-spec64", "quadswide", 128, 128, 1'b0);
    "stop64": job = default_job("lanes-stop64", "stop64", 128, 128, 1'b0);
    "win64": begin
      job = default_job("lanes-win64", "checknoise", 256, 192, 1'b0);
      job.qp = 30;
    end
    "quads32": job = default_job("lanes-quads32", "quads", 128, 128, 1'b0);
    "late-bins": begin
      job = default_job("lanes-late-bins", "cornernoise", 256, 64, 1'b0);
      job.qp = 22;
    end
    default: begin
      check(1'b0, {"unknown lanes case ", name});
      return;
    end
  endcase
  job.rough_only = 1'b0;
  job.deblock_disable = 1'b0;
  ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
  basic_setup();

  case (name)
    // A cap at which the model's bit allowance drops TBs; the coder budget comes from
    // +coder_budget
    "order-bits", "order-coder": begin
      if (name == "order-bits") job.cap_bits = 9000;
      run_memory_seeds(job, name == "order-bits");
      for (int ctu = 0; ctu < ctus; ctu++) begin
        int minimal, cycles, limit_drops, room_drops, coder_drops;
        longint bits, bound;
        string line = jr_tb_model_record(job.slot, ctu);
        if (jr_tb_model_allowance(
                job.slot, ctu, minimal, cycles, limit_drops, room_drops, coder_drops, bits, bound
            ) != 0)
          continue;
        if ((name == "order-bits" ? room_drops : coder_drops) > 0 && mixed_record(line)) hits++;
      end
      check(hits > 0, $sformatf(
            "%s: the model drops TBs in %0d CTUs that hold 16x16 and 8x8 CUs", job.name, hits), "case-reached");
      check_mixed_coverage(job.name);
    end
    "spec64": begin
      run_memory_seeds(job);
      for (int ctu = 0; ctu < ctus; ctu++) begin
        int cus, nxn, small_tbs, large_tbs;
        if (work_spec64(
                job.slot, ctu, cus, nxn, small_tbs, large_tbs
            ) && small_tbs > 0 && large_tbs > 0)
          hits++;
      end
      check(hits > 0, $sformatf(
            "%s: %0d CTUs where the 64x64 CU wins over a quadrant 2 with TBs in both lanes",
            job.name,
            hits
            ), "case-reached");
      check_coverage("64");
    end
    // The model without early termination first, into a slot of its own, then the runs with it
    "stop64": begin
      job_t reference = job;
      bit   model_ok;
      reference.slot = 3;
      reference.name = "lanes-stop64-reference";
      jr_tb_model_early_stop(0);
      prepare_job(reference, model_ok);
      jr_tb_model_early_stop(1);
      run_memory_seeds(job);
      check(jr_tb_model_same(job.slot, reference.slot) == 0, $sformatf(
            "%s: the model's stream, reconstruction and records are the same with early termination off",
            job.name
            ), "model-same");
      for (int ctu = 0; ctu < ctus; ctu++) if (work_field(job.slot, ctu, "unexempt64") == 1) hits++;
      check(hits > 0, $sformatf(
            "%s: %0d CTUs whose 64x64 decision would change if the shared candidates stopped",
            job.name,
            hits
            ), "case-reached");
      jr_tb_model_early_stop(0);
    end
    "win64": begin
      run_frame(job);
      for (int ctu = 0; ctu < ctus; ctu++) begin
        int cus, nxn, small_tbs, large_tbs;
        if (work_spec64(job.slot, ctu, cus, nxn, small_tbs, large_tbs) && nxn == 64) hits++;
      end
      check(hits > 0, $sformatf(
            "%s: %0d CTUs where the 64x64 CU wins over quadrants of 64 NxN CUs", job.name, hits), "case-reached");
      check_coverage("64");
    end
    "quads32": begin
      run_frame(job);
      check_coverage("cutoff");
    end
    // Every CTU in the stage-2 profile belongs to this job, as it is the only frame run. The
    // noise quadrant holds most of the bins, and stage 2 then closes most of a coder run after
    // that quadrant's last reconstruction. The coder share keeps out CTUs of a few hundred
    // coder cycles, which any CTU's close after its last reconstruction would cover.
    "late-bins": begin
      int rollbacks = 0;
      string figures = "";
      run_frame(job);
      for (int ctu = 0; ctu < ctus; ctu++) if (work_text(job.slot, ctu, "spec64") != "-") rollbacks++;
      check(rollbacks == 0, $sformatf(
            "%s: %0d of %0d CTUs roll a 64x64 CU back in the model", job.name, rollbacks, ctus),
            "case-reached");
      foreach (u_s2_profile.profiles[k]) begin
        int last_rec = -1;
        int stage2 = (u_mon.stages[3].exists(k) && u_mon.stages[3][k].seen) ?
            int'(u_mon.stages[3][k].cycles) : -1;
        int coder = (u_mon.feedback.exists(k) && u_mon.feedback[k].seen) ?
            u_mon.feedback[k].cycles : -1;
        for (int q = 0; q < 4; q++)
          if (u_s2_profile.profiles[k].rec_last[q] > last_rec)
            last_rec = u_s2_profile.profiles[k].rec_last[q];
        if (last_rec >= 0 && last_rec == u_s2_profile.profiles[k].rec_last[3] && coder > 0 &&
            coder >= stage2 / 4 && stage2 - last_rec >= coder / 2)
          hits++;
        figures = {figures, $sformatf(", CTU %0d stage 2 %0d last reconstruction %0d coder %0d",
                                      k % 8192, stage2, last_rec, coder)};
      end
      check(hits > 0, $sformatf(
            "%s: %0d CTUs with coder cycles of a quarter of their stage-2 cycles or more close at least half their coder cycles after quadrant 3's last reconstruction%s",
            job.name, hits, figures), "case-reached");
    end
    default: ;
  endcase
endtask
