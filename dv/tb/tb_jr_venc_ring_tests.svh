// Write slave behaviours and stream ring geometries

// Memory just outside the ring must keep its fill
localparam int RING_GUARD = 256;

task automatic fill_ring_guards();
  jr_tb_mem_fill(ring_base - RING_GUARD, RING_GUARD, 'hA5);
  jr_tb_mem_fill(ring_base + ring_size, RING_GUARD, 'hA5);
endtask

task automatic check_ring_guards(string what);
  int below = jr_tb_guard_check(ring_base - RING_GUARD, RING_GUARD, 0, 0, 'hA5);
  int above = jr_tb_guard_check(ring_base + ring_size, RING_GUARD, 0, 0, 'hA5);
  check(below == 0 && above == 0, $sformatf(
        "%s: %0d bytes before the ring at %h and %0d after its %0d bytes written", what, below,
        ring_base, above, ring_size));
endtask

function automatic job_t ring_job(string name, string source, int width, int height);
  job_t job = default_job(name, source, width, height, 1'b0);
  job.qp = 30;
  return job;
endfunction

// A frame whose result never came is reported once instead of failing every frame check,
// and the frames after it are not run
task automatic finish_ring_frame(job_t job, bit model_ok, bit take_frame, output bit done);
  result_t result;
  logic [31:0] wptr;
  int unsigned used;

  wait_result(result);
  done = (result.flags & RESULT_VALID) != 0;
  if (!done) begin
    rd(REG_RING_WPTR, wptr);
    check(1'b0, $sformatf("%s: no result, RING_WPTR %0d, RING_RPTR %0d, RING_SIZE %0d", job.name,
                          wptr, ring_rptr, ring_size));
    return;
  end

  // Whole-frame software takes the frame only once its result is there
  if (take_frame) begin
    rd(REG_RING_WPTR, wptr);
    used = (wptr + ring_size - ring_rptr) % ring_size;
    check(used == result.bytes, $sformatf(
          "%s: %0d bytes in the ring at the result, RESULT_BYTES %0d", job.name, used,
          result.bytes));
    take_bytes(used);
  end

  check_frame(job, result, model_ok);
  rd(REG_RING_WPTR, wptr);
  check(wptr < ring_size, $sformatf(
        "%s: RING_WPTR %0d inside a ring of %0d bytes", job.name, wptr, ring_size));
endtask

task automatic run_ring_frame(job_t job, output bit done);
  bit model_ok;
  prepare_job(job, model_ok);
  push_job(job);
  finish_ring_frame(job, model_ok, 1'b0, done);
endtask

// One job with reconstruction writes under the write slave of +axi_write. The wait-w slave
// has every other READY high, and +aw_ready=N gives its AWREADY gaps so that whole bursts of
// data can arrive ahead of their address. The result is awaited past the watchdog, so that a
// hang ends there with the write channel's state.
task automatic test_axi_slave();
  job_t job = ring_job("axi", "testsrc2", 64, 64);
  bit model_ok;
  result_t result;
  string leftovers;

  $display("  write slave %s", u_mem.write_mode_name);
  if (u_mem.write_mode_name == "wait-w") begin
    u_mem.ready_percent = 100;
    u_mem.max_latency = 10;
    void'($value$plusargs("aw_ready=%d", u_mem.aw_ready_percent));
  end
  u_mem.stream_order = 1'b1;
  wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
  ring_setup(32'h4000_0000, 1 << 20);
  reader_on = 1'b1;
  prepare_job(job, model_ok);
  push_job(job);
  wait_result(result, 64'd1 << 40);
  check_frame(job, result, model_ok);
  check(u_mem.write_bursts > 0, $sformatf("%0d write bursts taken", u_mem.write_bursts));

  wait_cycles(200);
  leftovers = u_mem.write_leftovers();
  check(leftovers == "", {"write channel empty after the frame ", leftovers});
  $display("  write slave %s: AWVALID waited %0d cycles for WVALID, %0d for an open burst; %0d W beats came before their address, %0d waited for it; %0d addresses taken with WVALID low",
           u_mem.write_mode_name, u_mem.aw_waits_for_w, u_mem.aw_waits_for_open,
           u_mem.w_beats_ahead, u_mem.w_waits_for_aw, u_mem.aw_released);
endtask

// Stream ring cases, each with the ring geometry from +ring_size or +ring_spare:
//   stream  software takes every byte as RING_WPTR moves (+reader_delay=N between polls)
//   frames  software takes a whole frame only after its result entry, in a ring that holds
//           one frame and +ring_spare bytes
//   resize  the ring is moved and made smaller than RING_WPTR between two frames
//   refuse  rings below 32 bytes or off 16 bytes refuse the push, and a 32-byte ring works
task automatic test_ring(string name);
  int unsigned size = 0;
  int spare = 24;
  int delay = reader_max_delay;
  logic [31:0] base = 32'h5000_0000;
  bit done = 1'b1;

  void'($value$plusargs("ring_size=%d", size));
  void'($value$plusargs("ring_spare=%d", spare));
  void'($value$plusargs("reader_delay=%d", delay));
  reader_max_delay = delay;
  u_mem.stream_order = 1'b1;
  wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);

  case (name)
    "stream": begin
      job_t jobs[2];
      if (size == 0) begin
        check(1'b0, "the stream case needs +ring_size");
        return;
      end
      jobs[0] = ring_job("ring-first", "testsrc2", 64, 64);
      jobs[1] = ring_job("ring-second", "mandelbrot", 72, 40);
      jobs[1].slot = 1;
      jobs[1].src_luma = 32'h1100_0000;
      jobs[1].src_chroma = 32'h1108_0000;
      jobs[1].rec_luma = 32'h2100_0000;
      jobs[1].rec_chroma = 32'h2108_0000;
      ring_setup(base, size);
      u_mem.stream_next = longint'(ring_base);
      fill_ring_guards();
      reader_on = 1'b1;
      foreach (jobs[i]) if (done) run_ring_frame(jobs[i], done);
      check_ring_guards(name);
    end

    // Three frames of one job, so every frame after the first starts where the last ended
    "frames": begin
      job_t job = ring_job("ring-frame", "testsrc2", 64, 64);
      bit model_ok;
      int bytes;
      prepare_job(job, model_ok);
      bytes = jr_tb_model_stream_bytes(job.slot);
      size = bytes + spare;
      if (size % 16 == 0) size++;
      $display("  frame of %0d bytes in a ring of %0d", bytes, size);
      ring_setup(base, size);
      u_mem.stream_next = longint'(ring_base);
      fill_ring_guards();
      reader_on = 1'b0;
      for (int frame = 0; frame < 3 && done; frame++) begin
        job.name = $sformatf("ring-frame%0d", frame);
        if (frame > 0) prepare_job(job, model_ok);
        push_job(job);
        finish_ring_frame(job, model_ok, 1'b1, done);
      end
      check_ring_guards(name);
    end

    // Software sets RING_RPTR to what RING_WPTR reads once the ring is written
    "resize": begin
      job_t first = ring_job("ring-before", "testsrc2", 64, 64);
      job_t second = ring_job("ring-after", "testsrc2", 64, 64);
      logic [31:0] wptr;
      if (size == 0) size = 512;
      ring_setup(base, 8192);
      reader_on = 1'b1;
      run_ring_frame(first, done);
      if (!done) return;
      ring_drain();
      reader_on = 1'b0;
      rd(REG_RING_WPTR, wptr);
      check(wptr >= size, $sformatf(
            "first frame leaves RING_WPTR at %0d, at or past the new size %0d", wptr, size));

      ring_base = 32'h6000_0000;
      ring_size = size;
      u_mem.set_ring_bounds(ring_base, ring_size);
      u_mem.stream_next = longint'(ring_base);
      fill_ring_guards();
      wr(REG_RING_BASE, ring_base);
      wr(REG_RING_SIZE, ring_size);
      rd(REG_RING_WPTR, wptr);
      check(wptr == 0, $sformatf("RING_WPTR %0d after RING_BASE and RING_SIZE were written",
                                 wptr));
      ring_rptr = wptr;
      wr(REG_RING_RPTR, ring_rptr);
      ring_origin = jr_tb_stream_size() - longint'(wptr % ring_size);
      stream_search = jr_tb_stream_size();
      reader_on = 1'b1;
      run_ring_frame(second, done);
      check_ring_guards(name);
    end

    // The reader stays off while the ring is refused, since it wraps at RING_SIZE
    "refuse": begin
      job_t job = ring_job("ring-refuse", "testsrc2", 64, 64);
      bit model_ok;
      int unsigned sizes[3] = '{0, 16, 31};
      logic [31:0] status_mask = jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_QUEUE_MASK");
      prepare_job(job, model_ok);
      reader_on = 1'b0;
      foreach (sizes[i]) begin
        wr(REG_RING_BASE, base);
        wr(REG_RING_SIZE, sizes[i]);
        push_job(job, 1'b1);
        expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_RING"), $sformatf(
                   "JOB_REFUSE with RING_SIZE %0d", sizes[i]));
        expect_status(status_mask, 0, $sformatf("push refused with RING_SIZE %0d", sizes[i]));
      end
      wr(REG_RING_BASE, base + 8);
      wr(REG_RING_SIZE, 256);
      push_job(job, 1'b1);
      expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_RING"), "JOB_REFUSE with RING_BASE off 16 bytes"
                 );
      expect_status(status_mask, 0, "push refused with RING_BASE off 16 bytes");
      wait_cycles(2000);
      check(u_mem.read_bursts == 0 && u_mem.write_bursts == 0, $sformatf(
            "no memory traffic from refused jobs (%0d reads, %0d writes)", u_mem.read_bursts,
            u_mem.write_bursts));

      ring_setup(base, 32);
      u_mem.stream_next = longint'(ring_base);
      fill_ring_guards();
      reader_max_delay = 0;
      reader_on = 1'b1;
      push_job(job);
      finish_ring_frame(job, model_ok, 1'b0, done);
      check_ring_guards(name);
    end

    default: check(1'b0, {"unknown ring case ", name});
  endcase
endtask
