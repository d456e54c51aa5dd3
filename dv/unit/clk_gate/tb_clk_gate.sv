// Unit testbench for jr_clk_gate: transfers between gated and ungated flops
module tb_clk_gate;
  localparam int CYCLES = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic en_r;
  logic test_en = 1'b0;
  logic gclk;
  logic [15:0] count_r;
  logic [15:0] gated_r;
  logic [15:0] back_r;
  int gated_edges = 0;

  jr_clk_gate u_cg (
      .i_clk    (clk),
      .i_en     (en_r),
      .i_test_en(test_en),
      .o_clk    (gclk)
  );

  // Ungated side: enable and a counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_r    <= 1'b1;
      count_r <= '0;
    end else begin
      en_r    <= ($urandom() % 3) != 0;
      count_r <= count_r + 16'd1;
    end
  end

  // Gated flop takes the counter, and an ungated flop takes it back
  always_ff @(posedge gclk) begin
    gated_r <= count_r;
  end

  always_ff @(posedge clk) begin
    back_r <= gated_r;
  end

  always @(posedge gclk) gated_edges++;

  // Reference: the value before each rising edge, taken only where the enable was high
  int passed = 0;
  int failed = 0;
  int enabled_cycles = 0;
  logic [15:0] gated_model;
  logic [15:0] back_model;

  always @(negedge clk) begin
    if (rst_n) begin
      if (gated_r == gated_model && back_r == back_model) passed++;
      else begin
        failed++;
        if (failed < 10)
          $display(
              "FAIL: gated %0d (model %0d), back %0d (model %0d)",
              gated_r,
              gated_model,
              back_r,
              back_model
          );
      end
    end
  end

  logic en_before;
  logic [15:0] count_before;
  always @(negedge clk) begin
    en_before = en_r;
    count_before = count_r;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      back_model = gated_model;
      if (en_before || test_en) begin
        gated_model = count_before;
        enabled_cycles++;
      end
    end
  end

  initial begin
    int unsigned seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    // Reset with the gate open so the gated flop is loaded
    repeat (3) @(posedge clk);
    @(negedge clk);
    gated_model = gated_r;
    back_model = back_r;
    gated_edges = 0;
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    // Test enable forces the clock on
    @(negedge clk);
    test_en = 1'b1;
    repeat (50) @(posedge clk);
    @(negedge clk);
    if (gated_edges == enabled_cycles) passed++;
    else begin
      failed++;
      $display("FAIL: %0d gated edges for %0d enabled cycles", gated_edges, enabled_cycles);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_clk_gate failed");
    $finish;
  end
endmodule
