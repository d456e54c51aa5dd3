rtl/pkg/jr_pkg.sv
rtl/pkg/jr_lambda_pkg.sv
rtl/cabac/jr_cabac_pkg.sv
rtl/cabac/jr_ctx_init_pkg.sv
rtl/nal/jr_nal_pkg.sv
rtl/xfm/jr_xfm_pkg.sv
rtl/common/jr_axi_wr_arb.sv
rtl/common/jr_clk_gate.sv
rtl/common/jr_fifo.sv
rtl/common/jr_ram_1r1w.sv
rtl/common/jr_ram_sp.sv
rtl/cabac/jr_cabac.sv
rtl/cabac/jr_cabac_bac.sv
rtl/cabac/jr_cabac_pack.sv
rtl/cabac/jr_ctx_init.sv
rtl/fetch/jr_fetch.sv
rtl/fetch/jr_fetch_rx.sv
rtl/fetch/jr_fetch_store.sv
rtl/lf/jr_lf.sv
rtl/nal/jr_nal.sv
rtl/nal/jr_nal_fields.sv
rtl/pred/jr_pred.sv
rtl/rc/jr_rc.sv
rtl/rdo/jr_rdo.sv
rtl/recon/jr_recon.sv
rtl/regs/jr_regs.sv
rtl/rmd/jr_rmd.sv
rtl/xfm/jr_itx.sv
rtl/xfm/jr_xfm.sv
rtl/jr_venc.sv
