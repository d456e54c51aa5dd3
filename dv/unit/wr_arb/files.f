rtl/pkg/jr_pkg.sv
rtl/common/jr_fifo.sv
rtl/common/jr_axi_wr_arb.sv
dv/unit/wr_arb/tb_wr_arb.sv
