// Unit testbench for jr_xfm followed by the inverse lanes, checked against the reference model
module tb_xfm;
  import jr_pkg::*;
  import jr_xfm_pkg::*;

  import "DPI-C" function int xfm_model_fwd(
    input int log2n,
    input int comp,
    input int mode,
    input int qpy,
    input int ts,
    input int bd,
    input int cb_off,
    input int cr_off,
    input int sdh,
    input int qoff,
    input int res[1024],
    output int lvl[1024]
  );
  import "DPI-C" function void xfm_model_inv(
    input int log2n,
    input int comp,
    input int qpy,
    input int ts,
    input int bd,
    input int cb_off,
    input int cr_off,
    input int lvl[1024],
    output int resid[1024]
  );

  parameter int BIT_DEPTH = 10;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int MAX_SAMPLE = (1 << BIT_DEPTH) - 1;

  typedef struct {
    jr_blk_cmd_t cmd;
    int          bd;
    int          zero;
    int          lvl[1024];
    int          resid[1024];
    longint      sent;
    longint      xfm_first;
    int          itx_ahead;
    int          alone;
  } tu_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jr_cfg_t cfg;
  logic blk_valid = 1'b0;
  jr_blk_cmd_t blk_cmd;
  logic [15:0][BIT_DEPTH-1:0] blk_pred;
  logic [15:0][BIT_DEPTH-1:0] blk_src;
  logic cg_valid;
  jr_blk_cmd_t cg_cmd;
  logic [15:0][COEF_W-1:0] cg_lvl;
  logic xfm_idle;

  logic itx_valid;
  jr_blk_cmd_t itx_cmd;
  logic [15:0][COEF_W-1:0] itx_lvl;
  logic res_valid;
  jr_blk_cmd_t res_cmd;
  logic signed [15:0][15:0] res_data;
  logic itx_idle;

  jr_xfm #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_xfm (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_abort    (1'b0),
      .i_blk_valid(blk_valid),
      .i_blk_cmd  (blk_cmd),
      .i_blk_pred (blk_pred),
      .i_blk_src  (blk_src),
      .o_cg_valid (cg_valid),
      .o_cg_cmd   (cg_cmd),
      .o_cg_lvl   (cg_lvl),
      .o_idle     (xfm_idle)
  );

  jr_itx_lanes u_itx (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg   (cfg),
      .i_valid (itx_valid),
      .i_cmd   (itx_cmd),
      .i_lvl   (itx_lvl),
      .i_next_valid(rst_n && cg_valid),
      .i_next_log2_size(cg_cmd.log2_size),
      .o_direct_next(),
      .o_valid (res_valid),
      .o_cmd   (res_cmd),
      .o_resid (res_data),
      .o_direct(),
      .o_idle  (itx_idle)
  );

  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) $fatal(1, "stopped at the first mismatch");
  end

  int errors_shown = 0;
  int flips_qp0 = 0;
  int flips_qp51 = 0;
  int seed = 1;

  tu_t xfm_queue[$];

  // Ring high-water marks per lane, and of the merges' hold queues
  int peak[2][4] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
  int hold_peak[2][2] = '{'{0, 0}, '{0, 0}};
  always @(posedge clk) begin
    if (int'(u_xfm.u_small.u_row.count_r) > peak[0][0]) peak[0][0] = int'(u_xfm.u_small.u_row.count_r);
    if (int'(u_xfm.u_small.u_col.count_r) > peak[0][1]) peak[0][1] = int'(u_xfm.u_small.u_col.count_r);
    if (int'(u_itx.u_small.u_col.count_r) > peak[0][2]) peak[0][2] = int'(u_itx.u_small.u_col.count_r);
    if (int'(u_itx.u_small.u_row.count_r) > peak[0][3]) peak[0][3] = int'(u_itx.u_small.u_row.count_r);
    if (int'(u_xfm.u_large.u_row.count_r) > peak[1][0]) peak[1][0] = int'(u_xfm.u_large.u_row.count_r);
    if (int'(u_xfm.u_large.u_col.count_r) > peak[1][1]) peak[1][1] = int'(u_xfm.u_large.u_col.count_r);
    if (int'(u_itx.u_large.u_col.count_r) > peak[1][2]) peak[1][2] = int'(u_itx.u_large.u_col.count_r);
    if (int'(u_itx.u_large.u_row.count_r) > peak[1][3]) peak[1][3] = int'(u_itx.u_large.u_row.count_r);
    if (int'(u_xfm.u_merge.g_lane[0].u_hold.total_r) > hold_peak[0][0])
      hold_peak[0][0] = int'(u_xfm.u_merge.g_lane[0].u_hold.total_r);
    if (int'(u_xfm.u_merge.g_lane[1].u_hold.total_r) > hold_peak[0][1])
      hold_peak[0][1] = int'(u_xfm.u_merge.g_lane[1].u_hold.total_r);
    if (int'(u_itx.u_merge.g_lane[0].u_hold.total_r) > hold_peak[1][0])
      hold_peak[1][0] = int'(u_itx.u_merge.g_lane[0].u_hold.total_r);
    if (int'(u_itx.u_merge.g_lane[1].u_hold.total_r) > hold_peak[1][1])
      hold_peak[1][1] = int'(u_itx.u_merge.g_lane[1].u_hold.total_r);
  end

  // TBs taken by each lane, forward and inverse
  int lane_tbs[2][2] = '{'{0, 0}, '{0, 0}};
  always @(posedge clk) begin
    if (rst_n && u_xfm.u_small.i_blk_valid && u_xfm.u_small.i_blk_cmd.blk == '0) lane_tbs[0][0]++;
    if (rst_n && u_xfm.u_large.i_blk_valid && u_xfm.u_large.i_blk_cmd.blk == '0) lane_tbs[0][1]++;
    if (rst_n && u_itx.u_small.i_valid && u_itx.u_small.i_cmd.blk == '0) lane_tbs[1][0]++;
    if (rst_n && u_itx.u_large.i_valid && u_itx.u_large.i_cmd.blk == '0) lane_tbs[1][1]++;
  end

  // Both routes of a 4x4 TU must be taken
  int fast_xfm = 0;
  int fast_itx = 0;
  int slow4_xfm = 0;
  int slow4_itx = 0;
  int sdh_skips = 0;
  always @(posedge clk) begin
    if (rst_n && u_xfm.u_small.fast_in) fast_xfm++;
    if (rst_n && u_xfm.u_small.row_in_valid && u_xfm.u_small.i_blk_cmd.log2_size == 3'd2) slow4_xfm++;
    if (rst_n && u_itx.u_small.fast_in_r) fast_itx++;
    if (rst_n && u_itx.u_small.scale_valid_r && u_itx.u_small.scale_cmd_r.log2_size == 3'd2) slow4_itx++;
    if (rst_n && u_xfm.u_small.u_sdh.skip) sdh_skips++;
  end
  tu_t itx_queue[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic int lat_xfm(int log2n);
    case (log2n)
      2: return XFM_LAT_4;
      3: return XFM_LAT_8;
      4: return XFM_LAT_16;
      default: return XFM_LAT_32;
    endcase
  endfunction

  function automatic int lat_itx(int log2n);
    case (log2n)
      2: return ITX_LAT_4;
      3: return ITX_LAT_8;
      4: return ITX_LAT_16;
      default: return ITX_LAT_32;
    endcase
  endfunction

  function automatic void fail(string msg);
    failed++;
    if (errors_shown < 20) begin
      $display("ERROR @%0d: %s", cycle, msg);
      errors_shown++;
    end
  endfunction


  // jr_xfm output check, then zero forcing towards jr_itx
  int xfm_cg = 0;
  longint xfm_prev = 0;
  int xfm_bad = 0;
  int xfm_max_ahead_at_send[$];
  int xfm_history[$];
  int itx_history[$];
  always @(posedge clk) begin
    itx_valid <= 1'b0;
    if (rst_n && cg_valid) begin
      tu_t tu;
      int  n4;
      if (xfm_queue.size() == 0) begin
        fail("jr_xfm output with no TU pending");
      end else begin
        tu = xfm_queue[0];
        n4 = 1 << (tu.cmd.log2_size - 2);
        if (xfm_cg == 0) begin
          int lat;
          int ahead;
          int exact;
          lat = int'(cycle - tu.sent);
          ahead = xfm_max_ahead_at_send[0];
          xfm_queue[0].xfm_first = cycle;
          xfm_queue[0].itx_ahead = itx_queue.size();
          tu.xfm_first = cycle;
          // The latency is exact when every TU still in flight at the send
          // was no larger and on time itself
          exact = 1;
          for (int i = 0; i < ahead; i++) begin
            int h;
            h = xfm_history.size() - 1 - i;
            if (h < 0 || xfm_history[h] > int'(tu.cmd.log2_size) || xfm_history[h] < 0) exact = 0;
          end
          xfm_history.push_back(lat == lat_xfm(tu.cmd.log2_size) ? int'(tu.cmd.log2_size) : -1);
          if (xfm_history.size() > 200) void'(xfm_history.pop_front());
          if (lat < lat_xfm(tu.cmd.log2_size) || (exact && lat != lat_xfm(tu.cmd.log2_size))) begin
            fail($sformatf(
                 "jr_xfm latency %0d for %0dx%0d, expected %0d",
                 lat,
                 4 * n4,
                 4 * n4,
                 lat_xfm(
                     tu.cmd.log2_size
                 )
                 ));
          end
        end else if (cycle != xfm_prev + 1) begin
          fail("jr_xfm groups of a TU not on consecutive cycles");
        end
        xfm_prev = cycle;
        if (cg_cmd.blk != 6'(xfm_cg) || cg_cmd.log2_size != tu.cmd.log2_size ||
            cg_cmd.comp != tu.cmd.comp || cg_cmd.tag != tu.cmd.tag) begin
          fail($sformatf("jr_xfm command mismatch at group %0d", xfm_cg));
        end
        for (int e = 0; e < 16; e++) begin
          int y;
          int x;
          logic signed [15:0] got;
          y   = (xfm_cg / n4) * 4 + e / 4;
          x   = (xfm_cg % n4) * 4 + e % 4;
          got = cg_lvl[e];
          if (int'(got) != tu.lvl[y*4*n4+x]) begin
            xfm_bad++;
            if (xfm_bad < 4) begin
              $display(
                  "  @%0d tag %0d level (%0d,%0d) of %0dx%0d comp %0d qp %0d ts %0d: got %0d expected %0d",
                  cycle, tu.cmd.tag, y, x, 4 * n4, 4 * n4, tu.cmd.comp, tu.cmd.qp, tu.cmd.ts, got,
                  tu.lvl[y*4*n4+x]);
            end
          end
        end
        itx_valid <= 1'b1;
        itx_cmd   <= cg_cmd;
        itx_lvl   <= tu.zero ? '0 : cg_lvl;
        xfm_cg++;
        if (xfm_cg == n4 * n4) begin
          if (xfm_bad != 0) begin
            fail($sformatf("jr_xfm levels of a %0dx%0d TU differ", 4 * n4, 4 * n4));
          end else begin
            passed++;
          end
          xfm_bad = 0;
          xfm_cg  = 0;
          itx_queue.push_back(xfm_queue[0]);
          void'(xfm_queue.pop_front());
          void'(xfm_max_ahead_at_send.pop_front());
        end
      end
    end
  end

  // Longest TU latency, first block in to last residual out, of TUs sent
  // to an empty path
  int tu_lat[4] = '{0, 0, 0, 0};
  localparam int TU_LAT_TARGET[4] = '{16, 28, 70, 230};

  // jr_itx output check
  int itx_blk = 0;
  longint itx_prev = 0;
  int itx_bad = 0;
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      tu_t tu;
      int  n4;
      if (itx_queue.size() == 0) begin
        fail("jr_itx output with no TU pending");
      end else begin
        tu = itx_queue[0];
        n4 = 1 << (tu.cmd.log2_size - 2);
        if (itx_blk == 0) begin
          int lat;
          int exact;
          lat   = int'(cycle - tu.xfm_first);
          exact = 1;
          for (int i = 0; i < tu.itx_ahead; i++) begin
            int h;
            h = itx_history.size() - 1 - i;
            if (h < 0 || itx_history[h] > int'(tu.cmd.log2_size) || itx_history[h] < 0) exact = 0;
          end
          itx_history.push_back(lat == lat_itx(tu.cmd.log2_size) ? int'(tu.cmd.log2_size) : -1);
          if (itx_history.size() > 200) void'(itx_history.pop_front());
          if (lat < lat_itx(tu.cmd.log2_size) || (exact && lat != lat_itx(tu.cmd.log2_size))) begin
            fail($sformatf(
                 "jr_itx latency %0d for %0dx%0d, expected %0d",
                 lat,
                 4 * n4,
                 4 * n4,
                 lat_itx(
                     tu.cmd.log2_size
                 )
                 ));
          end
        end else if (cycle != itx_prev + 1) begin
          fail("jr_itx blocks of a TU not on consecutive cycles");
        end
        itx_prev = cycle;
        if (res_cmd.blk != 6'(itx_blk) || res_cmd.log2_size != tu.cmd.log2_size) begin
          fail($sformatf("jr_itx command mismatch at block %0d", itx_blk));
        end
        for (int e = 0; e < 16; e++) begin
          int y;
          int x;
          logic signed [15:0] got;
          y   = (itx_blk / n4) * 4 + e / 4;
          x   = (itx_blk % n4) * 4 + e % 4;
          got = res_data[e];
          if (int'(got) != tu.resid[y*4*n4+x]) begin
            itx_bad++;
            if (itx_bad < 4) begin
              $display("  residual (%0d,%0d) of %0dx%0d: got %0d expected %0d", y, x, 4 * n4,
                       4 * n4, got, tu.resid[y*4*n4+x]);
            end
          end
        end
        itx_blk++;
        if (itx_blk == n4 * n4 && tu.alone) begin
          int lat;
          lat = int'(cycle - tu.sent);
          if (lat > tu_lat[tu.cmd.log2_size-2]) tu_lat[tu.cmd.log2_size-2] = lat;
        end
        if (itx_blk == n4 * n4) begin
          if (itx_bad != 0) begin
            fail($sformatf("jr_itx residual of a %0dx%0d TU differs", 4 * n4, 4 * n4));
          end else begin
            passed++;
          end
          itx_bad = 0;
          itx_blk = 0;
          void'(itx_queue.pop_front());
        end
      end
    end
  end

  // Stimulus
  typedef enum int {
    PAT_RANDOM,
    PAT_SMALL,
    PAT_MAX,
    PAT_MIN,
    PAT_CHECKER,
    PAT_ROWS,
    PAT_COLS,
    PAT_NOISE_MAX
  } pattern_e;

  int src_tu [1024];
  int pred_tu[1024];

  function automatic void make_samples(int n, pattern_e pat);
    for (int y = 0; y < n; y++) begin
      for (int x = 0; x < n; x++) begin
        int s;
        int p;
        case (pat)
          PAT_RANDOM: begin
            s = $urandom_range(MAX_SAMPLE);
            p = $urandom_range(MAX_SAMPLE);
          end
          PAT_SMALL: begin
            p = $urandom_range(MAX_SAMPLE - 16, 16);
            s = p + $urandom_range(16) - 8;
          end
          PAT_MAX: begin
            s = MAX_SAMPLE;
            p = 0;
          end
          PAT_MIN: begin
            s = 0;
            p = MAX_SAMPLE;
          end
          PAT_CHECKER: begin
            s = ((x + y) % 2) ? MAX_SAMPLE : 0;
            p = ((x + y) % 2) ? 0 : MAX_SAMPLE;
          end
          PAT_ROWS: begin
            s = (y % 2) ? MAX_SAMPLE : 0;
            p = (y % 2) ? 0 : MAX_SAMPLE;
          end
          PAT_COLS: begin
            s = (x % 2) ? MAX_SAMPLE : 0;
            p = (x % 2) ? 0 : MAX_SAMPLE;
          end
          default: begin
            s = $urandom_range(1) ? MAX_SAMPLE : 0;
            p = MAX_SAMPLE - s;
          end
        endcase
        src_tu[y*n+x]  = s;
        pred_tu[y*n+x] = p;
      end
    end
  endfunction

  int tag = 0;

  // Send one TU, one block per cycle, and queue its expected results
  task automatic send_tu(int log2n, int comp, int mode, int qpy, int ts, pattern_e pat, int zero);
    tu_t tu;
    int n;
    int n4;
    int res[1024];
    int lvl[1024];
    int flips;
    int bd;
    n  = 1 << log2n;
    n4 = n / 4;
    bd = (BIT_DEPTH == 10 && cfg.fmt_p010) ? 10 : 8;
    make_samples(n, pat);
    if (bd == 8) begin
      for (int i = 0; i < n * n; i++) begin
        src_tu[i]  = src_tu[i] & 255;
        pred_tu[i] = pred_tu[i] & 255;
        if (pat == PAT_MAX || pat == PAT_MIN || pat >= PAT_CHECKER) begin
          src_tu[i]  = src_tu[i] != 0 ? 255 : 0;
          pred_tu[i] = pred_tu[i] != 0 ? 255 : 0;
        end
      end
    end
    for (int i = 0; i < n * n; i++) begin
      res[i] = src_tu[i] - pred_tu[i];
    end
    tu.cmd           = '0;
    tu.cmd.comp      = 2'(comp);
    tu.cmd.log2_size = 3'(log2n);
    tu.cmd.mode      = 6'(mode);
    tu.cmd.qp        = 6'(qpy);
    tu.cmd.ts        = 1'(ts);
    tu.cmd.tag       = 4'(tag);
    tu.cmd.recon     = 1'b1;
    tag++;
    tu.bd = bd;
    tu.zero = zero;
    flips = xfm_model_fwd(
        log2n,
        comp,
        mode,
        qpy,
        ts,
        bd,
        int'(cfg.cb_qp_offset),
        int'(cfg.cr_qp_offset),
        int'(cfg.sdh_en),
        int'(cfg.quant_offset),
        res,
        lvl
    );
    if (bd == 10 && comp == 0 && qpy == 0) flips_qp0 += flips;
    if (bd == 10 && comp == 0 && qpy == 51) flips_qp51 += flips;
    tu.lvl = lvl;
    if (zero) begin
      for (int i = 0; i < n * n; i++) lvl[i] = 0;
    end
    xfm_model_inv(log2n, comp, qpy, ts, bd, int'(cfg.cb_qp_offset), int'(cfg.cr_qp_offset), lvl,
                  tu.resid);
    for (int b = 0; b < n4 * n4; b++) begin
      jr_blk_cmd_t cmd;
      cmd = tu.cmd;
      cmd.blk = 6'(b);
      blk_valid <= 1'b1;
      blk_cmd   <= cmd;
      for (int e = 0; e < 16; e++) begin
        int y;
        int x;
        y = (b / n4) * 4 + e / 4;
        x = (b % n4) * 4 + e % 4;
        blk_src[e]  <= BIT_DEPTH'(src_tu[y*n+x]);
        blk_pred[e] <= BIT_DEPTH'(pred_tu[y*n+x]);
      end
      if (b == 0) begin
        int ahead;
        ahead    = xfm_queue.size();
        tu.sent  = cycle;
        tu.alone = ahead == 0 && itx_queue.size() == 0 && xfm_idle && itx_idle;
        xfm_queue.push_back(tu);
        xfm_max_ahead_at_send.push_back(ahead);
      end
      @(posedge clk);
    end
  endtask



  task automatic drain();
    int guard;
    guard = 0;
    blk_valid <= 1'b0;
    do begin
      @(posedge clk);
      guard++;
    end while ((xfm_queue.size() != 0 || itx_queue.size() != 0 || !xfm_idle || !itx_idle) &&
               guard < 20000);
    if (guard >= 20000) begin
      fail("pipeline did not drain");
    end
    repeat (2) @(posedge clk);
    if (!xfm_idle || !itx_idle) begin
      fail("idle not asserted after drain");
    end
  endtask

  function automatic int random_mode();
    return $urandom_range(34);
  endfunction

  task automatic set_cfg(int p010, int sdh, int cb_off, int cr_off, int qoff);
    cfg.fmt_p010     = 1'(p010);
    cfg.sdh_en       = 1'(sdh);
    cfg.cb_qp_offset = 5'(cb_off);
    cfg.cr_qp_offset = 5'(cr_off);
    cfg.quant_offset = 9'(qoff);
  endtask

  task automatic send_random(int qp_lo, int qp_hi, int gap);
    int log2n;
    int comp;
    int ts;
    log2n = $urandom_range(5, 2);
    comp  = $urandom_range(2);
    ts    = (log2n == 2) ? ($urandom_range(3) == 0) : 0;
    send_tu(log2n, comp, random_mode(), $urandom_range(qp_hi, qp_lo), ts, pattern_e'($urandom_range(
            PAT_NOISE_MAX)), $urandom_range(7) == 0);
    if (gap) begin
      int count;
      count = $urandom_range(3);
      if (count != 0) begin
        blk_valid <= 1'b0;
        repeat (count) @(posedge clk);
      end
    end
  endtask

  initial begin
    int bds [2];
    int nbd;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    cfg = '0;
    set_cfg(0, 0, 0, 0, 171);
    blk_cmd  = '0;
    blk_pred = '0;
    blk_src  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    bds[0] = 8;
    bds[1] = 10;
    nbd = (BIT_DEPTH == 10) ? 2 : 1;

    // Isolated TUs: every size, component, transform skip, exact latency
    for (int b = 0; b < nbd; b++) begin
      set_cfg(bds[b] == 10, 1, 0, 0, 171);
      for (int log2n = 2; log2n <= 5; log2n++) begin
        for (int comp = 0; comp < 3; comp++) begin
          for (int ts = 0; ts <= (log2n == 2); ts++) begin
            send_tu(log2n, comp, random_mode(), 30, ts, PAT_RANDOM, 0);
            drain();
          end
        end
      end
    end

    // Every QP at both bit depths, sign hiding on and off
    for (int b = 0; b < nbd; b++) begin
      for (int sdh = 0; sdh < 2; sdh++) begin
        set_cfg(bds[b] == 10, sdh, $urandom_range(24) - 12, $urandom_range(24) - 12, $urandom_range(
                100, 250));
        for (int qp = 0; qp <= 51; qp++) begin
          send_tu($urandom_range(5, 2), $urandom_range(2), random_mode(), qp, 0, PAT_SMALL, 0);
          send_tu($urandom_range(5, 2), $urandom_range(2), random_mode(), qp, 0, PAT_RANDOM, 0);
          send_tu(2, 0, random_mode(), qp, 1, PAT_RANDOM, 0);
        end
        drain();
      end
    end

    // Extreme residuals
    for (int b = 0; b < nbd; b++) begin
      set_cfg(bds[b] == 10, 1, 0, 0, 171);
      for (int pat = PAT_MAX; pat <= PAT_NOISE_MAX; pat++) begin
        for (int log2n = 2; log2n <= 5; log2n++) begin
          for (int ts = 0; ts <= (log2n == 2); ts++) begin
            send_tu(log2n, 0, random_mode(), 0, ts, pattern_e'(pat), 0);
            send_tu(log2n, 1, random_mode(), 51, ts, pattern_e'(pat), 0);
          end
        end
      end
      drain();
    end

    // Sign hiding flips at QP 0 and QP 51 with 10 bits
    if (BIT_DEPTH == 10) begin
      set_cfg(1, 1, 0, 0, 171);
      for (int i = 0; i < 40; i++) begin
        send_tu($urandom_range(5, 2), 0, random_mode(), 0, 0, PAT_RANDOM, 0);
        send_tu($urandom_range(5, 2), 0, random_mode(), 51, 0, PAT_NOISE_MAX, 0);
      end
      drain();
      if (flips_qp0 == 0 || flips_qp51 == 0) begin
        fail($sformatf(
             "sign hiding never changed a level (QP 0: %0d, QP 51: %0d)", flips_qp0, flips_qp51));
      end
    end

    // Deepest backlog: a large TU followed by long runs of smaller ones
    set_cfg(BIT_DEPTH == 10, 1, 3, -3, 171);
    for (int large_log2 = 5; large_log2 >= 3; large_log2--) begin
      for (int small_log2 = 2; small_log2 < large_log2; small_log2++) begin
        send_tu(large_log2, 0, random_mode(), 22, 0, PAT_RANDOM, 0);
        for (int i = 0; i < (160 >> (2 * (small_log2 - 2))); i++) begin
          send_tu(small_log2, $urandom_range(2), random_mode(), 22, 0, PAT_SMALL, 0);
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      for (int log2n = 5; log2n >= 2; log2n--) begin
        send_tu(log2n, 0, random_mode(), 27, 0, PAT_NOISE_MAX, 0);
      end
    end
    drain();

    // Random mixes back to back, then with gaps
    for (int round = 0; round < 6; round++) begin
      set_cfg((BIT_DEPTH == 10) && (round % 2 == 1), round < 4, $urandom_range(24) - 12,
              $urandom_range(24) - 12, $urandom_range(511));
      for (int i = 0; i < 120; i++) begin
        send_random(0, 51, round >= 4);
      end
      drain();
    end

    for (int s = 0; s < 4; s++) begin
      if (tu_lat[s] > TU_LAT_TARGET[s]) begin
        $display("TU latency %0dx%0d: %0d cycles, target %0d missed", 4 << s, 4 << s, tu_lat[s],
                 TU_LAT_TARGET[s]);
      end else begin
        $display("TU latency %0dx%0d: %0d cycles, target %0d met", 4 << s, 4 << s, tu_lat[s],
                 TU_LAT_TARGET[s]);
      end
    end
    $display("sign hiding changes: %0d at QP 0, %0d at QP 51", flips_qp0, flips_qp51);
    for (int lane = 0; lane < 2; lane++) begin
      $display("%s lane: %0d TBs forward, %0d inverse; ring peaks: jr_xfm rows %0d, columns %0d; jr_itx columns %0d, rows %0d",
               lane == 0 ? "small" : "large", lane_tbs[0][lane], lane_tbs[1][lane], peak[lane][0],
               peak[lane][1], peak[lane][2], peak[lane][3]);
      if (lane_tbs[0][lane] == 0 || lane_tbs[1][lane] == 0) begin
        fail($sformatf("the %s lane took no TB", lane == 0 ? "small" : "large"));
      end
    end
    $display("merge hold peaks: jr_xfm small %0d, large %0d; inverse small %0d, large %0d",
             hold_peak[0][0], hold_peak[0][1], hold_peak[1][0], hold_peak[1][1]);
    $display(
        "4x4 routes: jr_xfm %0d direct, %0d through the passes; jr_itx %0d direct, %0d through the passes",
        fast_xfm, slow4_xfm, fast_itx, slow4_itx);
    if (fast_xfm == 0 || slow4_xfm == 0 || fast_itx == 0 || slow4_itx == 0) begin
      fail("a 4x4 route was never taken");
    end
    $display("sign hiding read stage skipped by %0d 4x4 TUs", sdh_skips);
    if (sdh_skips == 0) begin
      fail("no 4x4 TU skipped the sign hiding read stage");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "mismatches");
    end
    $finish;
  end

endmodule
