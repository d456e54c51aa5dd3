rtl/pkg/jr_pkg.sv
rtl/pred/jr_pred_pkg.sv
rtl/common/jr_ram_1r1w.sv
rtl/common/jr_fifo.sv
rtl/recon/jr_recon_sd.sv
dv/unit/recon_sd/recon_sd_flops.sv
dv/unit/recon_sd/tb_recon_sd.sv
