rtl/pkg/jr_pkg.sv
rtl/rc/jr_rc_tab_pkg.sv
rtl/rc/jr_rc_pkg.sv
rtl/common/jr_fifo.sv
rtl/rc/jr_rc_room.sv
rtl/rc/jr_rc.sv
dv/unit/rc/tb_rc.sv
