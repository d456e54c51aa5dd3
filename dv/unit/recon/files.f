rtl/pkg/jr_pkg.sv
rtl/xfm/jr_xfm_pkg.sv
rtl/common/jr_ram_1r1w.sv
rtl/common/jr_ram_sp.sv
rtl/common/jr_fifo.sv
rtl/xfm/jr_xfm_mat.sv
rtl/xfm/jr_xfm_tstore.sv
rtl/xfm/jr_xfm_pass.sv
rtl/xfm/jr_xfm_fast4.sv
rtl/xfm/jr_itx.sv
rtl/xfm/jr_lane_merge.sv
rtl/xfm/jr_itx_lanes.sv
rtl/pred/jr_pred_pkg.sv
rtl/pred/jr_pred_edge_store.sv
rtl/recon/jr_recon_blkq.sv
rtl/recon/jr_recon_nb.sv
rtl/recon/jr_recon_sd.sv
rtl/recon/jr_recon.sv
dv/unit/recon/tb_recon_bench.sv
dv/unit/recon/tb_recon.sv
dv/unit/recon/recon_model.c
