// Unit testbench for jr_pred: a 10-bit build running 8- and 10-bit jobs, and an 8-bit build
module tb_pred;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done10;
  logic done8;
  int passed10;
  int failed10;
  int passed8;
  int failed8;
  longint cycles = 0;

  tb_pred_bench #(
      .BIT_DEPTH(10),
      .BENCH    (0)
  ) u_bench10 (
      .clk   (clk),
      .done  (done10),
      .passed(passed10),
      .failed(failed10)
  );

  tb_pred_bench #(
      .BIT_DEPTH(8),
      .BENCH    (1)
  ) u_bench8 (
      .clk   (clk),
      .done  (done8),
      .passed(passed8),
      .failed(failed8)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed10 + passed8, failed10 + failed8 + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && failed10 + failed8 != 0) $fatal(1, "stopped at the first mismatch");
  end

  initial begin
    wait (done10 === 1'b1 && done8 === 1'b1);
    $display("%0d passed, %0d failed", passed10 + passed8, failed10 + failed8);
    if (failed10 + failed8 != 0) $fatal(1, "jr_pred mismatches");
    $finish;
  end
endmodule
