// Coder and context-initialisation tests against the reference model's coder
module tb_cabac;
  import jr_pkg::*;
  import jr_cabac_pkg::*;

  import "DPI-C" function int model_init_state(
    input int ctx,
    input int qp
  );
  import "DPI-C" function void model_clear();
  import "DPI-C" function void model_load_ctx(input int qp);
  import "DPI-C" function int model_ctx(input int ctx);
  import "DPI-C" function void model_decision(
    input int ctx,
    input int bin
  );
  import "DPI-C" function void model_bypass(input int bin);
  import "DPI-C" function void model_terminate(input int bin);
  import "DPI-C" function int model_stall_bypass();
  import "DPI-C" function int model_byte_count();
  import "DPI-C" function int model_byte(input int i);
  import "DPI-C" function int model_take_bits();
  import "DPI-C" function int model_longest_held();

  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int seed = 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL: %s", what);
    end
  endtask

  // Context initialisation
  logic init_start = 1'b0;
  logic [QP_W-1:0] init_qp = '0;
  logic init_busy;
  jr_ctx_set_t init_ctx;

  jr_ctx_init u_init (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(init_start),
      .i_qp   (init_qp),
      .o_busy (init_busy),
      .o_ctx  (init_ctx)
  );

  // Coder
  logic op_valid = 1'b0;
  logic op_ready;
  jr_bin_op_t op = '0;
  jr_ctx_set_t coder_ctx;
  logic ctu_done;
  logic [31:0] ctu_bits;
  logic [23:0] ctu_bins;
  logic [FRAME_TAG_W-1:0] ctu_tag;
  logic [CTU_ADDR_W-1:0] ctu_addr;
  logic tok_valid;
  logic tok_ready = 1'b0;
  jr_tok_t tok;
  logic coder_empty;

  jr_cabac_bac u_bac (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (op_valid),
      .o_ready    (op_ready),
      .i_op       (op),
      .i_init_ctx (init_ctx),
      .o_ctx      (coder_ctx),
      .o_ctu_done (ctu_done),
      .o_ctu_bits (ctu_bits),
      .o_ctu_bins (ctu_bins),
      .o_ctu_tag  (ctu_tag),
      .o_ctu_addr (ctu_addr),
      .o_tok_valid(tok_valid),
      .i_tok_ready(tok_ready),
      .o_tok      (tok),
      .o_empty    (coder_empty)
  );

  // Expected results
  jr_tok_t exp_tok[$];
  int exp_bits[$];
  int exp_bins[$];
  jr_ctx_set_t exp_ctx[$];
  jr_bin_op_t ops[$];
  int ready_percent = 100;

  task automatic run_init(input int qp);
    @(posedge clk);
    init_qp <= QP_W'(qp);
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    @(posedge clk);
    while (init_busy) @(posedge clk);
  endtask

  function automatic jr_tok_t make_tok(input logic [1:0] kind, input int data, input int dep,
                                       input int addr);
    jr_tok_t t;
    t.kind = kind;
    t.data = 8'(data);
    t.dependent = 1'(dep);
    t.addr = CTU_ADDR_W'(addr);
    return t;
  endfunction

  // Bins of one random op, coded in the reference at once
  function automatic jr_bin_op_t random_bins(input int mode, input int mps_percent);
    jr_bin_op_t o;
    int stall;
    o = '0;
    o.op = OP_BINS;
    o.regular = ($urandom_range(99) < ((mode == 1) ? 2 : 80));
    o.ctx = CTX_IDX_W'($urandom_range(NUM_CTX - 1));
    if (o.regular) begin
      int st;
      st = model_ctx(int'(o.ctx));
      o.bin = ($urandom_range(99) < mps_percent) ? st[6] : ~st[6];
      model_decision(int'(o.ctx), int'(o.bin));
    end
    o.byp_count = BYPASS_CNT_W'($urandom_range(4));
    for (int i = 0; i < int'(o.byp_count); i++) begin
      int b;
      b = $urandom_range(1);
      if (mode == 1) begin
        stall = model_stall_bypass();
        if (stall >= 0) b = stall;
      end
      model_bypass(b);
      o.byp_bits = {o.byp_bits[2:0], 1'(b)};
    end
    return o;
  endfunction

  // One segment with its CTUs, queued for the coder and coded in the reference
  task automatic build_segment(input int addr, input int dep, input int qp, input int ctus,
                               input int mode);
    jr_bin_op_t o;
    int first_byte;
    o = '0;
    o.op = OP_SEG_START;
    o.addr = CTU_ADDR_W'(addr);
    o.dependent = 1'(dep);
    ops.push_back(o);
    exp_tok.push_back(make_tok(TOK_SEG_START, 0, dep, addr));
    first_byte = model_byte_count();
    if (!dep) model_load_ctx(qp);
    for (int c = 0; c < ctus; c++) begin
      int nbins;
      int mps_percent;
      nbins = $urandom_range(300, 1);
      mps_percent = (mode == 2) ? 50 : $urandom_range(98, 60);
      for (int i = 0; i < nbins; i++) begin
        ops.push_back(random_bins(mode, mps_percent));
      end
      // The CTU closes with its terminating bin, or with the segment end that follows it
      o = '0;
      o.op = OP_TERM;
      o.bin = (c == ctus - 1);
      o.ctu_end = (c != ctus - 1);
      o.addr = CTU_ADDR_W'(addr + c);
      ops.push_back(o);
      model_terminate(int'(o.bin));
      exp_bits.push_back(model_take_bits());
      exp_bins.push_back(-1);
      begin
        jr_ctx_set_t s;
        for (int k = 0; k < NUM_CTX; k++) s[k] = CTX_STATE_W'(model_ctx(k));
        exp_ctx.push_back(s);
      end
    end
    for (int i = first_byte; i < model_byte_count(); i++) begin
      exp_tok.push_back(make_tok(TOK_BYTE, model_byte(i), 0, 0));
    end
    o = '0;
    o.op = OP_SEG_END;
    o.ctu_end = 1'b1;
    ops.push_back(o);
    exp_tok.push_back(make_tok(TOK_SEG_END, 0, 0, 0));
  endtask

  // Drive ops. The start of a slice loads the contexts, so before it the coder drains
  // and the init unit runs.
  int ctx_loads[$];
  int drive_state = 0;
  bit driving = 0;

  always @(posedge clk) begin
    if (rst_n && driving) begin
      case (drive_state)
        0: begin
          if (!op_valid || op_ready) begin
            op_valid <= 1'b0;
            if (ops.size() > 0) begin
              if (ops[0].op == OP_SEG_START && !ops[0].dependent) begin
                drive_state <= 1;
              end else begin
                op <= ops.pop_front();
                op_valid <= 1'b1;
              end
            end
          end
        end
        1: begin
          if (coder_empty && !op_valid) begin
            init_qp <= QP_W'(ctx_loads.pop_front());
            init_start <= 1'b1;
            drive_state <= 2;
          end
        end
        2: begin
          init_start  <= 1'b0;
          drive_state <= 3;
        end
        3: begin
          if (!init_busy) begin
            op <= ops.pop_front();
            op_valid <= 1'b1;
            drive_state <= 0;
          end
        end
        default: drive_state <= 0;
      endcase
    end
  end

  // Coder throughput: bin ops accepted against cycles they were offered
  int bin_ops = 0;
  int bin_offered = 0;

  always @(posedge clk) begin
    if (rst_n && op_valid && op.op == OP_BINS) begin
      bin_offered++;
      if (op_ready) bin_ops++;
    end
  end

  // Token and feedback checks
  int tokens_seen = 0;
  int marks_seen = 0;
  int ctus_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      tok_ready <= ($urandom_range(99) < ready_percent);
      if (tok_valid && tok_ready) begin
        jr_tok_t e;
        tokens_seen++;
        if (tok.kind != TOK_BYTE) marks_seen++;
        if (exp_tok.size() == 0) begin
          check(1'b0, "token without expectation");
        end else begin
          e = exp_tok.pop_front();
          check(tok == e, $sformatf(
                "token %0d (after %0d markers): got %0d/%02x want %0d/%02x",
                tokens_seen,
                marks_seen,
                tok.kind,
                tok.data,
                e.kind,
                e.data
                ));
        end
      end
      if (ctu_done) begin
        ctus_seen++;
        check(int'(ctu_bits) == exp_bits.pop_front(), $sformatf(
              "CTU %0d bits %0d", ctus_seen, ctu_bits));
        void'(exp_bins.pop_front());
        check(coder_ctx == exp_ctx.pop_front(), $sformatf("CTU %0d contexts", ctus_seen));
      end
    end
  end

  initial begin
    int cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("watchdog expired: ops left %0d, tokens left %0d, seen %0d, ready %0d, empty %0d",
                 ops.size(), exp_tok.size(), tokens_seen, op_ready, coder_empty);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Context initialisation for every QP value
    for (int qp = 0; qp < 64; qp++) begin
      bit ok;
      run_init(qp);
      ok = 1'b1;
      for (int k = 0; k < NUM_CTX; k++) begin
        if (int'(init_ctx[k]) != model_init_state(k, qp)) ok = 1'b0;
      end
      check(ok, $sformatf("context init at QP %0d", qp));
    end

    // Random, outstanding-heavy and equiprobable bin streams
    model_clear();
    for (int seg = 0; seg < 24; seg++) begin
      int qp;
      int dep;
      qp  = $urandom_range(51);
      dep = (seg % 3 == 2);
      if (!dep) ctx_loads.push_back(qp);
      build_segment(seg * 8, dep, qp, $urandom_range(6, 1), seg % 3);
      ready_percent = (seg % 2) ? 100 : 40;
    end
    begin
      jr_bin_op_t o;
      o = '0;
      o.op = OP_FRAME_END;
      ops.push_back(o);
      exp_tok.push_back(make_tok(TOK_FRAME_END, 0, 0, 0));
    end
    $display("model: %0d bytes, longest held run %0d", model_byte_count(), model_longest_held());
    check(model_longest_held() >= 64, "outstanding runs of at least 64 bits exercised");
    driving = 1;
    while (exp_tok.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    check(coder_empty, "coder empty at the end");
    check(exp_bits.size() == 0, "all CTU ends seen");
    $display("bin ops accepted in %0d of %0d offered cycles", bin_ops, bin_offered);
    check(bin_ops * 100 >= bin_offered * 90, "coder takes a bin op in at least 90% of cycles");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
