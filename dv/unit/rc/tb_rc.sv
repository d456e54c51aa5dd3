// Rate control unit testbench
module tb_rc;
  timeunit 1ns; timeprecision 100ps;

  import jr_pkg::*;

  localparam int WATCHDOG = 200_000;
  localparam int MAX_CTUS = 64;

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
      .o_qp_sum     (qp_sum),
      .o_idle       (idle)
  );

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
  int out_pass1_count;
  int ready_pct;
  bit out_seen_pass1[$];
  longint frame_qp_sum;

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
          fb_valid  <= 1'b1;
          fb.tag    <= cfg.tag;
          fb.addr   <= CTU_ADDR_W'(fb_sent);
          fb.bits   <= 32'($urandom_range(100, 5000));
          fb.bin_count <= '0;
          fb.cycles <= '0;
          fb_sent++;
        end
      end
    end
  end

  // Output side: random ready, checks on each CTU
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && !abort) begin
      check(qp_set.ctu_qp == cfg.qp, "ctu_qp");
      check(qp_set.qg_qp == {QG_PER_CTU{cfg.qp}}, "qg_qp");
      check(qp_set.allowance == 32'hFFFF_FFFF && !qp_set.minimal, "allowance");
      check(!idle, "idle while a CTU is valid");
      if (!out_desc.pass1) frame_qp_sum += cfg.qp;
      out_count++;
      fb_due.push_back(int'(cycle) + $urandom_range(1, 40));
    end
  end

  // Lag-3 rule, checked on every accepted descriptor
  int pass1_len;
  bit stop_by_reset;
  always @(posedge clk) begin
    int base;
    int pos;
    if (rst_n && in_valid && in_ready && !abort && !frame_start) begin
      base = in_desc.pass1 ? 0 : pass1_len;
      pos  = int'(in_desc.addr) - int'(in_desc.slice_addr);
      check(pos < 3 || fb_seen >= base + int'(in_desc.addr) - 2, $sformatf(
            "descriptor %0d slice %0d pass1 %0d taken with %0d reports, dut %0d",
            in_desc.addr,
            in_desc.slice_addr,
            in_desc.pass1,
            fb_seen,
            dut.fb_count_r
            ));
    end
  end

  // A CTU that may go must not be held for long
  int stall;
  always @(posedge clk) begin
    int base;
    if (!rst_n || !in_valid || in_ready || out_valid) begin
      stall <= 0;
    end else begin
      base = in_desc.pass1 ? 0 : pass1_len;
      if (int'(in_desc.addr) - int'(in_desc.slice_addr) < 3 || fb_seen >= base + int'(in_desc.addr) - 1) begin
        stall <= stall + 1;
        if (stall == 2) check(1'b0, "descriptor held with its feedback in");
      end
    end
  end

  // Inputs change only at the falling edge
  task automatic send_ctu(input int addr, input int slice_addr, input bit pass1, input bit last);
    bit taken;
    in_desc = '0;
    in_desc.tag = cfg.tag;
    in_desc.addr = CTU_ADDR_W'(addr);
    in_desc.slice_addr = CTU_ADDR_W'(slice_addr);
    in_desc.first_in_slice = (addr == slice_addr);
    in_desc.last_in_frame = last;
    in_desc.pass1 = pass1;
    satd_ctu = $urandom;
    in_valid = 1'b1;
    forever begin
      #1;
      taken = in_ready;
      @(negedge clk);
      if (taken) break;
    end
    in_valid = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  task automatic run_frame(input int ctus, input int slice_ctus, input int qp, input bit two_pass,
                           input int abort_at);
    int passes;
    cfg.qp = QP_W'(qp);
    cfg.tag = cfg.tag + 1'b1;
    frame_qp_sum = 0;
    fb_sent = 0;
    fb_due.delete();
    pass1_len = two_pass ? ctus : 0;
    @(negedge clk);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    check(!idle, "idle after frame start");
    passes = two_pass ? 2 : 1;
    for (int p = 0; p < passes; p++) begin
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
        send_ctu(a, slice_ctus == 0 ? 0 : (a / slice_ctus) * slice_ctus, p == 0 && two_pass,
                 a == ctus - 1);
      end
    end
    while (!idle) @(posedge clk);
    check(qp_sum == 32'(frame_qp_sum), "qp_sum");
    while (fb_due.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
    check(idle, "idle at frame end");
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
    ready_pct = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(idle && !out_valid && !in_ready, "idle after reset");

    run_frame(28, 0, 32, 1'b0, -1);
    ready_pct = 60;
    run_frame(40, 7, 22, 1'b0, -1);
    run_frame(2, 0, 51, 1'b0, -1);
    run_frame(28, 10, 27, 1'b1, -1);
    ready_pct = 30;
    run_frame(20, 4, 0, 1'b0, 13);
    stop_by_reset = 1'b1;
    run_frame(30, 0, 33, 1'b1, 21);
    stop_by_reset = 1'b0;
    ready_pct = 80;
    run_frame(12, 5, 37, 1'b1, -1);
    for (int f = 0; f < 6; f++) begin
      ready_pct = $urandom_range(20, 100);
      run_frame($urandom_range(1, MAX_CTUS), $urandom_range(0, 8), $urandom_range(0, 51),
                1'($urandom_range(0, 1)), -1);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end
endmodule
