# Gate-level test and the checks from unknown state: sources, the C helpers and the log check
GATE_DIR := dv/gate
GATE_OUT := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS := $(GATE_DIR)/jr_gate_macros.sv
GATE_TB := $(TB_DIR)/jr_tb_pkg.sv $(TB_DIR)/jr_tb_apb_if.sv $(TB_DIR)/jr_tb_axi_mem.sv \
           $(GATE_DIR)/tb_jr_venc_gate.sv

# The netlist is of the default build, and the RTL runs in the same one
GATE_RTL_BUILD ?= b10w4096c3

# The simulator loads the C helpers of the top testbench and the model as one library
GATE_DPI := $(GATE_OUT)/libjr_gate_dpi.so
GATE_DPI_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

# Jobs: the full decision of test-top-decision-64 for the netlist test, and the rough-only
# frame of test-top-frame-basic as the short job of the reset checks
GATE_TEST_ARGS ?= +job=decision-64
GATE_RESET_ARGS ?= +job=frame-basic

# Wall-clock limits in seconds. A run that reaches one fails.
GATE_TEST_TIMEOUT ?= 3600
GATE_RESET_TIMEOUT ?= 3600
GATE_RESET_RTL_TIMEOUT ?= 600

# A heavy run can wait for a machine-wide lock, for example
# GATE_LOCK="flock /path/to/heavy.lock"
GATE_LOCK ?=

# Each run writes sim.log, exit.txt and usage.txt into its folder, which the log check reads
gate_usage = /usr/bin/time -f "usage %e %M" -o $(1)/usage.txt
gate_check = python3 $(GATE_DIR)/check_log.py --name $(1) --folder $(2) $(3)

.PHONY: gate-prepare gate-netlist-present

gate-prepare: model sources
	@mkdir -p $(GATE_OUT)
	$(MAKE) --no-print-directory $(GATE_DPI)

$(GATE_DPI): $(TB_DIR)/jr_tb_dpi.c sw/include/jr_venc_regs.h $(MODEL_BUILD)/libjr_model.a
	@mkdir -p $(GATE_OUT)
	@test -f $(GATE_DPI_INCLUDE)/svdpi.h || { echo "svdpi.h not found in '$(GATE_DPI_INCLUDE)'"; exit 1; }
	$(MODEL_CC) -std=c11 -O2 -shared -fPIC -D_POSIX_C_SOURCE=200809L -I$(GATE_DPI_INCLUDE) \
	  -Isw/include -I$(MODEL_DIR) $(TB_DIR)/jr_tb_dpi.c $(MODEL_BUILD)/libjr_model.a -lm -lpthread -o $@

gate-netlist-present:
	@test -s $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) is missing, run make synth"; exit 1; }
	@test -n "$(GATE_CELLS)" -a -f $(GATE_CELL_DIR)/empty.v || \
	  { echo "gate: no ASAP7 cell models in '$(GATE_CELL_DIR)'"; exit 1; }
