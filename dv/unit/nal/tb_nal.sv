// NAL packer tests: headers decoded by ffmpeg, emulation prevention, ring wrap,
// ring-full backpressure, small and odd-sized rings, ring moves, 4 KB splits and abort
module tb_nal;
  import jr_pkg::*;

  import "DPI-C" function int nal_min_slice(
    input int qp,
    input int ctus,
    input int sao_luma,
    input int sao_chroma
  );
  import "DPI-C" function int nal_min_segment(
    input int qp,
    input int slice_start,
    input int first,
    input int count,
    input int sao_luma,
    input int sao_chroma
  );
  import "DPI-C" function int ref_byte(input int i);

  localparam int WATCHDOG = 3_000_000;
  localparam int MEM_BYTES = 65536;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int limits[2] = '{6, 1000};

  int passed = 0;
  int failed = 0;

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) $fatal(1, "stopped at the first mismatch");
  end

  int seed = 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL: %s", what);
    end
  endtask

  jr_cfg_t cfg;
  logic frame_start = 1'b0;
  logic abort = 1'b0;
  logic tok_valid = 1'b0;
  logic tok_ready;
  jr_tok_t tok;
  logic [31:0] seg_bytes;
  logic aw_valid;
  logic aw_ready;
  jr_aw_t aw;
  logic w_valid;
  logic w_ready;
  jr_w_t w;
  logic b_valid = 1'b0;
  logic b_ready;
  logic [1:0] b_resp = 2'b00;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [AXI_ADDR_W-1:0] ring_size;
  logic [AXI_ADDR_W-1:0] ring_rptr = '0;
  logic ring_set = 1'b0;
  logic [AXI_ADDR_W-1:0] ring_wptr;
  logic [31:0] frame_bytes;
  logic [31:0] frame_offset;
  logic oversize_seg;
  logic err_write;
  logic nal_idle;

  jr_nal #(
      .BIT_DEPTH(10)
  ) u_nal (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_frame_start (frame_start),
      .i_abort       (abort),
      .i_tok_valid   (tok_valid),
      .o_tok_ready   (tok_ready),
      .i_tok         (tok),
      .o_seg_bytes   (seg_bytes),
      .o_aw_valid    (aw_valid),
      .i_aw_ready    (aw_ready),
      .o_aw          (aw),
      .o_w_valid     (w_valid),
      .i_w_ready     (w_ready),
      .o_w           (w),
      .i_b_valid     (b_valid),
      .o_b_ready     (b_ready),
      .i_b_resp      (b_resp),
      .i_ring_base   (ring_base),
      .i_ring_size   (ring_size),
      .i_ring_rptr   (ring_rptr),
      .i_ring_set    (ring_set),
      .o_ring_wptr   (ring_wptr),
      .o_frame_bytes (frame_bytes),
      .o_frame_offset(frame_offset),
      .o_oversize_seg(oversize_seg),
      .o_err_write   (err_write),
      .o_idle        (nal_idle)
  );

  // Memory model. Beats are matched to addresses in order, so data may come
  // first. With slave_waits_w set, AWREADY waits for WVALID, or for the whole
  // burst of the address it holds. Every strobed byte must fall inside the
  // ring, and the host may read only bytes written since it last read them.
  byte unsigned mem[MEM_BYTES];
  bit written[MEM_BYTES];
  int aw_q_addr[$];
  int aw_q_len[$];
  jr_w_t w_q[$];
  int w_q_bursts = 0;
  int b_pending[$];
  int bursts = 0;
  int split_4k_seen = 0;
  int wrap_seen = 0;
  int odd_end_seen = 0;
  int short_bursts = 0;
  int early_beats = 0;
  int ready_percent = 70;
  int host_period = 1;
  bit host_hold = 1'b0;
  bit slave_waits_w = 1'b0;
  int err_inject = 0;
  logic aw_gap_r = 1'b1;
  logic w_gap_r = 1'b1;

  assign aw_ready = rst_n && (slave_waits_w ? (w_valid || w_q_bursts > 0) : !aw_gap_r);
  assign w_ready  = rst_n && !w_gap_r;

  task automatic write_burst();
    int a;
    int len;
    a   = aw_q_addr.pop_front();
    len = aw_q_len.pop_front();
    for (int beat = 0; beat < len; beat++) begin
      jr_w_t b;
      b = w_q.pop_front();
      check(b.last == (beat == len - 1), "last beat flag");
      for (int i = 0; i < 16; i++) begin
        if (b.strb[i]) begin
          int byte_addr;
          byte_addr = a + 16 * beat + i;
          check(byte_addr >= int'(ring_base) && byte_addr < int'(ring_base + ring_size), $sformatf(
                "stream byte at 0x%0h outside the ring at 0x%0h of %0d bytes",
                byte_addr,
                ring_base,
                ring_size
                ));
          if (byte_addr >= 0 && byte_addr < MEM_BYTES) begin
            check(!written[byte_addr], $sformatf(
                  "byte at 0x%0h written before it was read", byte_addr));
            mem[byte_addr] = b.data[8*i+:8];
            written[byte_addr] = 1'b1;
          end
        end
      end
    end
    w_q_bursts--;
    b_pending.push_back($urandom_range(12, 2));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      aw_gap_r <= ($urandom_range(99) >= ready_percent);
      w_gap_r  <= ($urandom_range(99) >= ready_percent);
      if (w_valid && w_ready) begin
        if (aw_q_addr.size() == 0 || (aw_valid && aw_ready)) early_beats++;
        w_q.push_back(w);
        if (w.last) w_q_bursts++;
      end
      if (aw_valid && aw_ready) begin
        int a;
        int len;
        int ring_end;
        a = int'(aw.addr);
        len = int'(aw.len) + 1;
        ring_end = int'(ring_base + ring_size);
        aw_q_addr.push_back(a);
        aw_q_len.push_back(len);
        bursts++;
        if (len < 16) short_bursts++;
        check(((a & 4095) + len * 16) <= 4096, "burst within 4 KB");
        check(a[3:0] == 0 && a >= int'(ring_base) && a + (len - 1) * 16 < ring_end,
              "every beat of the burst starts inside the ring");
        if (((a + len * 16) & 4095) == 0) split_4k_seen++;
        if (a + len * 16 >= ring_end) wrap_seen++;
        if (a + len * 16 > ring_end) odd_end_seen++;
      end
      while (aw_q_addr.size() > 0 && w_q_bursts > 0) write_burst();
      b_valid <= 1'b0;
      if (b_pending.size() > 0) begin
        if (b_pending[0] == 0 && !b_valid) begin
          void'(b_pending.pop_front());
          b_valid <= 1'b1;
          b_resp  <= (err_inject != 0) ? 2'b10 : 2'b00;
        end else if (b_pending[0] > 0) begin
          b_pending[0]--;
        end
      end
    end
  end

  // Host: reads the ring up to the write pointer, a few bytes at a time
  byte unsigned stream[$];
  int host_count = 0;
  logic [31:0] last_wptr = '0;

  always @(posedge clk) begin
    if (rst_n && !ring_set) begin
      check(ring_wptr < ring_size, "write pointer inside the ring");
      if (ring_wptr != last_wptr) begin
        int adv;
        adv = (int'(ring_wptr) - int'(last_wptr) + int'(ring_size)) % int'(ring_size);
        check(adv > 0, "write pointer moves forward");
        last_wptr <= ring_wptr;
      end
      host_count++;
      if (host_count >= host_period && !host_hold) begin
        host_count = 0;
        for (int i = 0; i < 4 && ring_rptr != ring_wptr; i++) begin
          int byte_addr;
          byte_addr = int'(ring_base) + int'(ring_rptr);
          check(written[byte_addr], $sformatf(
                "host reads offset %0d of the ring, never written", ring_rptr));
          written[byte_addr] = 1'b0;
          stream.push_back(mem[byte_addr]);
          ring_rptr = (ring_rptr + 1 == ring_size) ? '0 : ring_rptr + 1;
        end
      end
    end
  end

  // A new ring geometry between frames: the write pointer restarts at 0 and
  // the host sets its read pointer to match
  task automatic set_ring(input int base, input int size);
    bit hold;
    hold = host_hold;
    host_hold = 1'b1;
    @(negedge clk);
    ring_base = AXI_ADDR_W'(base);
    ring_size = AXI_ADDR_W'(size);
    ring_set  = 1'b1;
    @(negedge clk);
    ring_set  = 1'b0;
    ring_rptr = '0;
    last_wptr = '0;
    check(ring_wptr == 0, $sformatf(
          "write pointer %0d after a ring of %0d bytes is set", ring_wptr, size));
    host_hold = hold;
  endtask

  // Token source
  jr_tok_t tok_q[$];

  task automatic send(input logic [1:0] kind, input int data, input int dep, input int addr);
    jr_tok_t t;
    t.kind = kind;
    t.data = 8'(data);
    t.dependent = 1'(dep);
    t.addr = CTU_ADDR_W'(addr);
    tok_q.push_back(t);
  endtask

  always @(posedge clk) begin
    if (abort) begin
      tok_q.delete();
      tok_valid <= 1'b0;
    end else if (rst_n && (!tok_valid || tok_ready)) begin
      tok_valid <= 1'b0;
      if (tok_q.size() > 0) begin
        tok <= tok_q.pop_front();
        tok_valid <= 1'b1;
      end
    end
  end

  task automatic start_frame();
    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
  endtask

  task automatic wait_idle();
    @(posedge clk);
    while (tok_q.size() > 0 || tok_valid) @(posedge clk);
    while (!nal_idle) @(posedge clk);
    while (ring_rptr != ring_wptr) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // A frame of the minimal slice, as one segment or one per CTU
  task automatic decodable_frame(input int ctus, input bit per_ctu);
    int n;
    start_frame();
    if (per_ctu) begin
      for (int c = 0; c < ctus; c++) begin
        n = nal_min_slice(int'(cfg.qp), 1, int'(cfg.sao_luma), int'(cfg.sao_chroma));
        send(TOK_SEG_START, 0, 0, c);
        for (int i = 0; i < n; i++) send(TOK_BYTE, ref_byte(i), 0, 0);
        send(TOK_SEG_END, 0, 0, 0);
      end
    end else begin
      n = nal_min_slice(int'(cfg.qp), ctus, int'(cfg.sao_luma), int'(cfg.sao_chroma));
      send(TOK_SEG_START, 0, 0, 0);
      for (int i = 0; i < n; i++) send(TOK_BYTE, ref_byte(i), 0, 0);
      send(TOK_SEG_END, 0, 0, 0);
    end
    send(TOK_FRAME_END, 0, 0, 0);
  endtask

  // A frame of one slice cut into segments of one CTU, all but the first dependent
  task automatic segment_frame(input int ctus);
    int n;
    start_frame();
    for (int c = 0; c < ctus; c++) begin
      n = nal_min_segment(int'(cfg.qp), 0, c, 1, int'(cfg.sao_luma), int'(cfg.sao_chroma));
      send(TOK_SEG_START, 0, c != 0, c);
      for (int i = 0; i < n; i++) send(TOK_BYTE, ref_byte(i), 0, 0);
      send(TOK_SEG_END, 0, 0, 0);
    end
    send(TOK_FRAME_END, 0, 0, 0);
  endtask

  // NAL unit sizes without start codes, from the stream's byte from on
  function automatic void nal_sizes(input int from, output int sizes[$]);
    int start;
    start = -1;
    sizes.delete();
    for (int i = from; i + 3 < stream.size(); i++) begin
      if (stream[i] == 0 && stream[i+1] == 0 && stream[i+2] == 0 && stream[i+3] == 1) begin
        if (start >= 0) sizes.push_back(i - start);
        start = i + 4;
      end
    end
    if (start >= 0) sizes.push_back(stream.size() - start);
  endfunction

  // A frame cut short by an abort after cut cycles. The packer must go idle
  // with every burst answered, and the next frame must start with its own
  // start code and decode.
  int aborts_with_beats = 0;

  task automatic abort_frame(input int cut, input bit wait_for_beats = 1'b0);
    int cycles;
    int from;
    decodable_frame(2, 0);
    repeat (cut) @(posedge clk);
    cycles = 0;
    while (wait_for_beats && !(u_nal.beat_count != 0 && u_nal.burst_busy) && cycles < 20_000) begin
      @(posedge clk);
      cycles++;
    end
    if (u_nal.beat_count != 0 && u_nal.burst_busy) aborts_with_beats++;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    cycles = 0;
    @(posedge clk);
    while (!nal_idle && cycles < 1000) begin
      @(posedge clk);
      cycles++;
    end
    check(nal_idle, $sformatf("idle within 1000 cycles of an abort after %0d cycles", cut));
    check(!aw_valid && !w_valid && b_pending.size() == 0 && aw_q_addr.size() == 0,
          "no write open after the abort");
    while (ring_rptr != ring_wptr) @(posedge clk);
    repeat (20) @(posedge clk);
    check(ring_wptr == ring_rptr && nal_idle, "nothing written once idle after the abort");
    from = stream.size();
    decodable_frame(2, 0);
    wait_idle();
    check(
        stream.size() >= from + 4 && stream[from] == 0 && stream[from+1] == 0 &&
          stream[from+2] == 0 && stream[from+3] == 1,
        "the frame after an abort starts clean");
    check(forbidden_patterns(from) == 0, "no start-code emulation after an abort");
    run_ffmpeg($sformatf("after_abort_%0d.hevc", cut), from);
  endtask

  // Emulation prevention check: no 00 00 0x (x <= 3) inside a NAL unit
  function automatic int forbidden_patterns(input int from);
    int count;
    count = 0;
    for (int i = from; i + 3 < stream.size(); i++) begin
      if (stream[i] == 0 && stream[i+1] == 0 && stream[i+2] <= 2) begin
        // a start code is 00 00 00 01 or 00 00 01
        if (!(stream[i+2] == 1) && !(stream[i+2] == 0 && stream[i+3] == 1)) count++;
      end
    end
    return count;
  endfunction

  task automatic run_ffmpeg(input string name, input int from);
    int fd;
    int rc;
    fd = $fopen(name, "wb");
    for (int i = from; i < stream.size(); i++) $fwrite(fd, "%c", stream[i]);
    $fclose(fd);
    rc = $system(
        $sformatf(
            "ffmpeg -v error -i %s -f null - > %s.log 2>&1 && test ! -s %s.log", name, name, name
        )
    );
    check(rc == 0, $sformatf("ffmpeg decodes %s", name));
  endtask

  // Frames of 16 one-CTU slices into a ring, until the ring has wrapped a few
  // times. Each frame starts at the offset where the last one ended.
  task automatic ring_run(input int base, input int size, input string name);
    int from;
    int frames;
    set_ring(base, size);
    from   = stream.size();
    frames = 0;
    while (frames < 2 || stream.size() - from < 3 * size) begin
      logic [31:0] first_offset;
      first_offset = ring_rptr;
      decodable_frame(16, 1);
      wait_idle();
      check(frame_offset == first_offset, $sformatf(
            "%s ring of %0d bytes: frame %0d at offset %0d, expected %0d",
            name,
            size,
            frames,
            frame_offset,
            first_offset
            ));
      frames++;
    end
    check(forbidden_patterns(from) == 0, $sformatf(
          "%s ring of %0d bytes: no start-code emulation", name, size));
    run_ffmpeg($sformatf("%s_ring_%0d.hevc", name, size), from);
  endtask

  // A host that reads a frame only once it has ended. The frame must end with
  // spare bytes free beyond its own, for any spare of 16 or more.
  task automatic whole_frame_run(input int base, input int frame_size, input int spare);
    int size;
    int from;
    size = frame_size + spare;
    set_ring(base, size);
    from = stream.size();
    for (int f = 0; f < 2; f++) begin
      int cycles;
      host_hold = 1'b1;
      decodable_frame(16, 1);
      cycles = 0;
      @(posedge clk);
      while ((tok_q.size() > 0 || tok_valid || !nal_idle || ring_wptr != 32'(((f + 1) * frame_size) % size))
             && cycles < 100_000) begin
        @(posedge clk);
        cycles++;
      end
      check(cycles < 100_000, $sformatf(
            "frame %0d of %0d bytes ends in a ring of %0d bytes with the host waiting, write pointer %0d",
            f,
            frame_size,
            size,
            ring_wptr
            ));
      host_hold = 1'b0;
      wait_idle();
    end
    run_ffmpeg($sformatf("whole_frame_%0d.hevc", size), from);
  endtask

  initial begin
    int cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display(
            "watchdog expired: seq %0d burst %0d stream %0d rptr %0h wptr %0h idle %0d acc %0d beats %0d",
            u_nal.seq_r, u_nal.burst_busy, stream.size(), ring_rptr, ring_wptr, nal_idle,
            u_nal.acc_cnt_r, u_nal.beat_count);
        $display("tok v %0d r %0d kind %0d ep %0d %0d full %0d", tok_valid, tok_ready, tok.kind,
                 u_nal.ep_valid_r, u_nal.ep_ready, u_nal.beat_full);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  int small_rings[] = '{32, 48, 64, 128, 240, 256};
  int odd_rings[] = '{33, 40, 100, 408, 1311};
  int odd_bases[] = '{32'h3000, 32'h3000, 32'h3000, 32'h4f80, 32'h4f00};
  int spares[] = '{16, 17, 24, 31, 32};

  initial begin
    int from;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    cfg = '0;
    cfg.pic_w = 13'd128;
    cfg.pic_h = 13'd64;
    cfg.qp = 6'd30;
    cfg.qg_depth = 2'd1;
    cfg.fmt_p010 = 1'b1;
    cfg.sao_luma = 1'b1;
    cfg.sao_chroma = 1'b1;
    cfg.beta_offset_div2 = -4'sd2;
    cfg.tc_offset_div2 = 4'sd3;
    cfg.cb_qp_offset = -5'sd3;
    cfg.cr_qp_offset = 5'sd2;
    cfg.sdh_en = 1'b1;
    ring_base = 32'h0000_1fc0;
    ring_size = 32'h0000_0100;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Two Main 10 frames with a fast host
    from = stream.size();
    decodable_frame(2, 0);
    wait_idle();
    decodable_frame(2, 0);
    wait_idle();
    check(forbidden_patterns(from) == 0, "no start-code emulation");
    run_ffmpeg("main10.hevc", from);
    check(frame_bytes > 0 && !err_write, "frame size and no write error");

    // Main, odd size with a conformance window, a slice per CTU, slow host
    cfg.fmt_p010 = 1'b0;
    cfg.pic_w = 13'd190;
    cfg.pic_h = 13'd60;
    cfg.sao_chroma = 1'b0;
    cfg.deblock_dis = 1'b1;
    cfg.slice_ctus = 12'd1;
    host_period = 6;
    ready_percent = 50;
    from = stream.size();
    decodable_frame(3, 1);
    wait_idle();
    check(forbidden_patterns(from) == 0, "no start-code emulation, slices");
    run_ffmpeg("main8.hevc", from);

    // Payload that needs emulation prevention, never decoded
    begin
      byte unsigned payload[$];
      byte unsigned nal[$];
      int start;
      int ok;
      payload = {
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'h00,
        8'h00,
        8'h02,
        8'h00,
        8'h00,
        8'h03,
        8'h00,
        8'h00,
        8'h04,
        8'h00,
        8'h00,
        8'h00,
        8'h03,
        8'h80
      };
      from = stream.size();
      start_frame();
      send(TOK_SEG_START, 0, 0, 0);
      foreach (payload[i]) send(TOK_BYTE, payload[i], 0, 0);
      send(TOK_SEG_END, 0, 0, 0);
      send(TOK_FRAME_END, 0, 0, 0);
      wait_idle();
      check(forbidden_patterns(from) == 0, "no start-code emulation, zero runs");
      // Remove emulation prevention from the stream's end and compare
      start = stream.size();
      for (int i = from; i + 3 < stream.size(); i++) begin
        if (stream[i] == 0 && stream[i+1] == 0 && stream[i+2] == 0 && stream[i+3] == 1)
          start = i + 4;
      end
      begin
        int zeros;
        zeros = 0;
        for (int i = start; i < stream.size(); i++) begin
          if (zeros == 2 && stream[i] == 3) begin
            zeros = 0;
            continue;
          end
          nal.push_back(stream[i]);
          zeros = (stream[i] == 0) ? zeros + 1 : 0;
        end
      end
      ok = nal.size() >= payload.size();
      for (int i = 0; ok && i < payload.size(); i++) begin
        if (nal[nal.size()-payload.size()+i] != payload[i]) ok = 0;
      end
      check(ok, "slice data after emulation prevention removal");
      check(seg_bytes == u_nal.seg_bytes_r, "");
    end

    // Dependent segments under a byte limit. The packer writes their headers
    // and flags the frame when a segment passes the limit.
    cfg.slice_ctus = 12'd0;
    foreach (limits[l]) begin
      int sizes[$];
      int largest;
      cfg.slice_bytes = 16'(limits[l]);
      from = stream.size();
      segment_frame(3);
      wait_idle();
      check(forbidden_patterns(from) == 0, "no start-code emulation, dependent segments");
      run_ffmpeg($sformatf("segments_%0d.hevc", limits[l]), from);
      nal_sizes(from, sizes);
      check(sizes.size() == 6, $sformatf(
            "three parameter sets and three segments, %0d NAL units", sizes.size()));
      largest = 0;
      for (int i = 3; i < sizes.size(); i++) if (sizes[i] > largest) largest = sizes[i];
      check(oversize_seg == (largest > limits[l]), $sformatf(
            "oversize flag %0d with segments up to %0d bytes against a limit of %0d",
            oversize_seg,
            largest,
            limits[l]
            ));
      check(seg_bytes == 32'(sizes[sizes.size()-1]), $sformatf(
            "last segment of %0d bytes reported as %0d", sizes[sizes.size()-1], seg_bytes));
    end
    cfg.slice_bytes = '0;

    // A write error is flagged until the next frame
    err_inject = 1;
    cfg.slice_ctus = 12'd0;
    decodable_frame(6, 0);
    wait_idle();
    check(err_write, "write error flagged");
    err_inject = 0;
    start_frame();
    repeat (2) @(posedge clk);
    check(!err_write, "write error cleared at frame start");
    send(TOK_FRAME_END, 0, 0, 0);
    wait_idle();

    // A slave whose AWREADY waits for WVALID
    cfg.pic_w = 13'd128;
    cfg.pic_h = 13'd64;
    cfg.slice_ctus = 12'd0;
    slave_waits_w = 1'b1;
    from = stream.size();
    decodable_frame(2, 0);
    wait_idle();
    decodable_frame(2, 0);
    wait_idle();
    run_ffmpeg("aw_waits.hevc", from);
    check(early_beats > 0, "beats taken ahead of or with their address");
    slave_waits_w = 1'b0;

    // Aborts with a slow bus and a slow host, so beats wait in the FIFO
    cfg.pic_w = 13'd128;
    cfg.pic_h = 13'd64;
    cfg.slice_ctus = 12'd0;
    host_period = 8;
    ready_percent = 25;
    abort_frame(0);
    for (int i = 0; i < 12; i++) abort_frame($urandom_range(400, 5));

    // Directed abort with a burst open and beats queued
    begin
      int random_hits;
      random_hits = aborts_with_beats;
      abort_frame(0, 1'b1);
      check(aborts_with_beats > random_hits, "an abort with a burst open and beats queued");
    end

    // The ring moved and made smaller than the write pointer between frames
    cfg.pic_w = 13'd512;
    cfg.pic_h = 13'd128;
    cfg.slice_ctus = 12'd1;
    host_period = 1;
    ready_percent = 70;
    set_ring(32'h8000, 8192);
    for (int f = 0; f < 3; f++) begin
      decodable_frame(16, 1);
      wait_idle();
    end
    check(ring_wptr > 512, $sformatf("write pointer %0d before the ring shrinks", ring_wptr));
    from = stream.size();
    set_ring(32'h2000, 512);
    decodable_frame(16, 1);
    wait_idle();
    check(frame_offset == 0, $sformatf("first frame in the moved ring at offset %0d", frame_offset
          ));
    run_ffmpeg("moved_ring.hevc", from);

    // Rings from 32 to 256 bytes, with a fast host and with a slave whose
    // AWREADY waits for WVALID
    foreach (small_rings[i]) ring_run(32'h3000, small_rings[i], "small");
    slave_waits_w = 1'b1;
    ring_run(32'h3000, 32, "aw_waits");
    ring_run(32'h3000, 4096, "aw_waits");
    slave_waits_w = 1'b0;

    // Sizes off a multiple of 16, one of them across a 4 KB boundary
    foreach (odd_rings[i]) ring_run(odd_bases[i], odd_rings[i], "odd");
    slave_waits_w = 1'b1;
    ring_run(32'h4f80, 408, "aw_waits");
    slave_waits_w = 1'b0;

    // Whole frames with 16 to 32 bytes to spare
    begin
      int frame_size;
      set_ring(32'h3000, 8192);
      decodable_frame(16, 1);
      wait_idle();
      frame_size = int'(frame_bytes);
      foreach (spares[i]) whole_frame_run(32'h5000, frame_size, spares[i]);
    end

    check(split_4k_seen > 0, "a burst ended at a 4 KB boundary");
    check(odd_end_seen > 0, "a burst ended inside a beat at the ring end");
    check(short_bursts > 0, "short bursts");
    check(wrap_seen > 0, "a burst ended at the ring end");
    $display(
        "bursts %0d, 4 KB ends %0d, ring ends %0d (%0d inside a beat), stream %0d bytes, aborts with beats %0d",
        bursts, split_4k_seen, wrap_seen, odd_end_seen, stream.size(), aborts_with_beats);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
