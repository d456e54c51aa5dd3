`verilator_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/nal/jr_nal.sv" -match "*i_cfg*"
// Outputs that a parent does not need are connected as empty pins on purpose
lint_off -rule PINCONNECTEMPTY
// Each unit reads only the job fields and feedback fields it needs from the shared structs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'i_cfg'*"
// The register block runs on the free clock, so the gate vectors leave its index unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/jr_venc.sv" -match "*'unit_*'[0]*"
// Packages publish constants (latencies, geometry) that not every unit reads
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
