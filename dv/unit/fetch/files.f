rtl/pkg/jr_pkg.sv
rtl/common/jr_clk_gate_pkg.sv
rtl/common/jr_clk_gate.sv
rtl/common/jr_ram_sp.sv
rtl/fetch/jr_fetch_store.sv
rtl/fetch/jr_fetch_rx.sv
rtl/fetch/jr_fetch.sv
dv/unit/fetch/tb_fetch.sv
