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

  tb_recon_bench #(
      .BIT_DEPTH    (10),
      .MAX_PIC_WIDTH(4096),
      .SEED         (1)
  ) u_wide (
      .clk   (clk),
      .done  (done_wide),
      .passed(passed_wide),
      .failed(failed_wide)
  );

  tb_recon_bench #(
      .BIT_DEPTH    (8),
      .MAX_PIC_WIDTH(1920),
      .SEED         (2)
  ) u_narrow (
      .clk   (clk),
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
      .clk   (clk),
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
      .clk   (clk),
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

  initial begin
    wait (done_wide === 1'b1 && done_narrow === 1'b1 && done_two === 1'b1 && done_one === 1'b1);
    $display("%0d passed, %0d failed", passed_wide + passed_narrow + passed_two + passed_one,
             failed_wide + failed_narrow + failed_two + failed_one);
    if (failed_wide + failed_narrow + failed_two + failed_one != 0)
      $fatal(1, "jr_recon mismatches");
    $finish;
  end
endmodule
