`verilator_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/nal/jr_nal.sv" -match "*i_cfg*"
// Outputs that a parent does not need are connected as empty pins on purpose
lint_off -rule PINCONNECTEMPTY
// Each unit reads only the job fields and feedback fields it needs from the shared structs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'i_cfg'*"
// The register block runs on the free clock, so the gate vectors leave its index unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/jr_venc.sv" -match "*'unit_*'[0]*"
// The clock-enable report reads the gate counts through class handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jr_clk_gate_pkg.sv"
// Packages publish constants (latencies, geometry) that not every unit reads
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
// Stage 2: struct ports and pipeline records of which a unit uses only some fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo.sv" -match "*'i_qp_set'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_ctx.sv" -match "*'i_fb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_walk.sv" -match "*'i_cand_rd_modes'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_walk.sv" -match "*'i_blk_done_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_rec.sv" -match "*'s1_cmd_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_rec.sv" -match "*'s4_info_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_count.sv" -match "*'i_cu'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_dec.sv" -match "*'i_tu_done_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_score.sv" -match "*'c_eval_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rate.sv" -match "*'i_cg_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/recon/jr_recon_sd.sv" -match "*'i_blk_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rate.sv" -match "*'s1_desc_r'*"
// Stage 2: z-order coordinate helpers take the whole index and use alternate bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo_dec_pkg.sv" -match "*'z4'*"
// Stage 2: the last CTU's cycle count and reuse count are read by the testbenches
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo.sv" -match "*'last_ctu_cycles_r'*"
// Loop filter: descriptors and SAO parameter sets of which each block reads some fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/lf/jr_lf.sv" -match "*'desc_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lf/jr_lf_sao.sv" -match "*'i_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lf/jr_lf_sao_dec.sv" -match "*'params'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lf/jr_lf_out.sv" -match "*'params'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lf/jr_lf_sao_walk.sv" -match "*'ahead'*"
// Observation-point signals that only the testbench reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/jr_venc.sv" -match "*'lf_ctu_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jr_venc.sv" -match "*'coder_obs'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jr_venc.sv" -match "*'coder_stream_wait'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo.sv" -match "*'last_reuse_blocks_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo.sv" -match "*'last_bit_drops_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo.sv" -match "*'last_minimal_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/jr_rdo.sv" -match "*'last_coder_cycles_r'*"
