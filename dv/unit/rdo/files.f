rtl/pkg/jr_pkg.sv
rtl/pkg/jr_lambda_pkg.sv
rtl/common/jr_fifo.sv
rtl/cabac/jr_cabac_pkg.sv
rtl/cabac/jr_cabac_bin_pkg.sv
rtl/cabac/jr_ctx_init_pkg.sv
rtl/cabac/jr_ctx_init.sv
rtl/pred/jr_pred_pkg.sv
rtl/rdo/jr_rdo_pkg.sv
rtl/rdo/jr_rate_pkg.sv
rtl/rdo/jr_rdo_cost_pkg.sv
rtl/rdo/jr_rdo_dec_pkg.sv
rtl/rdo/jr_rdo_order_pkg.sv
rtl/rdo/jr_sb.sv
rtl/rdo/jr_rdo_ctx.sv
rtl/rdo/jr_rdo_walk.sv
rtl/rdo/jr_rdo_count.sv
rtl/rdo/jr_rdo_allow.sv
rtl/cabac/jr_cabac_cg_bypass.sv
rtl/cabac/jr_cabac_resid.sv
rtl/rdo/jr_rdo_rec.sv
rtl/rdo/jr_rdo_dec.sv
rtl/rdo/jr_rdo_pick.sv
rtl/rdo/jr_rdo_issue.sv
rtl/rdo/jr_rdo_plan.sv
rtl/rdo/jr_rdo_score.sv
rtl/rdo/jr_rdo.sv
rtl/rdo/jr_rate.sv
rtl/common/jr_ram_1r1w.sv
dv/tb/jr_tb_s2_profile.sv
dv/unit/rdo/tb_rdo.sv
dv/unit/rdo/rdo_ref.c
