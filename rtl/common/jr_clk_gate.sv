// Clock-gate wrapper
module jr_clk_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);
`ifndef JR_MACROS
  logic en_latch;

  // Latch transparent while the clock is low, so the enable cannot glitch the gated clock
  always_latch begin
    if (!i_clk) en_latch = i_en | i_test_en;
  end

  assign o_clk = i_clk & en_latch;
`else
  ICGx2_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );
`endif

`ifndef SYNTHESIS
  // Cycles with the gate open, counted on the incoming clock so that an
  // inner gate counts only while its unit's own gate is open
  jr_clk_gate_pkg::gate_count count;

  initial count = jr_clk_gate_pkg::add_gate($sformatf("%m"));

  always @(posedge i_clk) begin
    if (i_en && count != null) begin
      count.add_cycle();
    end
  end
`endif
endmodule
