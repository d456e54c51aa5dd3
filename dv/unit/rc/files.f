rtl/pkg/jr_pkg.sv
rtl/rc/jr_rc.sv
dv/unit/rc/tb_rc.sv
