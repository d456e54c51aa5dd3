`verilator_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/nal/jr_nal.sv" -match "*i_cfg*"
// Outputs that a parent does not need are connected as empty pins on purpose
lint_off -rule PINCONNECTEMPTY
