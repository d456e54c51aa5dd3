// Rate-control test sequences of tb_jr_venc, methods of its test class

// Frame bits of the model at a fixed QP, with rate control off
task automatic model_bits_at_qp(job_t job, int qp, output longint bits);
  int status;
  status = jr_tb_source_load(job.slot, source_path(job), job.frame, job.width, job.height,
                             int'(job.p010), job.src_luma, job.src_chroma, job.src_stride);
  if (status == 0)
    status = jr_tb_model_run(
        job.slot,
        qp,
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
        0,
        0,
        job.target_bits,
        job.cap_bits
    );
  bits = (status == 0) ? 8 * longint'(jr_tb_model_stream_bytes(job.slot)) : -1;
  check(bits > 0, $sformatf("%s: model size at QP %0d for the target", job.name, qp), "model-size");
endtask

// Target halfway between the model's sizes at two neighbouring QPs, so that no single frame
// QP meets it
task automatic set_target(ref job_t job, input int qp);
  longint bits_low;
  longint bits_high;
  model_bits_at_qp(job, qp, bits_high);
  model_bits_at_qp(job, qp + 1, bits_low);
  job.target_bits = 32'((bits_high + bits_low) / 2);
endtask

function automatic job_t rc_job(string name, string source, int width, int height, bit p010);
  job_t job = default_job(name, source, width, height, p010);
  job.rough_only = 1'b0;
  job.deblock_disable = 1'b0;
  job.rc_enable = 1'b1;
  job.two_pass_ctus = 64;
  return job;
endfunction

task automatic rc_setup();
  wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
  ring_setup(32'h4000_0000, 1 << 20);
  reader_on = 1'b1;
endtask

// Every test size of one picture and format at a high and a low target, cap 12.5% above.
// The coder floor holds noise at QP 51, so noise also runs its own size at QP 51 as a target,
// one at which the floor and rate control agree.
task automatic test_frame_sizes();
  string source = "testsrc2";
  string format = "nv12";
  int widths[4] = '{64, 100, 200, 416};
  int heights[4] = '{64, 58, 120, 240};
  int target_qps[$] = '{26, 36};
  bit p010;
  void'($value$plusargs("source=%s", source));
  void'($value$plusargs("format=%s", format));
  p010 = (format == "p010");
  if (p010 && BIT_DEPTH == 8) begin
    check(1'b0, "sizes: P010 needs a 10-bit build");
    return;
  end
  if (source == "noise") target_qps.push_back(51);
  rc_setup();
  foreach (widths[i]) begin
    foreach (target_qps[t]) begin
      job_t job = rc_job($sformatf("%s-%0dx%0d-%s-q%0d", source, widths[i], heights[i], format,
                                   target_qps[t]), source, widths[i], heights[i], p010);
      if (target_qps[t] == 51) begin
        longint bits;
        job.qp = 51;
        model_bits_at_qp(job, 51, bits);
        job.target_bits = 32'(bits);
      end else begin
        set_target(job, target_qps[t]);
      end
      job.cap_bits = job.target_bits + job.target_bits / 8;
      run_frame(job);
    end
  end
endtask

// Cap below the model's size at the highest QP that rate control may use (job QP + 12), so
// that only the hard bit allowance of stage 2 can keep the frame within it
task automatic set_tight_cap(ref job_t job);
  longint bits;
  model_bits_at_qp(job, job.qp + 12 > 51 ? 51 : job.qp + 12, bits);
  job.cap_bits = 32'(bits * 9 / 10);
  job.target_bits = 2 * job.cap_bits;
endtask

// z-order index of the 16x16 block at (x, y) inside its CTU
function automatic int block16(int x, int y);
  int z = 0;
  for (int bit_index = 0; bit_index < 2; bit_index++) begin
    z |= ((x / 16 >> bit_index) & 1) << (2 * bit_index);
    z |= ((y / 16 >> bit_index) & 1) << (2 * bit_index + 1);
  end
  return z;
endfunction

// Counts, in the RTL's records and QG QPs, the 64x64 CUs of CTUs whose QG QPs differ and
// the CUs at a QG start without cu_qp_delta whose QpY is not their QG's QP
task automatic check_qg_coverage(job_t job);
  int group_size = 64 >> job.qg_depth;
  int wide_hits = 0;
  int flat_hits = 0;
  foreach (u_mon.records[tag]) begin
    foreach (u_mon.records[tag][i]) begin
      string line = u_mon.records[tag][i];
      int address;
      int key;
      bit differ = 1'b0;
      logic [QG_PER_CTU-1:0][QP_W-1:0] qg_qp;
      void'($sscanf(line, "ctu %d", address));
      key = tag * 8192 + address;
      if (!u_mon.feedback.exists(key)) continue;
      qg_qp = u_mon.feedback[key].qg_qp;
      for (int q = 1; q < QG_PER_CTU; q++) if (qg_qp[q] != qg_qp[0]) differ = 1'b1;
      for (int at = 0; at + 5 <= line.len(); at++) begin
        if (line.substr(at, at + 4) == "| cu ") begin
          int x;
          int y;
          int size;
          int qpy;
          string delta;
          int next = at + 5;
          while (next + 5 <= line.len() && line.substr(next, next + 4) != "| cu ") next++;
          void'($sscanf(line.substr(at, next - 1), "| cu %d %d %d", x, y, size));
          for (int field = at; field + 5 <= next; field++)
          if (line.substr(field, field + 4) == " qpy ")
            void'($sscanf(line.substr(field, next - 1), " qpy %d dqp %s", qpy, delta));
          if (size == 64 && differ) wide_hits++;
          if (x % group_size == 0 && y % group_size == 0 && delta == "-" &&
              int'(qg_qp[block16(x, y)]) != qpy)
            flat_hits++;
        end
      end
    end
  end
  check(wide_hits > 0, $sformatf("coverage: %0d 64x64 CUs in CTUs with differing QG QPs",
                                 wide_hits), "case-reached");
  check(flat_hits > 0, $sformatf(
        "coverage: %0d CUs without cu_qp_delta at a QG start, off their QG's QP", flat_hits), "case-reached");
endtask

// Every coded CTU against the bound of its REC_CTU word. The coder reports its size before
// emulation prevention, so we charge it the 3/2 factor of the bound, which can only overstate
// what emulation prevention adds.
task automatic check_ctu_bounds(string name);
  int checked = 0;
  int over = 0;

  foreach (u_mon.bounds[k]) begin
    longint bits;
    if (!u_mon.feedback.exists(k) || !u_mon.feedback[k].seen) continue;
    bits = longint'(u_mon.feedback[k].bits);
    checked++;
    if (3 * bits > 2 * u_mon.bounds[k]) begin
      if (over < 3)
        $display("  CTU %0d of frame %0d: %0d bits, %0d with the 3/2 factor, bound %0d",
                 k % 8192, k / 8192, bits, (3 * bits + 1) / 2, u_mon.bounds[k]);
      over++;
    end
  end
  check(checked > 0, $sformatf("%s: %0d coded CTUs checked against their bound", name, checked), "ctu-bound");
  check(over == 0, $sformatf("%s: %0d CTUs code more bits than their REC_CTU bound", name, over), "ctu-bound");
endtask

// The model's allowance bounds and drops, and the coder and loop-filter cycles of every CTU
// that the RTL coded. With bits_kept the bit allowance must have dropped nothing.
task automatic check_allowances(job_t job, bit bits_kept, bit must_act);
  int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
  int minimal_count = 0;
  int limit_total = 0;
  int room_total = 0;
  int coder_total = 0;
  int over_bound = 0;
  int missing = 0;
  int slow = 0;
  int worst_cycles = 0;
  int coded_tag = 0;
  int room_missing = 0;
  int room_checked = 0;
  int room_wrong = 0;

  for (int addr = 0; addr < ctus; addr++) begin
    int minimal;
    int cycles;
    int limit_drops;
    int room_drops;
    int coder_drops;
    longint bits;
    longint bound;
    if (jr_tb_model_allowance(job.slot, addr, minimal, cycles, limit_drops, room_drops,
                              coder_drops, bits, bound) != 0) begin
      missing++;
      continue;
    end
    minimal_count += minimal;
    limit_total += limit_drops;
    room_total += room_drops;
    coder_total += coder_drops;
    if (bits > bound) over_bound++;
    if (cycles > worst_cycles) worst_cycles = cycles;
  end

  // The stage-3 figure is still two counts, the loop filter's and the coder's
  foreach (u_mon.feedback[k])
    if (u_mon.feedback[k].seen && u_mon.feedback[k].cycles > 6400) begin
      $display("  CTU %0d of frame %0d: %0d coder cycles", k % 8192, k / 8192,
               u_mon.feedback[k].cycles);
      slow++;
    end
  foreach (u_mon.stages[4][k])
    if (u_mon.stages[4][k].seen && u_mon.stages[4][k].cycles > 6400) begin
      $display("  CTU %0d of frame %0d: %0d loop-filter cycles", k % 8192, k / 8192,
               u_mon.stages[4][k].cycles);
      slow++;
    end

  // The allowance that rate control handed stage 2 with each CTU of the coded pass, the
  // latest frame of the test, against the model's room
  foreach (u_mon.feedback[k]) if (k / 8192 > coded_tag) coded_tag = k / 8192;
  for (int addr = 0; addr < ctus; addr++) begin
    string line = jr_tb_model_work(job.slot, addr);
    int key = coded_tag * 8192 + addr;
    longint room;
    longint allowance;
    int at = -1;
    for (int i = 0; i + 6 <= line.len(); i++)
      if (line.substr(i, i + 5) == " room ") begin
        at = i;
        break;
      end
    if (at < 0 || !u_mon.feedback.exists(key)) begin
      room_missing++;
      continue;
    end
    if ($sscanf(line.substr(at, line.len() - 1), " room %d allowance %d", room, allowance) != 2)
      continue;
    room_checked++;
    if (longint'(u_mon.feedback[key].allowance) != allowance) begin
      if (room_wrong < 3)
        $display("  CTU %0d: allowance %0d from rate control, model %0d (room %0d)", addr,
                 u_mon.feedback[key].allowance, allowance, room);
      room_wrong++;
    end
  end
  check(room_missing == 0, $sformatf("%s: %0d CTUs without a room report or a rate-control set",
                                     job.name, room_missing), "allowance");
  check(room_wrong == 0, $sformatf("%s: %0d of %0d allowances differ from the model's", job.name,
                                   room_wrong, room_checked), "allowance");

  $display("%s: model drops %0d by the CTU limit, %0d by the frame room, %0d by the coder budget, %0d minimal CTUs, at most %0d coder cycles",
           job.name, limit_total, room_total, coder_total, minimal_count, worst_cycles);
  check(missing == 0, $sformatf("%s: %0d CTUs without allowance fields in the model's report",
                                job.name, missing), "allowance");
  check(over_bound == 0, $sformatf("%s: %0d CTUs code more bits than their model bound",
                                   job.name, over_bound), "model-bound");
  check_ctu_bounds(job.name);
  if (bits_kept)
    check(limit_total + room_total + minimal_count == 0, $sformatf(
          "%s: the bit allowance keeps every residual", job.name), "allowance-keeps");
  if (must_act)
    check(limit_total + room_total + coder_total + minimal_count > 0, $sformatf(
          "coverage: the allowances act in %s", job.name), "case-reached");
  check(slow == 0, $sformatf("%s: %0d CTU figures over 6,400 coder or loop-filter cycles",
                             job.name, slow), "coder-cycles");
endtask

// Every CTU of the first pass must have handed its SAO set over and seen it dropped, so that
// the second pass's sets were compared with the model CTU by CTU
task automatic check_first_pass_sao(job_t job);
  int ctus = ((job.width + 63) / 64) * ((job.height + 63) / 64);
  check(u_sao_mon.first_pass_sets == ctus, $sformatf(
        "%s: %0d SAO sets of the first pass seen, %0d CTUs", job.name, u_sao_mon.first_pass_sets,
        ctus), "sao-first-pass");
endtask

// Rate-control cases, each against the decoder and the model
task automatic test_rc(string name);
  job_t job;
  case (name)
    "tight-416x240": begin
      job = rc_job("rc-tight-416x240", "testsrc2", 416, 240, 1'b0);
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
      set_tight_cap(job);
    end
    "tight-200x120": begin
      job = rc_job("rc-tight-200x120", "mandelbrot", 200, 120, BIT_DEPTH == 10);
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
      set_tight_cap(job);
    end
    "tight-nxn": begin
      job = rc_job("rc-tight-nxn", "nxnlast", 416, 240, 1'b0);
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
      set_tight_cap(job);
    end
    // Rate control can go no higher than job QP + 12, so noise codes at QP 22 with a target
    // of its own size at that QP
    "noise-qp22": begin
      longint bits;
      job = rc_job("rc-noise-qp22", "noise", 416, 240, 1'b0);
      job.qp = 10;
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
      model_bits_at_qp(job, 22, bits);
      job.target_bits = 32'(bits);
      job.cap_bits = 32'(bits + bits / 8);
    end
    "coder-qp0", "coder-qp22": begin
      bit qp0 = name == "coder-qp0";
      job = rc_job({"rc-", name}, "noise", qp0 ? 200 : 416, qp0 ? 120 : 240,
                   qp0 && BIT_DEPTH == 10);
      job.rc_enable = 1'b0;
      job.two_pass_ctus = 0;
      job.qp = qp0 ? 0 : 22;
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
    end
    "qg1-allow", "qg2-allow": begin
      job = rc_job({"rc-", name}, "testsrc2", 416, 240, 1'b0);
      job.qg_depth = (name == "qg1-allow") ? 1 : 2;
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
      set_target(job, 32);
      job.cap_bits = job.target_bits * 7 / 10;
    end
    "noise-qp0": begin
      job = rc_job("rc-noise-qp0", "noise", 200, 120, BIT_DEPTH == 10);
      job.qp = 0;
      job.target_bits = 32'hFFFF_0000;
      job.cap_bits = 0;
    end
    "one-pass": begin
      job = rc_job("rc-one-pass", "testsrc2", 416, 240, 1'b0);
      job.two_pass_ctus = 0;
      set_target(job, 30);
      job.cap_bits = job.target_bits * 2;
    end
    // Two passes with SAO on, so that the SAO sets of the first pass reach the SAO monitor
    "sao-two-pass": begin
      job = rc_job("rc-sao-two-pass", "mandelbrot", 200, 120, BIT_DEPTH == 10);
      job.sao_luma = 1'b1;
      job.sao_chroma = 1'b1;
      set_target(job, 30);
      job.cap_bits = job.target_bits * 2;
    end
    "slices": begin
      job = rc_job("rc-slices", "mandelbrot", 200, 120, 1'b0);
      job.slice_ctus = 3;
      job.qg_depth = 1;
      set_target(job, 30);
      job.cap_bits = job.target_bits + job.target_bits / 8;
    end
    // A single pass, so that the first three CTUs carry no frame offset and the SATD
    // offsets alone set the QG QPs
    "qg1", "qg2": begin
      job = rc_job({"rc-", name}, "qgmix", 136, 72, name == "qg2" && BIT_DEPTH == 10);
      job.qg_depth = (name == "qg1") ? 1 : 2;
      job.qp = (name == "qg1") ? 32 : 37;
      job.two_pass_ctus = 0;
      job.target_bits = 2000;
      job.cap_bits = 0;
    end
    default: begin
      check(1'b0, {"unknown rate-control case ", name});
      return;
    end
  endcase
  rc_setup();
  run_frame(job);
  if (name == "sao-two-pass") check_first_pass_sao(job);
  if (name == "qg1" || name == "qg2" || name == "qg1-allow" || name == "qg2-allow")
    check_qg_coverage(job);
  case (name)
    "noise-qp22": check_allowances(job, 1'b1, 1'b0);
    "coder-qp0", "coder-qp22", "qg1-allow", "qg2-allow": check_allowances(job, 1'b0, 1'b1);
    "tight-416x240", "tight-200x120", "tight-nxn": check_allowances(job, 1'b0, 1'b1);
    default: ;
  endcase
endtask
