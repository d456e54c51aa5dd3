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
endmodule
