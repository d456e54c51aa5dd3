// Unit testbench for jr_axi_wr_arb: two writer models and an AXI write slave
module tb_wr_arb;
  import jr_pkg::*;

  localparam int BURSTS = 400;
  localparam int WATCHDOG_CYCLES = 1000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [1:0] aw_valid;
  logic [1:0] aw_ready;
  jr_aw_t aw[2];
  logic [1:0] w_valid;
  logic [1:0] w_ready;
  jr_w_t w[2];
  logic [1:0] b_valid;
  logic [1:0] b_ready;
  logic [1:0] b_resp[2];

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic idle;

  jr_axi_wr_arb dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_aw0_valid(aw_valid[0]),
      .o_aw0_ready(aw_ready[0]),
      .i_aw0      (aw[0]),
      .i_w0_valid (w_valid[0]),
      .o_w0_ready (w_ready[0]),
      .i_w0       (w[0]),
      .o_b0_valid (b_valid[0]),
      .i_b0_ready (b_ready[0]),
      .o_b0_resp  (b_resp[0]),
      .i_aw1_valid(aw_valid[1]),
      .o_aw1_ready(aw_ready[1]),
      .i_aw1      (aw[1]),
      .i_w1_valid (w_valid[1]),
      .o_w1_ready (w_ready[1]),
      .i_w1       (w[1]),
      .o_b1_valid (b_valid[1]),
      .i_b1_ready (b_ready[1]),
      .o_b1_resp  (b_resp[1]),
      .o_awid     (awid),
      .o_awaddr   (awaddr),
      .o_awlen    (awlen),
      .o_awvalid  (awvalid),
      .i_awready  (awready),
      .o_wdata    (wdata),
      .o_wstrb    (wstrb),
      .o_wlast    (wlast),
      .o_wvalid   (wvalid),
      .i_wready   (wready),
      .i_bid      (bid),
      .i_bresp    (bresp),
      .i_bvalid   (bvalid),
      .o_bready   (bready),
      .o_idle     (idle)
  );

  int passed = 0;
  int failed = 0;
  int unsigned seed = 1;
  int gap_pct = 30;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_wr_arb: watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Bursts are made up front; address, length and data depend only on writer and index
  function automatic logic [AXI_ADDR_W-1:0] burst_addr(input int wr, input int k);
    return AXI_ADDR_W'((wr << 28) | (k << 8) | (($urandom() % 16) << 4));
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input int wr, input int k, input int beat);
    return {32'(wr), 32'(k), 32'(beat), 32'(wr * 7919 + k * 104729 + beat * 31)};
  endfunction

  function automatic logic [1:0] resp_of(input logic [AXI_ADDR_W-1:0] addr);
    return addr[5:4];
  endfunction

  jr_aw_t bursts[2][$];
  int aw_sent[2];
  int w_burst[2];
  int w_beat[2];
  int b_seen[2];

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    for (int wr = 0; wr < 2; wr++) begin
      for (int k = 0; k < BURSTS; k++) begin
        jr_aw_t a;
        a.addr = burst_addr(wr, k);
        a.len  = AXI_LEN_W'($urandom() % 16);
        bursts[wr].push_back(a);
      end
    end
  end

  function automatic bit chance(input int pct);
    return ($urandom() % 100) < pct;
  endfunction

  // Writer models. W may run ahead of AW, as the real writers do.
  for (genvar g = 0; g < 2; g++) begin : g_writer
    always @(posedge clk) begin
      if (!rst_n) begin
        aw_valid[g] <= 1'b0;
        w_valid[g]  <= 1'b0;
        b_ready[g]  <= 1'b0;
        aw_sent[g] = 0;
        w_burst[g] = 0;
        w_beat[g]  = 0;
        b_seen[g]  = 0;
      end else begin
        // Address
        if (aw_valid[g] && aw_ready[g]) aw_sent[g]++;
        if (!aw_valid[g] || aw_ready[g]) begin
          if (aw_sent[g] < BURSTS && !chance(gap_pct)) begin
            aw_valid[g] <= 1'b1;
            aw[g] <= bursts[g][aw_sent[g]];
          end else begin
            aw_valid[g] <= 1'b0;
          end
        end

        // Data
        if (w_valid[g] && w_ready[g]) begin
          if (w_beat[g] == int'(bursts[g][w_burst[g]].len)) begin
            w_beat[g] = 0;
            w_burst[g]++;
          end else begin
            w_beat[g]++;
          end
        end
        if (!w_valid[g] || w_ready[g]) begin
          if (w_burst[g] < BURSTS && !chance(gap_pct)) begin
            w_valid[g] <= 1'b1;
            w[g].data  <= beat_data(g, w_burst[g], w_beat[g]);
            w[g].strb  <= AXI_STRB_W'(w_burst[g] * 3 + w_beat[g]);
            w[g].last  <= (w_beat[g] == int'(bursts[g][w_burst[g]].len));
          end else begin
            w_valid[g] <= 1'b0;
          end
        end

        // Responses, in order per writer
        if (b_valid[g] && b_ready[g]) begin
          check(b_seen[g] < BURSTS, $sformatf("writer %0d: extra response", g));
          if (b_seen[g] < BURSTS) begin
            check(b_resp[g] == resp_of(bursts[g][b_seen[g]].addr), $sformatf(
                  "writer %0d burst %0d: response", g, b_seen[g]));
          end
          b_seen[g]++;
        end
        b_ready[g] <= !chance(gap_pct);
      end
    end
  end

  // AXI write slave. Beats are matched to addresses in AW order, so data may
  // arrive before its address. The slave modes are the ones AXI4 allows:
  // random READY, AWREADY only with WVALID, one burst at a time (also waiting
  // for WVALID), and WREADY only after the burst's address.
  typedef enum int {
    SLAVE_RANDOM,
    SLAVE_AW_WAITS_W,
    SLAVE_ONE_BURST,
    SLAVE_W_AFTER_AW
  } slave_mode_e;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int len;
  } slave_aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } slave_w_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint due;
  } slave_b_t;

  slave_mode_e slave_mode = SLAVE_RANDOM;
  slave_aw_t slave_aws[$];
  slave_w_t slave_ws[$];
  slave_b_t slave_bs[$];
  int slave_count[2];
  int beats_total;
  int w_before_aw;
  int w_offered_early;
  int aw_taken;
  int w_bursts_in;
  int unanswered;
  int matched[2];

  // Index of a burst within its writer, from the beat's data
  function automatic void match_burst();
    slave_aw_t a;
    int wr;
    int k;
    a  = slave_aws.pop_front();
    wr = (a.id == AXI_ID_STREAM) ? 1 : 0;
    k  = -1;
    for (int beat = 0; beat <= a.len; beat++) begin
      slave_w_t b;
      b = slave_ws.pop_front();
      if (beat == 0) k = int'(b.data[95:64]);
      check(b.data == beat_data(wr, k, beat), $sformatf(
            "writer %0d burst %0d beat %0d: data in address order", wr, k, beat));
      check(b.strb == AXI_STRB_W'(k * 3 + beat), "strobes");
      check(b.last == (beat == a.len), "WLAST");
    end
    check(k == matched[wr], $sformatf(
          "writer %0d: burst %0d in order, expected %0d", wr, k, matched[wr]));
    matched[wr]++;
    check(k >= 0 && k < BURSTS && a.addr == bursts[wr][k].addr && a.len == int'(bursts[wr][k].len),
          $sformatf("writer %0d burst %0d: beats match its address", wr, k));
    slave_bs.push_back('{a.id, resp_of(a.addr), cycle + ($urandom() % 40)});
  endfunction

  // Whole bursts among the beats that wait for their address
  function automatic int whole_bursts_waiting();
    int n = 0;
    foreach (slave_ws[i]) if (slave_ws[i].last) n++;
    return n;
  endfunction

  // READY is combinational on VALID in the modes that wait for it, so the
  // slave never holds a READY that the master could be waiting for. The random
  // gaps are drawn a cycle ahead.
  logic gap_aw_r;
  logic gap_w_r;

  always_comb begin
    case (slave_mode)
      SLAVE_AW_WAITS_W: begin
        awready = wvalid || (w_bursts_in > aw_taken);
        wready  = !gap_w_r;
      end
      SLAVE_ONE_BURST: begin
        awready = (unanswered == 0) && (wvalid || (w_bursts_in > aw_taken));
        wready  = !gap_w_r;
      end
      SLAVE_W_AFTER_AW: begin
        awready = !gap_aw_r;
        wready  = (aw_taken > w_bursts_in) && !gap_w_r;
      end
      default: begin
        awready = !gap_aw_r;
        wready  = !gap_w_r;
      end
    endcase
    if (!rst_n) begin
      awready = 1'b0;
      wready  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_aw_r <= 1'b1;
      gap_w_r  <= 1'b1;
      bvalid   <= 1'b0;
      matched = '{0, 0};
      slave_count = '{0, 0};
      beats_total = 0;
      aw_taken = 0;
      w_bursts_in = 0;
      unanswered = 0;
    end else begin
      if (wvalid && aw_taken <= w_bursts_in) w_offered_early++;
      if (wvalid && wready && aw_taken <= w_bursts_in) w_before_aw++;
      if (awvalid && awready) begin
        int wr;
        wr = (awid == AXI_ID_STREAM) ? 1 : 0;
        check(awid == AXI_ID_RECON || awid == AXI_ID_STREAM, "AWID");
        check(slave_count[wr] < BURSTS, "too many bursts");
        if (slave_count[wr] < BURSTS) begin
          check(
              awaddr == bursts[wr][slave_count[wr]].addr && awlen == bursts[wr][slave_count[wr]].len,
              $sformatf("writer %0d burst %0d: address in order", wr, slave_count[wr]));
        end
        slave_aws.push_back('{awid, awaddr, int'(awlen)});
        slave_count[wr]++;
        aw_taken++;
        unanswered++;
      end
      if (wvalid && wready) begin
        slave_ws.push_back('{wdata, wstrb, wlast});
        beats_total++;
        if (wlast) w_bursts_in++;
      end
      while (slave_aws.size() > 0 && whole_bursts_waiting() > 0) match_burst();
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        unanswered--;
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (slave_bs.size() > 0 && slave_bs[0].due <= cycle) begin
          bvalid <= 1'b1;
          bid <= slave_bs[0].id;
          bresp <= slave_bs[0].resp;
          void'(slave_bs.pop_front());
        end
      end
      gap_aw_r <= chance(gap_pct);
      gap_w_r  <= chance(gap_pct);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic run_until_done(input int limit);
    int n = 0;
    while ((b_seen[0] < BURSTS || b_seen[1] < BURSTS) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "every burst answered");
  endtask

  task automatic restart(input slave_mode_e mode, input int gaps);
    #1 rst_n = 1'b0;
    slave_mode = mode;
    gap_pct = gaps;
    repeat (3) @(posedge clk);
    slave_aws.delete();
    slave_ws.delete();
    slave_bs.delete();
    w_before_aw = 0;
    w_offered_early = 0;
    #1 rst_n = 1'b1;
  endtask

  task automatic full_run(input slave_mode_e mode, input int gaps, input string name);
    restart(mode, gaps);
    check(idle && !awvalid && !wvalid, {name, ": idle in the first cycle after reset"});
    run_until_done(100000);
    repeat (50) @(posedge clk);
    check(idle, {name, ": idle when every response is in"});
    check(matched[0] == BURSTS && matched[1] == BURSTS, {name, ": every burst matched"});
    check(slave_ws.size() == 0 && slave_aws.size() == 0, {name, ": nothing left over"});
    $display(
        "%s: %0d beats, %0d taken before or with their address, %0d cycles of data offered ahead of its address",
        name, beats_total, w_before_aw, w_offered_early);
  endtask

  initial begin
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // Quiet check, then a reset in mid-traffic
    repeat (2) @(posedge clk);
    check(idle && !awvalid && !wvalid, "idle after reset");
    repeat (300) @(posedge clk);
    check(!idle || (b_seen[0] + b_seen[1]) > 0, "busy under traffic");

    // Full runs: heavy gaps, then none, then the slaves that wait
    full_run(SLAVE_RANDOM, 30, "random ready");
    check(beats_total > 0, "beats seen");
    full_run(SLAVE_RANDOM, 0, "back to back");
    full_run(SLAVE_AW_WAITS_W, 30, "AWREADY waits for WVALID");
    check(w_offered_early > 0, "data offered ahead of its address");
    full_run(SLAVE_AW_WAITS_W, 0, "AWREADY waits for WVALID, no gaps");
    check(w_before_aw > 0 && w_offered_early > 0, "data offered and taken ahead of its address");
    full_run(SLAVE_ONE_BURST, 30, "one burst at a time");
    check(w_before_aw > 0 && w_offered_early > 0,
          "data offered and taken ahead of its address, one burst at a time");
    full_run(SLAVE_W_AFTER_AW, 30, "WREADY after the address");
    check(w_before_aw == 0, "no data taken before its address when the slave waits");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wr_arb failed");
    $finish;
  end
endmodule
