// Unit testbench for jr_sb: random partitions, issue in z-order, completions in random order
module tb_sb;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int CTUS = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int seed = 1;
  int passed = 0;
  int failed = 0;

  // Luma-sized and chroma-sized boards run the same sequence of checks
  logic [4:0] limit_x;
  logic [4:0] limit_y;
  logic clear = 1'b0;
  logic [3:0] chk_x;
  logic [3:0] chk_y;
  logic [2:0] chk_log2n;
  logic ready16;
  logic ready8;
  logic issue = 1'b0;
  logic done = 1'b0;
  logic [3:0] done_x;
  logic [3:0] done_y;
  logic busy16;
  logic busy8;
  bit use8;

  jr_sb #(
      .DIM(16)
  ) dut16 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_limit_x    (limit_x),
      .i_limit_y    (limit_y),
      .i_clear      (clear && !use8),
      .i_chk_x      (chk_x),
      .i_chk_y      (chk_y),
      .i_chk_log2n  (chk_log2n),
      .o_ready      (ready16),
      .i_issue      (issue && !use8),
      .i_issue_x    (chk_x),
      .i_issue_y    (chk_y),
      .i_issue_log2n(chk_log2n),
      .i_done       (done && !use8),
      .i_done_x     (done_x),
      .i_done_y     (done_y),
      .o_busy       (busy16)
  );

  jr_sb #(
      .DIM(8)
  ) dut8 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_limit_x    (limit_x[3:0]),
      .i_limit_y    (limit_y[3:0]),
      .i_clear      (clear && use8),
      .i_chk_x      (chk_x[2:0]),
      .i_chk_y      (chk_y[2:0]),
      .i_chk_log2n  (chk_log2n),
      .o_ready      (ready8),
      .i_issue      (issue && use8),
      .i_issue_x    (chk_x[2:0]),
      .i_issue_y    (chk_y[2:0]),
      .i_issue_log2n(chk_log2n),
      .i_done       (done && use8),
      .i_done_x     (done_x[2:0]),
      .i_done_y     (done_y[2:0]),
      .o_busy       (busy8)
  );

  // Reference state
  bit model_done[16][16];
  int tu_x[$];
  int tu_y[$];
  int tu_n[$];
  int pend_x[$];
  int pend_y[$];
  int dim;

  function automatic int zs(input int x, input int y);
    int z = 0;
    for (int b = 0; b < 4; b++) begin
      z |= ((x >> b) & 1) << (2 * b);
      z |= ((y >> b) & 1) << (2 * b + 1);
    end
    return z;
  endfunction

  // Every neighbour block the prediction may read, by the z-scan rule block by block
  function automatic bit model_ready(input int x, input int y, input int n);
    int sx;
    int sy;
    for (int k = -1; k < 2 * n; k++) begin
      sx = x - 1;
      sy = y + k;
      if (sx >= 0 && sy >= 0 && sy < dim && sx < int'(limit_x) && sy < int'(limit_y) && zs(
              sx, sy
          ) < zs(
              x, y
          ) && !model_done[sy][sx])
        return 1'b0;
      sx = x + k + 1;
      sy = y - 1;
      if (k + 1 < 2 * n && sy >= 0 && sx < dim && sx < int'(limit_x) && sy < int'(limit_y) && zs(
              sx, sy
          ) < zs(
              x, y
          ) && !model_done[sy][sx])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random quadtree of TUs in z-order, skipping what lies outside the limits
  task automatic partition(input int x, input int y, input int n);
    if (x >= int'(limit_x) || y >= int'(limit_y)) return;
    if (n > 1 && (x + n > int'(limit_x) || y + n > int'(limit_y) || $urandom % 3 == 0)) begin
      partition(x, y, n / 2);
      partition(x + n / 2, y, n / 2);
      partition(x, y + n / 2, n / 2);
      partition(x + n / 2, y + n / 2, n / 2);
    end else begin
      tu_x.push_back(x);
      tu_y.push_back(y);
      tu_n.push_back(n);
    end
  endtask

  // Completions: one random pending block per cycle, at random
  always @(posedge clk) begin
    if (done) model_done[done_y][done_x] = 1'b1;
    done <= 1'b0;
    if (pend_x.size() > 0 && $urandom % 3 != 0) begin
      int i;
      i = $urandom % pend_x.size();
      done   <= 1'b1;
      done_x <= 4'(pend_x[i]);
      done_y <= 4'(pend_y[i]);
      pend_x.delete(i);
      pend_y.delete(i);
    end
  end

  task automatic run_ctu(input bit chroma);
    int t;
    int waited;
    use8 = chroma;
    dim = chroma ? 8 : 16;
    limit_x = 5'(($urandom % 4 == 0) ? 1 + $urandom % dim : dim);
    limit_y = 5'(($urandom % 4 == 0) ? 1 + $urandom % dim : dim);
    tu_x.delete();
    tu_y.delete();
    tu_n.delete();
    partition(0, 0, chroma ? 4 : 8);
    partition(chroma ? 4 : 8, 0, chroma ? 4 : 8);
    partition(0, chroma ? 4 : 8, chroma ? 4 : 8);
    partition(chroma ? 4 : 8, chroma ? 4 : 8, chroma ? 4 : 8);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    foreach (model_done[r, c]) model_done[r][c] = 1'b0;
    t = 0;
    waited = 0;
    while (t < tu_x.size()) begin
      bit got;
      bit want;
      chk_x = 4'(tu_x[t]);
      chk_y = 4'(tu_y[t]);
      chk_log2n = 3'($clog2(tu_n[t]));
      #1;
      got  = chroma ? ready8 : ready16;
      want = model_ready(tu_x[t], tu_y[t], tu_n[t]);
      if (got != want) begin
        failed++;
        $display("FAIL: dim %0d TU (%0d,%0d) size %0d ready %0d expected %0d", dim, tu_x[t],
                 tu_y[t], tu_n[t], got, want);
      end else begin
        passed++;
      end
      // Issue when ready, sometimes later
      if (got && $urandom % 4 != 0) begin
        issue = 1'b1;
        for (int r = 0; r < tu_n[t]; r++) begin
          for (int c = 0; c < tu_n[t]; c++) begin
            pend_x.push_back(tu_x[t] + c);
            pend_y.push_back(tu_y[t] + r);
          end
        end
        t++;
      end
      @(negedge clk);
      issue = 1'b0;
      waited++;
    end
    while (pend_x.size() > 0 || done) @(negedge clk);
    @(negedge clk);
    if ((chroma ? busy8 : busy16) != 1'b0) begin
      failed++;
      $display("FAIL: busy after every block completed");
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    limit_x = 5'd16;
    limit_y = 5'd16;
    chk_x = '0;
    chk_y = '0;
    chk_log2n = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int k = 0; k < CTUS; k++) run_ctu(k % 3 == 2);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sb failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_sb: watchdog");
  end
endmodule
