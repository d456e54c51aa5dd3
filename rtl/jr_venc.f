rtl/pkg/jr_pkg.sv
rtl/pkg/jr_lambda_pkg.sv
rtl/common/jr_clk_gate_pkg.sv
rtl/cabac/jr_cabac_pkg.sv
rtl/cabac/jr_ctx_init_pkg.sv
rtl/lf/jr_lf_pkg.sv
rtl/nal/jr_nal_pkg.sv
rtl/pred/jr_pred_pkg.sv
rtl/rdo/jr_rate_pkg.sv
rtl/rdo/jr_rdo_cost_pkg.sv
rtl/rdo/jr_rdo_pkg.sv
rtl/rdo/jr_rdo_dec_pkg.sv
rtl/rdo/jr_rdo_order_pkg.sv
rtl/rmd/jr_rmd_pkg.sv
rtl/xfm/jr_xfm_pkg.sv
rtl/cabac/jr_cabac_bin_pkg.sv
rtl/common/jr_axi_wr_arb.sv
rtl/common/jr_clk_gate.sv
rtl/common/jr_fifo.sv
rtl/common/jr_ram_1r1w.sv
rtl/common/jr_ram_sp.sv
rtl/cabac/jr_cabac.sv
rtl/cabac/jr_cabac_bac.sv
rtl/cabac/jr_cabac_pack.sv
rtl/cabac/jr_cabac_seg.sv
rtl/cabac/jr_cabac_cg_bypass.sv
rtl/cabac/jr_cabac_resid.sv
rtl/cabac/jr_cabac_sao.sv
rtl/cabac/jr_cabac_walk_cu.sv
rtl/cabac/jr_cabac_walk.sv
rtl/cabac/jr_ctx_init.sv
rtl/fetch/jr_fetch.sv
rtl/fetch/jr_fetch_rx.sv
rtl/fetch/jr_fetch_store.sv
rtl/lf/jr_lf.sv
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
rtl/nal/jr_nal.sv
rtl/nal/jr_nal_fields.sv
rtl/pred/jr_pred.sv
rtl/pred/jr_pred_blk.sv
rtl/pred/jr_pred_edge_store.sv
rtl/pred/jr_pred_ref.sv
rtl/rc/jr_rc_tab_pkg.sv
rtl/rc/jr_rc_pkg.sv
rtl/rc/jr_rc_room.sv
rtl/rc/jr_rc.sv
rtl/rdo/jr_rate.sv
rtl/rdo/jr_rdo.sv
rtl/rdo/jr_rdo_ctx.sv
rtl/rdo/jr_rdo_dec.sv
rtl/rdo/jr_rdo_pick.sv
rtl/rdo/jr_rdo_issue.sv
rtl/rdo/jr_rdo_plan.sv
rtl/rdo/jr_rdo_score.sv
rtl/rdo/jr_rdo_count.sv
rtl/rdo/jr_rdo_allow.sv
rtl/rdo/jr_rdo_rec.sv
rtl/rdo/jr_rdo_walk.sv
rtl/rdo/jr_sb.sv
rtl/recon/jr_recon.sv
rtl/recon/jr_recon_blkq.sv
rtl/recon/jr_recon_nb.sv
rtl/recon/jr_recon_sd.sv
rtl/regs/jr_regs.sv
rtl/rmd/jr_rmd.sv
rtl/rmd/jr_rmd_decide.sv
rtl/rmd/jr_rmd_lane_ang.sv
rtl/rmd/jr_rmd_lane_dir.sv
rtl/rmd/jr_rmd_ref.sv
rtl/rmd/jr_rmd_satd.sv
rtl/xfm/jr_itx.sv
rtl/xfm/jr_itx_lanes.sv
rtl/xfm/jr_lane_merge.sv
rtl/xfm/jr_xfm_lane.sv
rtl/xfm/jr_xfm.sv
rtl/xfm/jr_xfm_fast4.sv
rtl/xfm/jr_xfm_mat.sv
rtl/xfm/jr_xfm_tstore.sv
rtl/xfm/jr_xfm_pass.sv
rtl/xfm/jr_xfm_quant.sv
rtl/xfm/jr_xfm_sdh.sv
rtl/jr_venc.sv
