# Simulator runs of the gate-level test and of the checks from unknown state. Poppy simulates
# in four states, so every register and RAM word starts as x.
POPPY ?= poppy

# The netlist with the ASAP7 cell models and our macro models, without timing
GATE_NETLIST_SOURCES = -nospecify -DJR_GATE_NETLIST $(addprefix -v ,$(GATE_CELLS) $(GATE_MACROS)) \
  $(GATE_NETLIST) $(GATE_TB)
GATE_RTL_SOURCES = -f rtl/jr_venc.f $(GATE_TB) $(call build_gparams,$(GATE_RTL_BUILD))
gate_sim = $(POPPY) sim $(1) -sv_lib $(CURDIR)/$(GATE_DPI) --top tb_jr_venc_gate --seed 1 \
  +cases=$(TB_CASES) $(2)

# One run into folder $(1) with sources $(2), plusargs $(3) and time limit $(4)
define gate_run
	@mkdir -p $(1)
	@rm -f $(1)/sim.log $(1)/exit.txt $(1)/usage.txt
	$(GATE_LOCK) $(call gate_usage,$(1)) timeout $(4) $(call gate_sim,$(2),+out=$(1) $(3)) \
	  >$(1)/sim.log 2>&1; echo $$? >$(1)/exit.txt
endef

.PHONY: gate-test gate-reset gate-reset-rtl

gate-test: gate-prepare gate-netlist-present
	$(call gate_run,$(GATE_OUT)/test,$(GATE_NETLIST_SOURCES),$(GATE_TEST_ARGS),$(GATE_TEST_TIMEOUT))
	$(call gate_check,gate-test,$(GATE_OUT)/test)

gate-reset: gate-prepare gate-netlist-present
	$(call gate_run,$(GATE_OUT)/reset,$(GATE_NETLIST_SOURCES),$(GATE_RESET_ARGS),$(GATE_RESET_TIMEOUT))
	$(call gate_check,gate-reset,$(GATE_OUT)/reset,--min-known-cycles 20000)

gate-reset-rtl: gate-prepare
	$(call gate_run,$(GATE_OUT)/reset-rtl,$(GATE_RTL_SOURCES),$(GATE_RESET_ARGS),$(GATE_RESET_RTL_TIMEOUT))
	$(call gate_check,gate-reset-rtl,$(GATE_OUT)/reset-rtl,--min-known-cycles 20000)
