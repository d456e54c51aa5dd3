// Chroma deblocking at QP 51 with large chroma QP offsets, methods of the test class

// At QP 51 a chroma offset above 6 takes qPi past 57, where the limit changes QpC, and a
// negative tc offset keeps the tC index below 53, so the two indices give different tC
function automatic job_t chroma_qp_job(string name, int place, int cb_offset, int cr_offset,
                                       int tc_offset, bit rate_control);
  job_t job = placed_job(name, "testsrc2", 136, 72, 1'b1, place);
  job.qp = 51;
  job.beta = 6;
  job.tc = tc_offset;
  job.cb_offset = cb_offset;
  job.cr_offset = cr_offset;
  job.sao_luma = 1'b1;
  job.sao_chroma = 1'b1;

  // Rate control must raise the slice QP by 12 to reach 51
  if (rate_control) begin
    job.qp = 39;
    job.rc_enable = 1'b1;
    job.two_pass_ctus = 64;
  end
  return job;
endfunction

// Up to four jobs queued back to back, each checked against ffmpeg and the model
task automatic run_chroma_qp_batch(job_t jobs[$]);
  bit model_ok[$];
  result_t result;
  int ctus;
  foreach (jobs[i]) begin
    bit ok;
    longint bits;

    // A target of half the frame's size at QP 51 holds every QG at the top of its range
    if (jobs[i].rc_enable) begin
      model_bits_at_qp(jobs[i], 51, bits);
      jobs[i].target_bits = 32'(bits / 2);
    end
    prepare_job(jobs[i], ok);
    model_ok.push_back(ok);
  end
  foreach (jobs[i]) push_job(jobs[i]);
  foreach (jobs[i]) begin
    wait_result(result);
    check_frame(jobs[i], result, model_ok[i]);
    ctus = ((jobs[i].width + 63) / 64) * ((jobs[i].height + 63) / 64);
    check(result.qp_sum == 32'(51 * ctus), $sformatf(
          "%s: every CTU at QP 51 (QP sum %0d over %0d CTUs)", jobs[i].name, result.qp_sum,
          ctus));
  end
endtask

// +case=fixed codes at a fixed QP 51, +case=rc lets rate control take the QPs there
task automatic test_deblock_chroma(string name);
  bit rate_control = name == "rc";
  job_t batch[$];
  int count = 0;
  if (name != "fixed" && name != "rc") begin
    check(1'b0, {"unknown deblock case ", name});
    return;
  end
  basic_setup();

  // Offsets 12 and 12 with tc -6 first. Then each tc offset from -6 to -1 gets three jobs,
  // in which Cb takes the three offsets from 7 to 12 of one parity and Cr the other three,
  // so every pair of a chroma offset and a tc offset is met by one of the two components.
  batch.push_back(chroma_qp_job($sformatf("chroma-qp-%s-12-12-m6", name), 0, 12, 12, -6,
                                rate_control));
  for (int tc_offset = -6; tc_offset <= -1; tc_offset++) begin
    for (int step = 0; step < 6; step += 2) begin
      int cb_offset = 7 + (tc_offset + 6 + step) % 6;
      int cr_offset = 12 - (tc_offset + 6 + step) % 6;
      batch.push_back(chroma_qp_job($sformatf("chroma-qp-%s-%0d-%0d-m%0d", name, cb_offset,
                                              cr_offset, -tc_offset), batch.size() % 4,
                                    cb_offset, cr_offset, tc_offset, rate_control));
      if (batch.size() == 4) begin
        run_chroma_qp_batch(batch);
        count += batch.size();
        batch.delete();
      end
    end
  end
  if (batch.size() > 0) run_chroma_qp_batch(batch);
  count += batch.size();
  $fdisplay(report, "chroma deblocking at QP 51: %0d jobs", count);
endtask
