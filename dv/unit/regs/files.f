rtl/pkg/jr_pkg.sv
rtl/common/jr_fifo.sv
rtl/regs/jr_regs.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_hdr.c
