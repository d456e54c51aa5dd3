// Rate control unit testbench
module tb_rc;
  timeunit 1ns; timeprecision 100ps;

  import jr_pkg::*;

  // Expected QPs come from the reference model's rate control
  import "DPI-C" function int jr_model_rc_frame(
    input int rc_enable,
    input int qp,
    input int qg_depth,
    input int p010,
    input int ctu_count,
    input int two_pass_ctus,
    input int unsigned target_bits,
    input int unsigned cap_bits
  );
  import "DPI-C" function int jr_model_rc_ctu(
    input int pass1,
    input int address,
    input int slice_start,
    input int unsigned satd_ctu,
    input int unsigned satd_qg[16],
    output int qg_qp[16]
  );
  import "DPI-C" function void jr_model_rc_feedback(
    input int pass1,
    input int address,
    input int unsigned bits
  );
  import "DPI-C" function int jr_model_rc_allowance(input int p010);
  import "DPI-C" function int jr_model_rc_room_frame(
    input int width,
    input int height,
    input int sao_luma,
    input int sao_chroma,
    input int byte_limit,
    input int slice_ctus,
    input int unsigned cap_bits,
    input int unsigned parameter_bits
  );
  import "DPI-C" function void jr_model_rc_bound(
    input int address,
    input longint bound
  );
  import "DPI-C" function int jr_model_rc_room(
    input int pass1,
    input int address,
    output int unsigned allowance,
    output int minimal
  );

  localparam int WATCHDOG = 2_000_000;
  localparam int MAX_CTUS = 128;

  logic                                clk;
  logic                                rst_n;
  jr_cfg_t                             cfg;
  logic                                frame_start;
  logic                                abort;
  logic                                in_valid;
  logic                                in_ready;
  jr_ctu_desc_t                        in_desc;
  logic         [          31:0]       satd_ctu;
  logic         [QG_PER_CTU-1:0][23:0] satd_qg;
  logic                                out_valid;
  logic                                out_ready;
  jr_ctu_desc_t                        out_desc;
  jr_qp_set_t                          qp_set;
  logic                                fb_valid;
  jr_fb_t                              fb;
  logic         [          31:0]       qp_sum;
  logic                                idle;
  logic                                param_valid;
  logic         [          31:0]       param_bytes;
  logic                                bound_valid;
  logic         [          31:0]       bound;
  logic                                floor_set;

  int                                  passed = 0;
  int                                  failed = 0;
  int                                  seed = 1;
  longint                              cycle = 0;

  jr_rc dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame_start(frame_start),
      .i_abort      (abort),
      .i_desc_valid (in_valid),
      .o_desc_ready (in_ready),
      .i_desc       (in_desc),
      .i_satd_ctu   (satd_ctu),
      .i_satd_qg    (satd_qg),
      .o_desc_valid (out_valid),
      .i_desc_ready (out_ready),
      .o_desc       (out_desc),
      .o_qp_set     (qp_set),
      .i_fb_valid   (fb_valid),
      .i_fb         (fb),
      .i_param_valid(param_valid),
      .i_param_bytes(param_bytes),
      .i_bound_valid(bound_valid),
      .i_bound      (bound),
      .o_qp_sum     (qp_sum),
      .o_coder_budget(),
      .o_floor_set  (floor_set),
      .o_idle       (idle)
  );

  // The cap is checked outside the first of two passes
  function automatic bit room_on();
    return cfg.cap_bits != '0 && !cfg.first_pass;
  endfunction

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Coder model: reports each CTU in order, a random time after it left
  int fb_sent;
  int fb_seen;
  int fb_due[$];
  int fb_hold;
  int out_count;
  int ready_pct;
  int bits_lo;
  int bits_hi;
  longint frame_qp_sum;
  int minimal_count = 0;
  int room_count = 0;
  int floor_count = 0;

  always @(posedge clk) begin
    if (!rst_n || frame_start || abort) fb_seen <= 0;
    else if (fb_valid) fb_seen <= fb_seen + 1;
  end

  always @(posedge clk) begin
    if (!rst_n || frame_start || abort) begin
      fb_valid <= 1'b0;
    end else begin
      fb_valid <= 1'b0;
      if (fb_due.size() > 0 && fb_hold == 0) begin
        if (fb_due[0] <= cycle) begin
          void'(fb_due.pop_front());
          fb_valid     <= 1'b1;
          fb.tag       <= cfg.tag;
          fb.addr      <= CTU_ADDR_W'(fb_sent);
          fb.bits      <= 32'($urandom_range(bits_lo, bits_hi));
          fb.bin_count <= '0;
          fb.cycles    <= '0;
          fb_sent++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fb_valid && !abort) begin
      jr_model_rc_feedback(int'(cfg.first_pass), int'(fb.addr), fb.bits);
    end
  end

  // Stage 2: the final bound of each CTU, in order, a random time after it left. A bound
  // is sometimes far above the others, so that the room runs out.
  int bound_sent;
  int bound_due[$];
  int bound_hi;

  always @(posedge clk) begin
    if (!rst_n || frame_start || abort) begin
      bound_valid <= 1'b0;
    end else begin
      bound_valid <= 1'b0;
      if (bound_due.size() > 0 && bound_due[0] <= cycle) begin
        longint unscaled;
        void'(bound_due.pop_front());
        unscaled = $urandom_range(60, bound_hi);
        if ($urandom_range(0, 15) == 0) unscaled = $urandom_range(20_000, 102_400);
        jr_model_rc_bound(bound_sent, unscaled);
        bound_valid <= 1'b1;
        bound <= 32'((3 * unscaled + 1) / 2);
        bound_sent++;
      end
    end
  end

  // SATD given with each CTU of the pass, for the model
  int unsigned sent_satd[MAX_CTUS];
  int unsigned sent_satd_qg[MAX_CTUS][16];

  // Output side: random ready, checks on each CTU
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && !abort) begin
      if (cfg.rc_en) begin
        int expected_qp;
        int expected_qg [16];
        expected_qp = jr_model_rc_ctu(
          int'(out_desc.pass1),
          int'(out_desc.addr),
          int'(out_desc.first_in_slice),
          sent_satd[out_desc.addr],
          sent_satd_qg[out_desc.addr],
          expected_qg
        );
        check(expected_qp >= 0, $sformatf(
              "model refuses CTU %0d pass1 %0d (%0d)", out_desc.addr, out_desc.pass1, expected_qp));
        check(int'(qp_set.ctu_qp) == expected_qp, $sformatf(
              "CTU %0d pass1 %0d: ctu_qp %0d, model %0d",
              out_desc.addr,
              out_desc.pass1,
              qp_set.ctu_qp,
              expected_qp
              ));
        for (int b = 0; b < QG_PER_CTU; b++) begin
          check(int'(qp_set.qg_qp[b]) == expected_qg[b], $sformatf(
                "CTU %0d pass1 %0d: QP of 16x16 block %0d is %0d, model %0d",
                out_desc.addr,
                out_desc.pass1,
                b,
                qp_set.qg_qp[b],
                expected_qg[b]
                ));
        end
      end else begin
        check(qp_set.ctu_qp == cfg.qp, "ctu_qp");
        check(qp_set.qg_qp == {QG_PER_CTU{cfg.qp}}, "qg_qp");
      end
      if (room_on()) begin
        int unsigned expected_allowance;
        int expected_minimal;
        int status;
        status = jr_model_rc_room(int'(out_desc.pass1), int'(out_desc.addr), expected_allowance,
                                  expected_minimal);
        check(status == 0, $sformatf("model has no room for CTU %0d (%0d)", out_desc.addr,
                                     status));
        check(qp_set.allowance == expected_allowance && qp_set.minimal == expected_minimal[0],
              $sformatf("CTU %0d: allowance %0d minimal %0d, model %0d and %0d", out_desc.addr,
                        qp_set.allowance, qp_set.minimal, expected_allowance, expected_minimal));
        if (qp_set.minimal) minimal_count++;
        if (!qp_set.minimal && qp_set.allowance < 32'(jr_model_rc_allowance(int'(cfg.fmt_p010))))
          room_count++;
      end else begin
        check(qp_set.allowance == 32'(jr_model_rc_allowance(int'(cfg.fmt_p010))) &&
              !qp_set.minimal, "allowance");
      end
      if (floor_set) floor_count++;
      check(!idle, "idle while a CTU is valid");
      if (!out_desc.pass1) frame_qp_sum += qp_set.ctu_qp;
      out_count++;
      fb_due.push_back(int'(cycle) + $urandom_range(1, 40));
      bound_due.push_back(int'(cycle) + $urandom_range(2, 60));
    end
  end

  // Lag-3 rule with rate control off, checked on every accepted descriptor
  bit stop_by_reset;
  always @(posedge clk) begin
    int pos;
    if (rst_n && in_valid && in_ready && !abort && !frame_start && !cfg.rc_en && !room_on()) begin
      pos = int'(in_desc.addr) - int'(in_desc.slice_addr);
      check(pos < 3 || fb_seen >= int'(in_desc.addr) - 2, $sformatf(
            "descriptor %0d slice %0d pass1 %0d taken with %0d reports",
            in_desc.addr,
            in_desc.slice_addr,
            in_desc.pass1,
            fb_seen
            ));
    end
  end

  // With rate control on, a CTU leaves only once the reports of its pass up to
  // three places back are in
  always @(posedge clk) begin
    int need;
    if (rst_n && out_valid && out_ready && !abort && (cfg.rc_en || room_on())) begin
      need = (int'(out_desc.addr) >= 3) ? int'(out_desc.addr) - 2 : 0;
      check(out_desc.pass1 == cfg.first_pass, "pass flag");
      check(fb_seen >= need, $sformatf(
            "CTU %0d pass1 %0d left with %0d reports", out_desc.addr, out_desc.pass1, fb_seen));
    end
  end

  // A descriptor that may go must not wait more than two cycles
  int stall;
  always @(posedge clk) begin
    if (!rst_n || !in_valid || in_ready || out_valid || cfg.rc_en || room_on()) begin
      stall <= 0;
    end else begin
      if (int'(in_desc.addr) - int'(in_desc.slice_addr) < 3 ||
          fb_seen >= int'(in_desc.addr) - 1) begin
        stall <= stall + 1;
        if (stall == 2) check(1'b0, "descriptor held with its feedback in");
      end
    end
  end

  // SATD of one CTU: QG sums of very different sizes, now and then all zero
  task automatic make_satd();
    int scale;
    longint total;
    scale = $urandom_range(0, 20);
    total = 0;
    for (int i = 0; i < QG_PER_CTU; i++) begin
      if ($urandom_range(0, 15) == 0 || scale == 0) satd_qg[i] = '0;
      else satd_qg[i] = 24'($urandom_range(0, (1 << scale) - 1) + (1 << (scale - 1)));
      total += longint'(satd_qg[i]);
    end
    satd_ctu = 32'(total);
  endtask

  // Inputs change only at the falling edge
  task automatic send_ctu(input int addr, input int cols, input int slice_addr, input bit pass1,
                          input bit last);
    bit taken;
    in_desc = '0;
    in_desc.tag = cfg.tag;
    in_desc.addr = CTU_ADDR_W'(addr);
    in_desc.x = CTU_COORD_W'(addr % cols);
    in_desc.y = CTU_COORD_W'(addr / cols);
    in_desc.slice_addr = CTU_ADDR_W'(slice_addr);
    in_desc.first_in_slice = (addr == slice_addr);
    in_desc.last_in_frame = last;
    in_desc.pass1 = pass1;
    make_satd();
    in_valid = 1'b1;
    forever begin
      #1;
      taken = in_ready;
      @(negedge clk);
      if (taken) break;
    end
    sent_satd[addr] = satd_ctu;
    for (int i = 0; i < QG_PER_CTU; i++) sent_satd_qg[addr][i] = 32'(satd_qg[i]);
    in_valid = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  // One job of cols x rows CTUs. With two passes the job runs as two frames,
  // the first with first_pass set, as the register block starts them.
  task automatic run_frame(input int cols, input int rows, input int slice_ctus, input int qp,
                           input bit rc, input int abort_at);
    int passes;
    int ctus;
    bit two_pass;
    ctus = cols * rows;
    cfg.qp = QP_W'(qp);
    cfg.tag = cfg.tag + 1'b1;
    cfg.rc_en = rc;
    cfg.pic_w = PIC_DIM_W'(cols * 64 - 2 * $urandom_range(0, 31));
    cfg.pic_h = PIC_DIM_W'(rows * 64 - 2 * $urandom_range(0, 31));
    cfg.qg_depth = 2'($urandom_range(0, 2));
    cfg.fmt_p010 = 1'($urandom_range(0, 1));
    cfg.two_pass_ctus = 7'($urandom_range(0, 3) == 0 ? $urandom_range(0, 127) : 64);
    cfg.target_bits = 32'($urandom_range(100, 400_000));
    cfg.cap_bits = ($urandom_range(0, 2) == 0) ? '0 :
        cfg.target_bits + 32'($urandom_range(0, 100_000)) - 32'($urandom_range(0, 50));
    // Caps from below the frame's reserves to a few thousand bits a CTU
    if (cfg.cap_bits != '0 && $urandom_range(0, 1) == 0)
      cfg.cap_bits = 32'($urandom_range(1, ctus * 4000));
    cfg.sao_luma = 1'($urandom_range(0, 1));
    cfg.sao_chroma = 1'($urandom_range(0, 1));
    cfg.slice_bytes = ($urandom_range(0, 3) == 0) ? 16'($urandom_range(200, 2000)) : '0;
    cfg.slice_ctus = CTU_ADDR_W'(slice_ctus);
    bound_hi = $urandom_range(100, 4000);
    bits_lo = $urandom_range(0, 2000);
    bits_hi = bits_lo + $urandom_range(0, 60_000);
    if ($urandom_range(0, 15) == 0) bits_hi = 1_500_000;
    two_pass = rc && cfg.two_pass_ctus != 0 && ctus <= int'(cfg.two_pass_ctus);
    passes = jr_model_rc_frame(
        int'(rc),
        qp,
        int'(cfg.qg_depth),
        int'(cfg.fmt_p010),
        ctus,
        int'(cfg.two_pass_ctus),
        cfg.target_bits,
        cfg.cap_bits
    );
    check(passes == (two_pass ? 2 : 1), "pass count agrees with the model");
    for (int p = 0; p < passes; p++) begin
      cfg.first_pass = two_pass && p == 0;
      frame_qp_sum = 0;
      fb_sent = 0;
      fb_due.delete();
      bound_sent = 0;
      bound_due.delete();
      param_valid = 1'b0;
      param_bytes = 32'($urandom_range(40, 140));
      check(jr_model_rc_room_frame(int'(cfg.pic_w), int'(cfg.pic_h), int'(cfg.sao_luma),
                                   int'(cfg.sao_chroma), int'(cfg.slice_bytes), slice_ctus,
                                   cfg.cap_bits, 8 * param_bytes) == 0, "room frame set up");
      @(negedge clk);
      frame_start = 1'b1;
      @(negedge clk);
      frame_start = 1'b0;
      // The packer writes the parameter sets of a coded pass only
      if (!cfg.first_pass) begin
        fork
          begin
            repeat ($urandom_range(1, 300)) @(negedge clk);
            param_valid = 1'b1;
          end
        join_none
      end
      for (int a = 0; a < ctus; a++) begin
        if (a == abort_at && p == passes - 1) begin
          if (stop_by_reset) rst_n = 1'b0;
          else abort = 1'b1;
          @(negedge clk);
          rst_n = 1'b1;
          abort = 1'b0;
          check(idle && !in_ready && !out_valid, "idle after abort or reset");
          return;
        end
        // Hold feedback now and then to make CTUs wait
        fb_hold = ($urandom_range(0, 9) == 0) ? 1 : 0;
        if (fb_hold != 0) begin
          fork
            begin
              repeat ($urandom_range(20, 80)) @(posedge clk);
              fb_hold = 0;
            end
          join_none
        end
        send_ctu(a, cols, slice_ctus == 0 ? 0 : (a / slice_ctus) * slice_ctus, cfg.first_pass,
                 a == ctus - 1);
      end
      // The unit idles while it waits for reports, so a first pass ends once the last of
      // its reports is in and the unit is idle again
      while (!idle || (cfg.first_pass && fb_due.size() > 0)) @(posedge clk);
      repeat (2) @(posedge clk);
      while (!idle) @(posedge clk);
      check(qp_sum == 32'(frame_qp_sum), "qp_sum");
      while (fb_due.size() > 0) @(posedge clk);
      repeat (2) @(posedge clk);
      check(idle, "idle at frame end");
    end
    cfg.first_pass = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg = '0;
    frame_start = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    in_desc = '0;
    satd_ctu = '0;
    satd_qg = '0;
    fb_hold = 0;
    param_valid = 1'b0;
    param_bytes = '0;
    ready_pct = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(idle && !out_valid && !in_ready, "idle after reset");

    // Fixed QP
    run_frame(7, 4, 0, 32, 1'b0, -1);
    ready_pct = 60;
    run_frame(8, 5, 7, 22, 1'b0, -1);
    run_frame(2, 1, 0, 51, 1'b0, -1);
    ready_pct = 30;
    run_frame(5, 4, 4, 0, 1'b0, 13);

    // Rate control, one and two passes, with an abort and a reset mid-frame
    ready_pct = 80;
    run_frame(7, 4, 0, 32, 1'b1, -1);
    run_frame(4, 3, 5, 37, 1'b1, -1);
    run_frame(1, 1, 0, 27, 1'b1, -1);
    run_frame(8, 9, 10, 22, 1'b1, -1);
    run_frame(6, 5, 0, 33, 1'b1, 21);
    stop_by_reset = 1'b1;
    run_frame(6, 5, 0, 33, 1'b1, 17);
    stop_by_reset = 1'b0;
    for (int f = 0; f < 24; f++) begin
      ready_pct = $urandom_range(20, 100);
      run_frame($urandom_range(1, 12), $urandom_range(1, 8), $urandom_range(0, 8), $urandom_range(
                0, 51), 1'($urandom_range(0, 3) != 0), -1);
    end

    $display("%0d CTUs under the room, %0d marked minimal, %0d with the coder floor", room_count,
             minimal_count, floor_count);
    check(room_count > 0 && minimal_count > 0 && floor_count > 0,
          "coverage: the room, the minimal mark and the coder floor each act");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end
endmodule
