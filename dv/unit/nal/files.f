rtl/pkg/jr_pkg.sv
rtl/common/jr_fifo.sv
rtl/nal/jr_nal_pkg.sv
rtl/nal/jr_nal_fields.sv
rtl/nal/jr_nal.sv
dv/unit/nal/tb_nal.sv
dv/unit/nal/nal_slice.c
