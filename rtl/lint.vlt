`verilator_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/nal/jr_nal.sv" -match "*i_cfg*"
