// Unit testbench for jr_rdo_plan in RDO_CAND 2, 3 and 4, checked against the reference model
module tb_rdo_plan;
  localparam int BUILDS = 3;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int seed = 1;
  int cases = 3000;
  logic [BUILDS-1:0] done;
  int passed[BUILDS];
  int failed[BUILDS];
  longint cycle = 0;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($value$plusargs("cases=%d", cases));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    rdo_plan_bench #(
        .RDO_CAND(b + 2)
    ) u_bench (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .i_cases (cases),
        .o_done  (done[b]),
        .o_passed(passed[b]),
        .o_failed(failed[b])
    );
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed[0] + passed[1] + passed[2],
               failed[0] + failed[1] + failed[2] + 1);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed[0] + passed[1] + passed[2],
             failed[0] + failed[1] + failed[2]);
    if (failed[0] + failed[1] + failed[2] != 0) $fatal(1, "mismatches");
    $finish;
  end
endmodule
