rtl/pkg/jr_pkg.sv
rtl/common/jr_ram_1r1w.sv
rtl/pred/jr_pred_pkg.sv
rtl/pred/jr_pred_edge_store.sv
rtl/pred/jr_pred_ref.sv
rtl/pred/jr_pred_blk.sv
rtl/pred/jr_pred.sv
dv/unit/pred/tb_pred_bench.sv
dv/unit/pred/tb_pred.sv
dv/unit/pred/pred_stim.c
