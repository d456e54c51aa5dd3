rtl/pkg/jr_pkg.sv
rtl/common/jr_fifo.sv
rtl/cabac/jr_ctx_init_pkg.sv
rtl/cabac/jr_cabac_pkg.sv
rtl/cabac/jr_ctx_init.sv
rtl/cabac/jr_cabac_pack.sv
rtl/cabac/jr_cabac_bac.sv
dv/unit/cabac/tb_cabac.sv
dv/unit/cabac/cabac_model.c
