rtl/common/jr_clk_gate_pkg.sv
rtl/common/jr_clk_gate.sv
dv/unit/clk_gate/tb_clk_gate.sv
