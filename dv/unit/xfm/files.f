rtl/pkg/jr_pkg.sv
rtl/common/jr_ram_1r1w.sv
rtl/common/jr_fifo.sv
rtl/recon/jr_recon_blkq.sv
rtl/xfm/jr_xfm_pkg.sv
rtl/xfm/jr_xfm_mat.sv
rtl/xfm/jr_xfm_tstore.sv
rtl/xfm/jr_xfm_pass.sv
rtl/xfm/jr_xfm_quant.sv
rtl/xfm/jr_xfm_sdh.sv
rtl/xfm/jr_xfm_fast4.sv
rtl/xfm/jr_lane_merge.sv
rtl/xfm/jr_xfm_lane.sv
rtl/xfm/jr_xfm.sv
rtl/xfm/jr_itx.sv
rtl/xfm/jr_itx_lanes.sv
dv/unit/xfm/tb_xfm.sv
dv/unit/xfm/xfm_model.c
