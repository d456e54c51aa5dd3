rtl/pkg/jr_pkg.sv
rtl/common/jr_clk_gate.sv
rtl/common/jr_ram_sp.sv
rtl/common/jr_ram_1r1w.sv
rtl/common/jr_axi_wr_arb.sv
rtl/regs/jr_regs.sv
rtl/fetch/jr_fetch.sv
rtl/rmd/jr_rmd.sv
rtl/rc/jr_rc.sv
rtl/rdo/jr_rdo.sv
rtl/pred/jr_pred.sv
rtl/xfm/jr_xfm.sv
rtl/recon/jr_recon.sv
rtl/lf/jr_lf.sv
rtl/cabac/jr_cabac.sv
rtl/nal/jr_nal.sv
rtl/jr_venc.sv
