// Unit testbench for jr_fetch: AXI read memory model, three store readers and releases
module tb_fetch;
  import jr_pkg::*;

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;

  localparam int TILE_W = SRC_TILE_SAMPLES * BIT_DEPTH;
  localparam int MEM_BYTES = 1 << 22;
  localparam int WATCHDOG_CYCLES = 3000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jr_cfg_t cfg;
  logic frame_start = 1'b0;
  logic abort = 1'b0;
  logic ar_valid;
  logic ar_ready = 1'b0;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [AXI_LEN_W-1:0] ar_len;
  logic r_valid = 1'b0;
  logic r_ready;
  logic [AXI_DATA_W-1:0] r_data = '0;
  logic [1:0] r_resp = '0;
  logic r_last = 1'b0;
  logic desc_valid;
  logic desc_ready = 1'b0;
  jr_ctu_desc_t desc;
  logic slot_release = 1'b0;
  logic [2:0] rd_en = '0;
  logic [SRC_SLOT_W-1:0] rd_slot[3];
  logic [SRC_ADDR_W-1:0] rd_addr[3];
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] rd_data[3];
  logic err_read;
  logic idle;

  jr_fetch #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_frame_start (frame_start),
      .i_abort       (abort),
      .o_ar_valid    (ar_valid),
      .i_ar_ready    (ar_ready),
      .o_ar_addr     (ar_addr),
      .o_ar_len      (ar_len),
      .i_r_valid     (r_valid),
      .o_r_ready     (r_ready),
      .i_r_data      (r_data),
      .i_r_resp      (r_resp),
      .i_r_last      (r_last),
      .o_desc_valid  (desc_valid),
      .i_desc_ready  (desc_ready),
      .o_desc        (desc),
      .i_slot_release(slot_release),
      .i_rmd_rd_en   (rd_en[0]),
      .i_rmd_rd_slot (rd_slot[0]),
      .i_rmd_rd_addr (rd_addr[0]),
      .o_rmd_rd_data (rd_data[0]),
      .i_s2_rd_en    (rd_en[1]),
      .i_s2_rd_slot  (rd_slot[1]),
      .i_s2_rd_addr  (rd_addr[1]),
      .o_s2_rd_data  (rd_data[1]),
      .i_lf_rd_en    (rd_en[2]),
      .i_lf_rd_slot  (rd_slot[2]),
      .i_lf_rd_addr  (rd_addr[2]),
      .o_lf_rd_data  (rd_data[2]),
      .o_err_read    (err_read),
      .o_idle        (idle)
  );

  int passed = 0;
  int failed = 0;

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) $fatal(1, "stopped at the first mismatch");
  end

  int unsigned seed = 1;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_fetch: watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  function automatic bit chance(input int pct);
    return ($urandom() % 100) < pct;
  endfunction

  // Memory image
  logic [7:0] mem[MEM_BYTES];

  function automatic int unsigned rd16(input int unsigned a);
    return {mem[(a+1)%MEM_BYTES], mem[a%MEM_BYTES]};
  endfunction

  // Expected store word, computed from the picture in memory
  function automatic int unsigned sample_at(input bit chroma, input int comp, input int row,
                                            input int col);
    int unsigned w = cfg.pic_w;
    int unsigned h = cfg.pic_h;
    int unsigned stride = cfg.src_stride;
    int unsigned bps = cfg.fmt_p010 ? 2 : 1;
    if (!chroma) begin
      if (row > int'(h) - 1) row = h - 1;
      if (col > int'(w) - 1) col = w - 1;
      if (cfg.fmt_p010) return rd16(cfg.src_luma_base + row * stride + 2 * col) >> 6;
      return mem[cfg.src_luma_base+row*stride+col];
    end
    if (row > int'(h / 2) - 1) row = h / 2 - 1;
    if (col > int'(w / 2) - 1) col = w / 2 - 1;
    return cfg.fmt_p010 ? rd16(
        cfg.src_chroma_base + row * stride + 4 * col + 2 * comp
    ) >> 6 : mem[cfg.src_chroma_base+row*stride+2*col+comp];
  endfunction

  function automatic logic [TILE_W-1:0] expected_word(input int x, input int y, input int word);
    logic [TILE_W-1:0] d;
    bit chroma;
    int comp;
    int ty;
    int tx;
    chroma = word >= 128;
    comp   = (word >= 160) ? 1 : 0;
    if (!chroma) begin
      ty = word / 8;
      tx = word % 8;
    end else begin
      ty = ((word - 128) % 32) / 4;
      tx = (word - 128) % 4;
    end
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 8; c++) begin
        int row;
        int col;
        row = (chroma ? y * 32 : y * 64) + ty * 4 + r;
        col = (chroma ? x * 32 : x * 64) + tx * 8 + c;
        d[(r*8+c)*BIT_DEPTH+:BIT_DEPTH] = BIT_DEPTH'(sample_at(chroma, comp, row, col));
      end
    end
    return d;
  endfunction

  // AXI read slave
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    longint due;
    logic [1:0] resp;
  } burst_t;

  burst_t bursts[$];
  int beat_idx = 0;
  int max_latency = 100;
  int min_latency = 0;
  int gap_pct = 20;
  int err_pct = 0;
  bit err_sent = 1'b0;
  int in_flight = 0;
  longint last_due = 0;

  function automatic bit addr_in_picture(input logic [AXI_ADDR_W-1:0] a, input int beats);
    int unsigned bps = cfg.fmt_p010 ? 2 : 1;
    int unsigned row_bytes = ((cfg.pic_w * bps + 15) / 16) * 16;
    int unsigned off;
    int unsigned rows;
    if (a >= cfg.src_chroma_base) begin
      off  = a - cfg.src_chroma_base;
      rows = cfg.pic_h / 2;
    end else begin
      off  = a - cfg.src_luma_base;
      rows = cfg.pic_h;
    end
    return (off / cfg.src_stride < rows) && (off % cfg.src_stride + beats * 16 <= row_bytes);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      bursts.delete();
      beat_idx  = 0;
      in_flight = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        burst_t b;
        longint due;
        check(ar_len < 16, "burst of at most 16 beats");
        check((ar_addr & 32'hFFF) + (ar_len + 1) * 16 <= 32'h1000, "burst inside one 4 KB page");
        check(ar_addr[3:0] == 4'd0, "aligned burst");
        check(in_flight < 8, "at most eight bursts in flight");
        check(addr_in_picture(ar_addr, ar_len + 1), $sformatf(
              "burst 0x%08x inside the picture", ar_addr));
        due = cycle + min_latency + $urandom() % (max_latency - min_latency + 1);
        b.addr = ar_addr;
        b.len = ar_len;
        b.due = due;
        b.resp = chance(err_pct) ? 2'b10 : 2'b00;
        bursts.push_back(b);
        in_flight++;
      end
      ar_ready <= !chance(gap_pct);

      if (r_valid && r_ready) begin
        if (r_resp != 2'b00) err_sent = 1'b1;
        if (beat_idx == bursts[0].len) begin
          void'(bursts.pop_front());
          beat_idx = 0;
          in_flight--;
        end else begin
          beat_idx++;
        end
      end
      if (!r_valid || r_ready) begin
        if (bursts.size() > 0 && cycle >= bursts[0].due && !chance(gap_pct)) begin
          logic [AXI_DATA_W-1:0] d;
          for (int i = 0; i < 16; i++) d[8*i+:8] = mem[(bursts[0].addr+beat_idx*16+i)%MEM_BYTES];
          r_valid <= 1'b1;
          r_data  <= d;
          r_last  <= (beat_idx == bursts[0].len);
          r_resp  <= bursts[0].resp;
        end else begin
          r_valid <= 1'b0;
        end
      end
    end
  end

  // Store readers: rough decision, then stage 2, then loop filter, then release
  typedef struct {
    jr_ctu_desc_t d;
    longint ready_at;
  } ctu_t;

  ctu_t stage_q[3][$];
  int reader_word[3];
  bit reader_busy[3];
  ctu_t reader_ctu[3];
  bit pend[3];
  logic [SRC_ADDR_W-1:0] pend_addr[3];
  ctu_t release_q[$];
  int release_min = 0;
  int release_max = 20;
  int ready_pct = 70;
  int descs_seen = 0;
  int released = 0;
  int exp_addr = 0;
  longint desc_times[$];
  bit readers_on = 1'b1;

  always @(posedge clk) begin
    if (!rst_n || !readers_on) begin
      desc_ready <= 1'b0;
      rd_en <= '0;
      slot_release <= 1'b0;
      for (int p = 0; p < 3; p++) begin
        reader_busy[p] = 1'b0;
        pend[p] = 1'b0;
        stage_q[p].delete();
      end
      release_q.delete();
    end else begin
      // Descriptors
      if (desc_valid && desc_ready) begin
        ctu_t c;
        int   cw;
        int   s;
        cw = (cfg.pic_w + 63) / 64;
        s  = cfg.slice_ctus;
        check(desc.addr == CTU_ADDR_W'(exp_addr), $sformatf("descriptor order %0d", exp_addr));
        check(desc.tag == cfg.tag, "tag");
        check(desc.x == CTU_COORD_W'(exp_addr % cw) && desc.y == CTU_COORD_W'(exp_addr / cw),
              "x and y");
        check(desc.src_slot == SRC_SLOT_W'(exp_addr % 4), "slots in order");
        check(desc.cand_slot == exp_addr[0] && desc.recon_slot == exp_addr[0],
              "cand and recon slots");
        check(desc.pass1 == 1'b0, "pass1");
        check(desc.slice_addr == CTU_ADDR_W'(s == 0 ? 0 : (exp_addr / s) * s), "slice address");
        check(desc.first_in_slice == (s == 0 ? exp_addr == 0 : exp_addr % s == 0),
              "first in slice");
        begin
          bit last_frame;
          last_frame = exp_addr == cw * ((cfg.pic_h + 63) / 64) - 1;
          check(desc.last_in_frame == last_frame, "last in frame");
          check(desc.last_in_slice == (last_frame || (s != 0 && exp_addr % s == s - 1)),
                "last in slice");
        end
        desc_times.push_back(cycle);
        c.d = desc;
        c.ready_at = cycle;
        stage_q[0].push_back(c);
        exp_addr++;
        descs_seen++;
      end
      desc_ready <= chance(ready_pct);

      // Readers, last stage first so a handed-over CTU is read from the next cycle on
      for (int p = 2; p >= 0; p--) begin
        if (pend[p]) begin
          logic [TILE_W-1:0] e;
          e = expected_word(reader_ctu[p].d.x, reader_ctu[p].d.y, pend_addr[p]);
          check(rd_data[p] == e, $sformatf(
                "port %0d CTU %0d word %0d", p, reader_ctu[p].d.addr, pend_addr[p]));
        end
        pend[p] = rd_en[p];
        pend_addr[p] = rd_addr[p];
        rd_en[p] <= 1'b0;
        if (!reader_busy[p] && stage_q[p].size() > 0 && !pend[p]) begin
          reader_ctu[p]  = stage_q[p].pop_front();
          reader_busy[p] = 1'b1;
          reader_word[p] = 0;
        end
        if (reader_busy[p] && !chance(20)) begin
          rd_en[p]   <= 1'b1;
          rd_slot[p] <= reader_ctu[p].d.src_slot;
          rd_addr[p] <= SRC_ADDR_W'(reader_word[p]);
          reader_word[p]++;
          if (reader_word[p] == SRC_WORDS) begin
            reader_busy[p] = 1'b0;
            if (p < 2) stage_q[p+1].push_back(reader_ctu[p]);
            else begin
              ctu_t c;
              c = reader_ctu[p];
              c.ready_at = cycle + 2 + release_min + $urandom() % (release_max - release_min + 1);
              release_q.push_back(c);
            end
          end
        end
      end

      // Releases, one pulse per CTU in order
      slot_release <= 1'b0;
      if (!slot_release && release_q.size() > 0 && cycle >= release_q[0].ready_at) begin
        slot_release <= 1'b1;
        void'(release_q.pop_front());
        released++;
      end
    end
  end

  // Read beats held back by the fetch
  longint read_stalls = 0;
  longint chroma_stalls = 0;
  always @(posedge clk) begin
    if (rst_n && r_valid && !r_ready) begin
      read_stalls++;
      if (bursts.size() > 0 && bursts[0].addr >= cfg.src_chroma_base) chroma_stalls++;
    end
  end

  // Idle monitor: low from the cycle after frame start
  bit start_seen = 1'b0;
  always @(posedge clk) begin
    if (rst_n && start_seen) check(!idle, "busy in the cycle after frame start");
    start_seen <= rst_n && frame_start;
  end

  task automatic fill_memory();
    for (int i = 0; i < MEM_BYTES; i += 4) begin
      int unsigned v;
      v = $urandom();
      {mem[i+3], mem[i+2], mem[i+1], mem[i]} = v;
    end
  endtask

  task automatic start_frame(input int w, input int h, input bit p010, input int stride,
                             input int luma_base, input int chroma_base, input int slice_ctus);
    @(negedge clk);
    cfg = '0;
    cfg.tag = FRAME_TAG_W'(cfg.tag + 1);
    cfg.pic_w = PIC_DIM_W'(w);
    cfg.pic_h = PIC_DIM_W'(h);
    cfg.fmt_p010 = p010;
    cfg.src_stride = 16'(stride);
    cfg.src_luma_base = luma_base;
    cfg.src_chroma_base = chroma_base;
    cfg.slice_ctus = CTU_ADDR_W'(slice_ctus);
    cfg.unit_en = '1;
    exp_addr = 0;
    descs_seen = 0;
    released = 0;
    err_sent = 1'b0;
    desc_times.delete();
    read_stalls   = 0;
    chroma_stalls = 0;
    frame_start   = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
  endtask

  task automatic run_frame(input string name, input int w, input int h, input bit p010,
                           input int stride, input int slice_ctus, output int max_interval);
    int ctus;
    int n;
    ctus = ((w + 63) / 64) * ((h + 63) / 64);
    start_frame(w, h, p010, stride, 32'h0001_0000 + 32'h40 * ($urandom() % 64), 32'h0020_0000,
                slice_ctus);
    n = 0;
    while ((released < ctus || !idle) && n < 2000000) begin
      @(negedge clk);
      n++;
    end
    check(n < 2000000, {name, ": frame completes"});
    check(descs_seen == ctus, $sformatf("%s: %0d descriptors for %0d CTUs", name, descs_seen, ctus
          ));
    check(err_read == err_sent, $sformatf(
          "%s: read error flag %0b, errors sent %0b", name, err_read, err_sent));
    max_interval = 0;
    for (int i = 1; i < desc_times.size(); i++) begin
      if (desc_times[i] - desc_times[i-1] > max_interval)
        max_interval = desc_times[i] - desc_times[i-1];
    end
    $display("%s: %0d CTUs in %0d cycles, longest descriptor gap %0d, %0d beats held (%0d chroma)",
             name, ctus, n, max_interval, read_stalls, chroma_stalls);
  endtask

  task automatic set_traffic(input int lat_min, input int lat_max, input int gaps, input int errors,
                             input int rel_min, input int rel_max, input int ready);
    min_latency = lat_min;
    max_latency = lat_max;
    gap_pct = gaps;
    err_pct = errors;
    release_min = rel_min;
    release_max = rel_max;
    ready_pct = ready;
  endtask

  initial begin
    int gap;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    cfg = '0;
    fill_memory();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(idle && !ar_valid && !desc_valid, "idle after reset");

    // NV12, 416-byte stride across 4 KB pages, partial CTUs on both edges, slices
    set_traffic(0, 100, 20, 0, 0, 40, 70);
    run_frame("nv12 400x200 stride 416", 400, 200, 1'b0, 416, 5, gap);
    // Smallest picture
    run_frame("nv12 8x8", 8, 8, 1'b0, 16, 0, gap);
    // Every slot in use, slow release
    set_traffic(0, 100, 20, 0, 1500, 3000, 90);
    run_frame("nv12 136x72 slow release", 136, 72, 1'b0, 160, 1, gap);
    // Error responses
    set_traffic(0, 100, 30, 5, 0, 40, 70);
    run_frame("nv12 200x130 errors", 200, 130, 1'b0, 256, 3, gap);
    if (BIT_DEPTH == 10) begin
      set_traffic(0, 100, 20, 0, 0, 40, 70);
      run_frame("p010 200x120 stride 416", 200, 120, 1'b1, 416, 0, gap);
      set_traffic(0, 100, 30, 5, 1500, 3000, 70);
      run_frame("p010 138x70 errors, slow release", 138, 70, 1'b1, 288, 2, gap);
      run_frame("p010 8x8", 8, 8, 1'b1, 16, 0, gap);
    end

    // Prefetch time at a fixed 100-cycle latency with no gaps
    set_traffic(100, 100, 0, 0, 0, 0, 100);
    run_frame("nv12 budget 1024x128", 1024, 128, 1'b0, 1024 + 16 * 3, 0, gap);
    check(gap <= 1600, $sformatf("nv12 prefetch %0d cycles per CTU, at most 1600", gap));
    if (BIT_DEPTH == 10) begin
      run_frame("p010 budget 1024x128", 1024, 128, 1'b1, 2048 + 16 * 5, 0, gap);
      check(gap <= 1600, $sformatf("p010 prefetch %0d cycles per CTU, at most 1600", gap));
    end

    // Chroma rows from a bus that never pauses. Four CTUs fit the four slots, so only the
    // tile writer can hold a beat back. It writes one tile per cycle from the first beat of
    // a group's fourth row, so the next group's first row waits at most two cycles for the
    // eight tiles of the group. The 32 chroma rows of a CTU make eight groups.
    for (int latency = 0; latency <= 100; latency += 100) begin
      set_traffic(latency, latency, 0, 0, 0, 0, 100);
      run_frame($sformatf("nv12 256x64 latency %0d", latency), 256, 64, 1'b0, 256 + 16, 0, gap);
      check(chroma_stalls <= 4 * 8 * 2, $sformatf(
            "nv12 latency %0d: %0d chroma beats held back, at most %0d",
            latency,
            chroma_stalls,
            4 * 8 * 2
            ));
      if (BIT_DEPTH == 10) begin
        run_frame($sformatf("p010 256x64 latency %0d", latency), 256, 64, 1'b1, 512 + 16, 0, gap);
        check(chroma_stalls <= 4 * 8 * 2, $sformatf(
              "p010 latency %0d: %0d chroma beats held back, at most %0d",
              latency,
              chroma_stalls,
              4 * 8 * 2
              ));
      end
    end

    // Abort in mid-frame, then a full frame
    set_traffic(0, 100, 20, 0, 0, 40, 70);
    start_frame(400, 200, 1'b0, 416, 32'h0001_0000, 32'h0020_0000, 0);
    repeat (3000) @(negedge clk);
    abort = 1'b1;
    readers_on = 1'b0;
    @(negedge clk);
    abort = 1'b0;
    check(!desc_valid, "no descriptor while aborting");
    begin
      int n = 0;
      while (!idle && n < 5000) begin
        @(negedge clk);
        n++;
      end
      check(idle && in_flight == 0 && !ar_valid, "idle with nothing in flight after abort");
    end
    readers_on = 1'b1;
    run_frame("nv12 after abort", 400, 200, 1'b0, 416, 0, gap);

    // Reset in mid-frame, then a frame that starts in the first cycle after reset
    start_frame(200, 120, 1'b0, 256, 32'h0001_0000, 32'h0020_0000, 0);
    repeat (2000) @(negedge clk);
    rst_n = 1'b0;
    readers_on = 1'b0;
    repeat (3) @(negedge clk);
    check(!ar_valid && !desc_valid && idle, "reset clears the fetch");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    readers_on = 1'b1;
    run_frame("nv12 after reset", 200, 120, 1'b0, 256, 4, gap);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fetch failed");
    $finish;
  end
endmodule
