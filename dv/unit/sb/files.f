rtl/rdo/jr_sb.sv
dv/unit/sb/tb_sb.sv
