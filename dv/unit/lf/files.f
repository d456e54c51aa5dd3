rtl/pkg/jr_pkg.sv
rtl/pkg/jr_lambda_pkg.sv
rtl/common/jr_fifo.sv
rtl/common/jr_ram_sp.sv
rtl/common/jr_ram_1r1w.sv
rtl/lf/jr_lf_pkg.sv
rtl/lf/jr_lf_edge.sv
rtl/lf/jr_lf_seq.sv
rtl/lf/jr_lf_filter.sv
rtl/lf/jr_lf_line.sv
rtl/lf/jr_lf_wb.sv
rtl/lf/jr_lf_out.sv
rtl/lf/jr_lf_sao_stat.sv
rtl/lf/jr_lf_sao_dec.sv
rtl/lf/jr_lf_sao_walk.sv
rtl/lf/jr_lf_sao.sv
rtl/lf/jr_lf.sv
dv/unit/lf/tb_lf.sv
dv/unit/lf/lf_stim.c
