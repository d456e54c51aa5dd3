// Coder top tests: random CTU syntax, tokens and feedback against the reference model

// Other builds are run with +define+TB_BIT_DEPTH=8+TB_MAX_PIC_WIDTH=1920
`ifndef TB_BIT_DEPTH
`define TB_BIT_DEPTH 10
`endif
`ifndef TB_MAX_PIC_WIDTH
`define TB_MAX_PIC_WIDTH 4096
`endif

module tb_cabac_top;
  import jr_pkg::*;

  import "DPI-C" function int stim_frame_new(
    input int seed,
    input int w,
    input int h,
    input int p010,
    input int sao_luma,
    input int sao_chroma,
    input int sdh,
    input int ts,
    input int qp,
    input int slice_ctus,
    input int tag,
    input int mode,
    input int qg_depth,
    input int slice_bytes,
    input int minimal_every,
    input int merge_percent
  );
  import "DPI-C" function int stim_reached(input int kind);
  import "DPI-C" function int stim_word_kind(input int i);
  import "DPI-C" function int stim_word_field(
    input int i,
    input int f
  );
  import "DPI-C" function int stim_word_level(
    input int i,
    input int k
  );
  import "DPI-C" function int stim_ctu_words(input int c);
  import "DPI-C" function int stim_sao_field(
    input int c,
    input int f
  );
  import "DPI-C" function int model_token_count();
  import "DPI-C" function int model_token_kind(input int i);
  import "DPI-C" function int model_token_data(input int i);
  import "DPI-C" function int model_token_dependent(input int i);
  import "DPI-C" function int model_token_address(input int i);
  import "DPI-C" function int model_fb_bits(input int c);
  import "DPI-C" function int model_fb_bins(input int c);
  import "DPI-C" function int model_fb_cycles(input int c);
  import "DPI-C" function int model_fb_ctx(
    input int c,
    input int k
  );
  import "DPI-C" function int model_segment_count();
  import "DPI-C" function int model_oversize();
  import "DPI-C" function string model_segments();

  localparam int BIT_DEPTH = `TB_BIT_DEPTH;
  localparam int MAX_PIC_WIDTH = `TB_MAX_PIC_WIDTH;
  localparam int WATCHDOG = 4_000_000;
  localparam int PTR_W = RING_AW + 1;
  localparam int MEM_BYTES = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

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

  // DUT
  jr_cfg_t cfg;
  logic frame_start = 1'b0;
  logic abort = 1'b0;
  logic ring_wr_en = 1'b0;
  logic [RING_AW-1:0] ring_wr_addr = '0;
  logic [RING_W-1:0] ring_wr_data = '0;
  logic ring_commit = 1'b0;
  logic [RING_AW:0] ring_commit_ptr = '0;
  logic [RING_AW:0] ring_rd_ptr;
  logic sao_valid = 1'b0;
  logic sao_ready;
  jr_sao_t sao = '0;
  logic fb_valid;
  jr_fb_t fb;
  jr_ctx_set_t fb_ctx;
  logic tok_valid;
  logic tok_ready;
  logic [31:0] seg_bytes;
  jr_tok_t tok;
  logic idle;

  jr_cabac #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_frame_start    (frame_start),
      .i_abort          (abort),
      .i_ring_wr_en     (ring_wr_en),
      .i_ring_wr_addr   (ring_wr_addr),
      .i_ring_wr_data   (ring_wr_data),
      .i_ring_commit    (ring_commit),
      .i_ring_commit_ptr(ring_commit_ptr),
      .o_ring_rd_ptr    (ring_rd_ptr),
      .i_sao_valid      (sao_valid),
      .o_sao_ready      (sao_ready),
      .i_sao            (sao),
      .o_fb_valid       (fb_valid),
      .o_fb             (fb),
      .o_fb_ctx         (fb_ctx),
      .o_tok_valid      (tok_valid),
      .i_tok_ready      (tok_ready),
      .o_tok            (tok),
      .o_idle           (idle)
  );

  // NAL packer, stream memory and host, so that ffmpeg can decode each frame
  logic aw_valid;
  logic aw_ready = 1'b0;
  jr_aw_t aw;
  logic w_valid;
  logic w_ready = 1'b0;
  jr_w_t w;
  logic b_valid = 1'b0;
  logic b_ready;
  logic [1:0] b_resp = 2'b00;
  logic [AXI_ADDR_W-1:0] ring_base = 32'h0001_0000;
  logic [AXI_ADDR_W-1:0] ring_size = 32'h0004_0000;
  logic [AXI_ADDR_W-1:0] ring_rptr = '0;
  logic [AXI_ADDR_W-1:0] ring_wptr;
  logic [31:0] frame_bytes;
  logic [31:0] frame_offset;
  logic oversize_seg;
  logic err_write;
  logic nal_idle;

  jr_nal #(
      .BIT_DEPTH(BIT_DEPTH)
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
      .i_ring_set    (1'b0),
      .o_ring_wptr   (ring_wptr),
      .o_frame_bytes (frame_bytes),
      .o_frame_offset(frame_offset),
      .o_oversize_seg(oversize_seg),
      .o_err_write   (err_write),
      .o_idle        (nal_idle)
  );

  byte unsigned mem[MEM_BYTES];
  int aw_q_addr[$];
  int aw_q_len[$];
  int b_pending[$];
  int w_addr;
  int w_beats = 0;
  logic [AXI_DATA_W-1:0] w_q_data[$];
  logic [AXI_STRB_W-1:0] w_q_strb[$];

  always @(posedge clk) begin
    if (rst_n) begin
      aw_ready <= ($urandom_range(99) < ready_percent);
      w_ready  <= ($urandom_range(99) < ready_percent);
      if (aw_valid && aw_ready) begin
        aw_q_addr.push_back(int'(aw.addr));
        aw_q_len.push_back(int'(aw.len) + 1);
      end
      // A beat may come before its address, so beats wait until an address takes them
      if (w_valid && w_ready) begin
        w_q_data.push_back(w.data);
        w_q_strb.push_back(w.strb);
      end
      while (w_q_data.size() > 0 && (w_beats > 0 || aw_q_addr.size() > 0)) begin
        logic [AXI_DATA_W-1:0] data;
        logic [AXI_STRB_W-1:0] strb;
        data = w_q_data.pop_front();
        strb = w_q_strb.pop_front();
        if (w_beats == 0) begin
          w_addr  = aw_q_addr.pop_front();
          w_beats = aw_q_len.pop_front();
        end
        for (int i = 0; i < 16; i++) begin
          if (strb[i]) mem[w_addr+i] = data[8*i+:8];
        end
        w_addr += 16;
        w_beats--;
        if (w_beats == 0) b_pending.push_back($urandom_range(8, 1));
      end
      b_valid <= 1'b0;
      if (b_pending.size() > 0) begin
        if (b_pending[0] == 0 && !b_valid) begin
          void'(b_pending.pop_front());
          b_valid <= 1'b1;
        end else if (b_pending[0] > 0) begin
          b_pending[0]--;
        end
      end
    end
  end

  byte unsigned stream[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 16 && ring_rptr != ring_wptr; i++) begin
        stream.push_back(mem[int'(ring_base)+int'(ring_rptr)]);
        ring_rptr = (ring_rptr + 1 == ring_size) ? '0 : ring_rptr + 1;
      end
    end
  end

  int decoded = 0;

  task automatic run_ffmpeg(input string name);
    int fd;
    int rc;
    fd = $fopen(name, "wb");
    for (int i = 0; i < stream.size(); i++) $fwrite(fd, "%c", stream[i]);
    $fclose(fd);
    rc = $system(
        $sformatf(
            "ffmpeg -v error -i %s -f null - > %s.log 2>&1 && test ! -s %s.log", name, name, name
        )
    );
    check(rc == 0, $sformatf("ffmpeg decodes %s", name));
    if (rc == 0) decoded++;
    stream.delete();
  endtask

  // Ring word from the generator
  function automatic logic [RING_W-1:0] make_word(input int i);
    logic [RING_W-1:0] w;
    jr_rec_ctu_t c;
    jr_rec_cu_t u;
    jr_rec_tu_t t;
    int kind;
    w = '0;
    kind = stim_word_kind(i);
    w[RING_KIND_LSB+:2] = 2'(kind);
    if (kind == REC_CTU) begin
      c = '0;
      c.tag = FRAME_TAG_W'(stim_word_field(i, 0));
      c.addr = CTU_ADDR_W'(stim_word_field(i, 1));
      c.x = CTU_COORD_W'(stim_word_field(i, 2));
      c.y = CTU_COORD_W'(stim_word_field(i, 3));
      c.slice_addr = CTU_ADDR_W'(stim_word_field(i, 4));
      c.first_in_slice = 1'(stim_word_field(i, 5));
      c.last_in_slice = 1'(stim_word_field(i, 6));
      c.last_in_frame = 1'(stim_word_field(i, 7));
      c.pass1 = 1'(stim_word_field(i, 8));
      c.minimal = 1'(stim_word_field(i, 9));
      c.split = 21'(stim_word_field(i, 10));
      c.ctu_qp = QP_W'(stim_word_field(i, 11));
      c.cycles = 16'(stim_word_field(i, 25));
      c.bound = 32'(stim_word_field(i, 12));
      c.words = 12'(stim_word_field(i, 13));
      w[$bits(jr_rec_ctu_t)-1:0] = c;
    end else if (kind == REC_CU) begin
      u = '0;
      u.x8 = 3'(stim_word_field(i, 0));
      u.y8 = 3'(stim_word_field(i, 1));
      u.log2_size_m3 = 2'(stim_word_field(i, 2));
      u.part_nxn = 1'(stim_word_field(i, 3));
      u.prev_intra_luma_pred_flag = 4'(stim_word_field(i, 4));
      for (int p = 0; p < 4; p++) begin
        u.mpm_idx[p]   = 2'(stim_word_field(i, 5 + p));
        u.rem_mode[p]  = 5'(stim_word_field(i, 9 + p));
        u.luma_mode[p] = MODE_W'(stim_word_field(i, 13 + p));
      end
      u.chroma_pred_mode = 3'(stim_word_field(i, 17));
      u.chroma_mode = MODE_W'(stim_word_field(i, 18));
      u.cbf_luma = 4'(stim_word_field(i, 19));
      u.cbf_cb = 4'(stim_word_field(i, 20));
      u.cbf_cr = 4'(stim_word_field(i, 21));
      u.qp_delta_coded = 1'(stim_word_field(i, 22));
      u.qp_delta = 7'(stim_word_field(i, 23));
      u.qpy = QP_W'(stim_word_field(i, 24));
      w[$bits(jr_rec_cu_t)-1:0] = u;
    end else begin
      if (kind == REC_TU) begin
        t.comp = 2'(stim_word_field(i, 0));
        t.log2_size = 3'(stim_word_field(i, 1));
        t.x4 = 4'(stim_word_field(i, 2));
        t.y4 = 4'(stim_word_field(i, 3));
        t.ts = 1'(stim_word_field(i, 4));
        t.scan_idx = 2'(stim_word_field(i, 5));
        t.last_x = 5'(stim_word_field(i, 6));
        t.last_y = 5'(stim_word_field(i, 7));
        t.num_cg = 7'(stim_word_field(i, 8));
        w[RING_TU_LSB+:$bits(jr_rec_tu_t)] = t;
      end
      for (int k = 0; k < 16; k++) begin
        w[k*COEF_W+:COEF_W] = COEF_W'(stim_word_level(i, k));
      end
    end
    return w;
  endfunction

  function automatic jr_sao_t make_sao(input int c);
    jr_sao_t s;
    s.merge_left = 1'(stim_sao_field(c, 0));
    s.merge_up = 1'(stim_sao_field(c, 1));
    s.type_luma = 2'(stim_sao_field(c, 2));
    s.type_chroma = 2'(stim_sao_field(c, 3));
    s.eo_luma = 2'(stim_sao_field(c, 4));
    s.eo_chroma = 2'(stim_sao_field(c, 5));
    for (int k = 0; k < 3; k++) s.band_pos[k] = 5'(stim_sao_field(c, 6 + k));
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 4; i++) s.offset[k][i] = 6'(stim_sao_field(c, 9 + 4 * k + i));
    end
    return s;
  endfunction

  // Expected results of the running frame
  jr_tok_t exp_tok[$];
  int exp_bits[$];
  int exp_bins[$];
  int exp_cycles[$];
  int exp_ctu[$];
  int exp_tag;
  int fb_cycles_max;
  int ready_percent = 100;
  int gap_percent = 0;
  int slice_limit = 0;
  localparam int REACHED_KINDS = 9;
  int reached[REACHED_KINDS];
  string reached_name[REACHED_KINDS] = '{
      "a dependent segment",
      "a dependent segment that starts in mid-row",
      "a slice that starts in mid-row",
      "merge-left across a segment edge",
      "merge-up across a segment edge",
      "a left neighbour in an earlier slice",
      "an upper neighbour in an earlier slice beside a left one in the same slice",
      "a minimal CTU",
      "a segment over the byte limit"
  };
  int minimal_every = 0;
  int merge_percent = 20;

  // Ring writer: whole CTUs when they fit, then a commit
  logic [PTR_W-1:0] wr_ptr = '0;

  task automatic feed_ring(input int ctus);
    int word;
    word = 0;
    for (int c = 0; c < ctus; c++) begin
      int n;
      n = stim_ctu_words(c);
      while (int'(PTR_W'(wr_ptr - ring_rd_ptr)) + n > RING_DEPTH) begin
        @(posedge clk);
      end
      for (int k = 0; k < n; k++) begin
        while ($urandom_range(
            99
        ) < gap_percent) begin
          ring_wr_en <= 1'b0;
          @(posedge clk);
        end
        ring_wr_en   <= 1'b1;
        ring_wr_addr <= wr_ptr[RING_AW-1:0];
        ring_wr_data <= make_word(word);
        wr_ptr = wr_ptr + 1'b1;
        word++;
        @(posedge clk);
      end
      ring_wr_en <= 1'b0;
      ring_commit <= 1'b1;
      ring_commit_ptr <= wr_ptr;
      @(posedge clk);
      ring_commit <= 1'b0;
    end
  endtask

  task automatic feed_sao(input int ctus);
    // One assignment of sao_valid per time step, because the simulator does not
    // keep the order of two non-blocking writes across a resumption
    for (int c = 0; c < ctus; c++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        sao_valid <= 1'b0;
        @(posedge clk);
      end
      sao_valid <= 1'b1;
      sao <= make_sao(c);
      @(negedge clk);
      while (!sao_ready) @(negedge clk);
      @(posedge clk);
    end
    sao_valid <= 1'b0;
  endtask

  // Token and feedback checks
  int tokens_seen = 0;
  bit loose = 0;
  int ctus_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tok_valid && tok_ready && !loose) begin
        jr_tok_t e;
        tokens_seen++;
        if (exp_tok.size() == 0) begin
          check(1'b0, "token without expectation");
        end else begin
          e = exp_tok.pop_front();
          check(tok == e, $sformatf(
                "token %0d: got %0d/%02x/%0d want %0d/%02x/%0d",
                tokens_seen,
                tok.kind,
                tok.data,
                tok.addr,
                e.kind,
                e.data,
                e.addr
                ));
        end
      end
      if (fb_valid && !loose) begin
        int c;
        bit ctx_ok;
        ctus_seen++;
        if (exp_ctu.size() == 0) begin
          check(1'b0, "feedback without expectation");
        end else begin
          c = exp_ctu.pop_front();
          check(int'(fb.addr) == c && int'(fb.tag) == exp_tag, $sformatf(
                "feedback CTU %0d tag %0d, got %0d tag %0d", c, exp_tag, fb.addr, fb.tag));
          check(int'(fb.bits) == exp_bits.pop_front(), $sformatf("CTU %0d bits %0d", c, fb.bits));
          check(int'(fb.bin_count) == exp_bins.pop_front(), $sformatf(
                "CTU %0d bins %0d", c, fb.bin_count));
          check(int'(fb.cycles) == exp_cycles.pop_front(), $sformatf(
                "CTU %0d takes %0d coder cycles, %0d by the cost table", c, fb.cycles,
                model_fb_cycles(c)));
          if (int'(fb.cycles) > fb_cycles_max) fb_cycles_max = int'(fb.cycles);
          ctx_ok = 1'b1;
          for (int k = 0; k < NUM_CTX; k++) begin
            if (int'(fb_ctx[k]) != model_fb_ctx(c, k)) ctx_ok = 1'b0;
          end
          check(ctx_ok, $sformatf("CTU %0d contexts", c));
        end
      end
    end
  end

  // Walker and binarizer cycles that could have given the coder an op but did not
  int ops_taken = 0;
  int bubbles = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.op_take) begin
      if (u_dut.walk_op_valid || u_dut.resid_op_valid || u_dut.sao_op_valid) begin
        ops_taken++;
      end else if (u_dut.u_walk.state_r.name() != "W_IDLE" &&
                   u_dut.u_walk.state_r.name() != "W_SAO_WAIT" &&
                   u_dut.u_walk.state_r.name() != "W_CTU_RD" && !u_dut.init_wait) begin
        bubbles++;
        if ($test$plusargs("trace_bubbles"))
          $display("bubble at %0t: walker %s item %0d word %0d, binarizer %s, SAO %s", $time,
                   u_dut.u_walk.state_r.name(), u_dut.u_walk.item, u_dut.u_walk.word_ready_r,
                   u_dut.u_resid.state_r.name(),
                   u_dut.u_sao.state_r.name());
      end
    end
  end

  // Regular bins the coder took against cycles with the coder busy
  int bins_total = 0;
  int frame_cycles = 0;

  task automatic run_frame(input int frame_seed, input int w, input int h, input int p010,
                           input int sao_luma, input int sao_chroma, input int sdh, input int ts,
                           input int qp, input int slice_ctus, input int mode, input int qg_depth);
    int ctus;
    int tag;
    int start;
    int dependent;
    tag = frame_seed % 4;
    if (BIT_DEPTH == 8) p010 = 0;
    ctus = stim_frame_new(frame_seed, w, h, p010, sao_luma, sao_chroma, sdh, ts, qp, slice_ctus,
                          tag, mode, qg_depth, slice_limit, minimal_every, merge_percent);
    if (ctus < 0) $fatal(1, "generator refused the picture");
    $display(
        "frame %0d: %0dx%0d, %0d bits, SAO %0d%0d, SDH %0d, TS %0d, QP %0d, slices of %0d, mode %0d, QG depth %0d",
        frame_seed % 100, w, h, p010 ? 10 : 8, sao_luma, sao_chroma, sdh, ts, qp, slice_ctus, mode,
        qg_depth);
    exp_tag = tag;
    dependent = 0;
    for (int i = 0; i < model_token_count(); i++) begin
      jr_tok_t t;
      t.kind = 2'(model_token_kind(i));
      t.addr = CTU_ADDR_W'(model_token_address(i));
      t.data = 8'(model_token_data(i));
      t.dependent = 1'(model_token_dependent(i));
      if (t.kind == TOK_SEG_START && t.dependent) dependent++;
      exp_tok.push_back(t);
    end
    if (slice_limit != 0) begin
      string over;
      over = model_oversize() ? ", one or more over the limit" : "";
      $display("  byte limit %0d: %0d segments in the model, %0d of them dependent%s", slice_limit,
               model_segment_count(), dependent, over);
      if ($test$plusargs("segments")) $write("%s", model_segments());
    end
    for (int k = 0; k < REACHED_KINDS; k++) reached[k] += stim_reached(k);
    for (int c = 0; c < ctus; c++) begin
      exp_ctu.push_back(c);
      exp_bits.push_back(model_fb_bits(c));
      exp_bins.push_back(model_fb_bins(c));
      exp_cycles.push_back(model_fb_cycles(c));
      bins_total += model_fb_bins(c);
    end

    cfg = '0;
    cfg.tag = FRAME_TAG_W'(tag);
    cfg.fmt_p010 = 1'(p010);
    cfg.pic_w = PIC_DIM_W'(w);
    cfg.pic_h = PIC_DIM_W'(h);
    cfg.qp = QP_W'(qp);
    cfg.sao_luma = 1'(sao_luma);
    cfg.sao_chroma = 1'(sao_chroma);
    cfg.sdh_en = 1'(sdh);
    cfg.ts_en = 1'(ts);
    cfg.slice_ctus = CTU_ADDR_W'(slice_ctus);
    cfg.qg_depth = 2'(qg_depth);
    cfg.deblock_dis = 1'($urandom_range(1));
    cfg.slice_bytes = 16'(slice_limit);
    cfg.beta_offset_div2 = 4'($urandom_range(12) - 6);
    cfg.tc_offset_div2 = 4'($urandom_range(12) - 6);
    cfg.cb_qp_offset = 5'($urandom_range(24) - 12);
    cfg.cr_qp_offset = 5'($urandom_range(24) - 12);
    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    @(posedge clk);

    // The context set of the frame is computed at frame start, 34 cycles
    for (int cycle = 0; cycle < 40 && !idle; cycle++) @(posedge clk);
    check(idle, "idle once the context set is ready, until the first record");
    start = $time;
    fork
      feed_ring(ctus);
      feed_sao(ctus);
    join
    while (exp_tok.size() > 0 || exp_ctu.size() > 0) @(posedge clk);
    frame_cycles += ($time - start) / 2;
    repeat (2) @(posedge clk);
    check(idle, "idle after the frame end token");
    check(ring_rd_ptr == wr_ptr, "ring read pointer at the write pointer after the frame");
    while (!nal_idle || ring_rptr != ring_wptr) @(posedge clk);
    repeat (4) @(posedge clk);
    check(oversize_seg == 1'(model_oversize()), $sformatf(
          "over-limit segment flag %0d, model %0d", oversize_seg, model_oversize()));
    // The packer keeps a stream beat across a one-cycle abort and writes it ahead
    // of the next frame's parameter sets, so that frame is decoded only on request
    if (after_abort && !$test$plusargs("decode_after_abort")) begin
      $display("frame %0d follows an abort: ffmpeg not run (+decode_after_abort runs it)",
               frame_seed % 100);
      stream.delete();
    end else begin
      run_ffmpeg($sformatf("frame%0d.hevc", frame_seed % 100));
    end
    after_abort = 0;
  endtask

  // A frame cut short by an abort: what was committed is dropped, and the next
  // frame must code normally
  int aborts = 0;
  bit after_abort = 0;

  task automatic abort_frame(input int frame_seed, input int w, input int h, input int cut);
    int ctus;
    ctus = stim_frame_new(frame_seed, w, h, 1, 1, 1, 1, 1, 30, 0, frame_seed % 4, 0, 1, 0, 0, 20);
    exp_tag = frame_seed % 4;
    loose = 1;
    cfg.tag = FRAME_TAG_W'(exp_tag);
    cfg.pic_w = PIC_DIM_W'(w);
    cfg.pic_h = PIC_DIM_W'(h);
    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    fork
      feed_ring(ctus);
      feed_sao(ctus);
    join_none
    repeat (cut) @(posedge clk);
    disable fork;
    ring_wr_en <= 1'b0;
    ring_commit <= 1'b0;
    sao_valid <= 1'b0;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    exp_tok.delete();
    @(posedge clk);
    exp_ctu.delete();
    exp_bits.delete();
    exp_bins.delete();
    exp_cycles.delete();
    wr_ptr = ring_commit_ptr;
    repeat (4) @(posedge clk);
    check(idle, "idle after abort");
    check(ring_rd_ptr == wr_ptr, "ring emptied by abort");
    check(!tok_valid && !fb_valid, "no tokens or feedback after abort");
    // The packer may still write what it had before the abort; wait until the
    // stream write pointer has rested for a while
    begin
      int rest;
      logic [AXI_ADDR_W-1:0] last;
      rest = 0;
      last = ring_wptr;
      while (rest < 500) begin
        @(posedge clk);
        rest = (ring_wptr == last && ring_rptr == ring_wptr) ? rest + 1 : 0;
        last = ring_wptr;
      end
    end
    after_abort = 1;
    stream.delete();
    loose = 0;
    aborts++;
  endtask

  initial begin
    int cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("watchdog expired: tokens left %0d, seen %0d, feedback left %0d", exp_tok.size(),
                 tokens_seen, exp_ctu.size());
        $display("walker %s, residual %s, cursor %0d, commit %0d, write %0d, sao %0d/%0d",
                 u_dut.u_walk.state_r.name(), u_dut.u_resid.state_r.name(), u_dut.u_walk.cursor_r,
                 u_dut.commit_ptr_r, wr_ptr, sao_valid, sao_ready);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    int frame;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    cfg = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(idle, "idle after reset");

    frame = 0;

    // One frame given on the command line, for reproducing a failure
    begin
      int a[12];
      string spec;
      if ($value$plusargs("frame=%s", spec)) begin
        void'($sscanf(
            spec,
            "%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d",
            a[0],
            a[1],
            a[2],
            a[3],
            a[4],
            a[5],
            a[6],
            a[7],
            a[8],
            a[9],
            a[10],
            a[11]
        ));
        run_frame(a[0], a[1], a[2], a[3], a[4], a[5], a[6], a[7], a[8], a[9], a[10], a[11]);
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "mismatches");
        $finish;
      end
    end

    // Directed shapes: all 64x64, all 8x8 NxN, no residual, large levels
    run_frame(seed * 100 + frame++, 128, 128, 1, 1, 1, 0, 0, 32, 0, 1, 0);
    run_frame(seed * 100 + frame++, 128, 64, 1, 1, 1, 1, 1, 27, 0, 2, 2);
    run_frame(seed * 100 + frame++, 192, 128, 0, 0, 0, 0, 0, 37, 0, 4, 1);
    run_frame(seed * 100 + frame++, 64, 64, 1, 0, 1, 1, 1, 22, 0, 3, 2);
    run_frame(seed * 100 + frame++, 64, 64, 0, 1, 0, 0, 1, 51, 0, 3, 0);

    // The widest picture of the build, two CTU rows, without residual
    run_frame(seed * 100 + frame++, MAX_PIC_WIDTH - 24, 72, 1, 1, 1, 0, 0, 34, 0, 4, 0);

    // Aborts early and late in a frame, then normal frames again
    abort_frame(seed * 100 + 90, 256, 128, 300);
    abort_frame(seed * 100 + 91, 128, 128, 3000);
    run_frame(seed * 100 + frame++, 128, 64, 1, 1, 1, 1, 0, 30, 0, 0, 1);

    // Random pictures, edges off the CTU and 8x8 grid, slices, SAO and tool mixes
    for (int f = 0; f < 14; f++) begin
      int w;
      int h;
      w = $urandom_range(256, 8);
      h = $urandom_range(200, 8);
      ready_percent = (f % 3 == 0) ? 40 : 100;
      gap_percent = (f % 4 == 1) ? 30 : 0;
      run_frame(seed * 100 + frame++, w, h, $urandom_range(1), $urandom_range(1), $urandom_range(1),
                $urandom_range(1), $urandom_range(1), $urandom_range(51), $urandom_range(1
                ) ? $urandom_range(5, 1) : 0, 0, $urandom_range(2));
    end

    // A byte limit that no segment reaches. The check runs after every CTU that
    // does not end its slice, under stream stalls and ring gaps, and the stream
    // must not change.
    slice_limit   = 16'hffff;
    ready_percent = 40;
    gap_percent   = 30;
    run_frame(seed * 100 + frame++, 200, 130, 1, 1, 1, 1, 0, 27, 0, 0, 1);
    run_frame(seed * 100 + frame++, 250, 70, 0, 0, 1, 0, 1, 35, 3, 0, 2);
    ready_percent = 100;
    gap_percent   = 0;
    run_frame(seed * 100 + frame++, 130, 190, 1, 1, 0, 1, 1, 22, 2, 0, 0);
    slice_limit = 0;

    // Slices that start in mid-row, with merges asked for wherever the syntax has them
    merge_percent = 60;
    run_frame(seed * 100 + frame++, 256, 192, 1, 1, 1, 1, 0, 30, 3, 0, 1);
    run_frame(seed * 100 + frame++, 416, 240, 0, 1, 1, 0, 1, 33, 5, 0, 0);

    // Byte limits that break slices into dependent segments, in mid-row and next to
    // slice starts, with SAO merges across the segment edges
    slice_limit = 600;
    run_frame(seed * 100 + frame++, 256, 192, 1, 1, 1, 1, 0, 30, 0, 0, 1);
    slice_limit = 900;
    ready_percent = 40;
    gap_percent = 30;
    run_frame(seed * 100 + frame++, 416, 240, 0, 1, 1, 0, 1, 33, 5, 0, 2);
    ready_percent = 100;
    gap_percent = 0;
    slice_limit = 300;
    run_frame(seed * 100 + frame++, 200, 120, 1, 1, 1, 1, 1, 37, 4, 4, 0);

    // A limit below the size of one CTU: every CTU makes its own segment
    slice_limit = 40;
    run_frame(seed * 100 + frame++, 192, 128, 1, 1, 1, 0, 0, 27, 0, 0, 1);

    // CTUs coded minimally among ordinary ones, with and without a byte limit
    minimal_every = 3;
    slice_limit = 0;
    run_frame(seed * 100 + frame++, 200, 130, 1, 1, 1, 1, 0, 30, 4, 0, 1);
    slice_limit = 500;
    run_frame(seed * 100 + frame++, 256, 128, 0, 1, 1, 0, 1, 25, 0, 3, 0);
    minimal_every = 0;
    slice_limit = 0;
    merge_percent = 20;

    for (int k = 0; k < REACHED_KINDS; k++) begin
      $display("reached %0d times: %s", reached[k], reached_name[k]);
      check(reached[k] > 0, $sformatf("the directed frames never reached %s", reached_name[k]));
    end
    $display("frames %0d, %0d decoded by ffmpeg, bins %0d in %0d cycles, longest CTU %0d cycles",
             frame, decoded, bins_total, frame_cycles, fb_cycles_max);
    $display("coder ops %0d, walker and binarizer bubbles %0d, aborts %0d", ops_taken, bubbles,
             aborts);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
