rtl/pkg/jr_pkg.sv
rtl/common/jr_fifo.sv
rtl/common/jr_ram_1r1w.sv
rtl/nal/jr_nal_pkg.sv
rtl/cabac/jr_ctx_init_pkg.sv
rtl/cabac/jr_cabac_pkg.sv
rtl/cabac/jr_cabac_bin_pkg.sv
rtl/cabac/jr_ctx_init.sv
rtl/cabac/jr_cabac_pack.sv
rtl/cabac/jr_cabac_bac.sv
rtl/cabac/jr_cabac_cg_bypass.sv
rtl/cabac/jr_cabac_resid.sv
rtl/cabac/jr_cabac_sao.sv
rtl/cabac/jr_cabac_seg.sv
rtl/cabac/jr_cabac_walk_cu.sv
rtl/cabac/jr_cabac_walk.sv
rtl/cabac/jr_cabac.sv
rtl/nal/jr_nal_fields.sv
rtl/nal/jr_nal.sv
dv/unit/cabac_top/tb_cabac_top.sv
dv/unit/cabac_top/cabac_top_stim.c
