rtl/pkg/jr_pkg.sv
rtl/pkg/jr_lambda_pkg.sv
rtl/rdo/jr_rdo_pkg.sv
rtl/rdo/jr_rate_pkg.sv
rtl/rdo/jr_rdo_dec_pkg.sv
rtl/rdo/jr_rdo_plan.sv
dv/unit/rdo_plan/rdo_plan_bench.sv
dv/unit/rdo_plan/tb_rdo_plan.sv
dv/unit/rdo_plan/plan_model.c
