// Unit testbench for jr_recon: a 10-bit build at 4096 samples wide and an 8-bit build at 1920
module tb_recon;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_wide;
  logic done_narrow;
  logic done_two;
  logic done_one;
  int passed_wide;
  int failed_wide;
  int passed_narrow;
  int failed_narrow;
  int passed_two;
  int failed_two;
  int passed_one;
  int failed_one;
  longint cycles = 0;

  // +bench=NAME runs one bench alone. The others never see a clock edge, so they stay idle
  // and count as done.
  string bench = "";
  bit run_wide = 1'b1;
  bit run_narrow = 1'b1;
  bit run_two = 1'b1;
  bit run_one = 1'b1;
  bit stop_on_fail;
  logic clk_wide;
  logic clk_narrow;
  logic clk_two;
  logic clk_one;

  initial begin
    stop_on_fail = $test$plusargs("stop_on_fail");
    if ($value$plusargs("bench=%s", bench)) begin
      run_wide = bench == "wide";
      run_narrow = bench == "narrow";
      run_two = bench == "two";
      run_one = bench == "one";
      if (!(run_wide || run_narrow || run_two || run_one)) $fatal(1, "unknown bench %s", bench);
    end
  end

  assign clk_wide = clk && run_wide;
  assign clk_narrow = clk && run_narrow;
  assign clk_two = clk && run_two;
  assign clk_one = clk && run_one;

  tb_recon_bench #(
      .BIT_DEPTH    (10),
      .MAX_PIC_WIDTH(4096),
      .SEED         (1)
  ) u_wide (
      .clk   (clk_wide),
      .done  (done_wide),
      .passed(passed_wide),
      .failed(failed_wide)
  );

  tb_recon_bench #(
      .BIT_DEPTH    (8),
      .MAX_PIC_WIDTH(1920),
      .SEED         (2)
  ) u_narrow (
      .clk   (clk_narrow),
      .done  (done_narrow),
      .passed(passed_narrow),
      .failed(failed_narrow)
  );

  // Pictures two CTUs and one CTU wide, where the top line is read back
  // right after it is committed
  tb_recon_bench #(
      .BIT_DEPTH    (10),
      .MAX_PIC_WIDTH(1920),
      .CTU_ROWS     (6),
      .PIC_WIDTH    (128),
      .SEED         (3)
  ) u_two (
      .clk   (clk_two),
      .done  (done_two),
      .passed(passed_two),
      .failed(failed_two)
  );

  tb_recon_bench #(
      .BIT_DEPTH    (8),
      .MAX_PIC_WIDTH(4096),
      .CTU_ROWS     (6),
      .PIC_WIDTH    (64),
      .SEED         (4)
  ) u_one (
      .clk   (clk_one),
      .done  (done_one),
      .passed(passed_one),
      .failed(failed_one)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed_wide + passed_narrow + passed_two + passed_one,
               failed_wide + failed_narrow + failed_two + failed_one + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // A planted fault stops at its first mismatch
  always @(posedge clk) begin
    if (stop_on_fail && failed_wide + failed_narrow + failed_two + failed_one != 0)
      $fatal(1, "stopped at the first mismatch");
  end

  initial begin
    wait ((done_wide === 1'b1 || !run_wide) && (done_narrow === 1'b1 || !run_narrow) &&
          (done_two === 1'b1 || !run_two) && (done_one === 1'b1 || !run_one));
    $display("%0d passed, %0d failed", passed_wide + passed_narrow + passed_two + passed_one,
             failed_wide + failed_narrow + failed_two + failed_one);
    if (failed_wide + failed_narrow + failed_two + failed_one != 0)
      $fatal(1, "jr_recon mismatches");
    $finish;
  end
endmodule
