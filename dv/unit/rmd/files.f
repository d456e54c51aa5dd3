rtl/pkg/jr_pkg.sv
rtl/pkg/jr_lambda_pkg.sv
rtl/rmd/jr_rmd_pkg.sv
rtl/common/jr_clk_gate_pkg.sv
rtl/common/jr_clk_gate.sv
rtl/common/jr_ram_sp.sv
rtl/common/jr_ram_1r1w.sv
rtl/rmd/jr_rmd_ref.sv
rtl/rmd/jr_rmd_lane_ang.sv
rtl/rmd/jr_rmd_lane_dir.sv
rtl/rmd/jr_rmd_satd.sv
rtl/rmd/jr_rmd_decide.sv
rtl/rmd/jr_rmd.sv
dv/unit/rmd/tb_rmd.sv
dv/unit/rmd/rmd_model.c
