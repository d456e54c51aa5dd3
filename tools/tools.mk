# Synthesis-tool targets. Every command line of the synthesis tool lives here.
GATESYN ?= gatesyn


elab: $(addprefix elab-,$(BUILDS))

# Refuses latches (the clock-gate wrapper is the one intended latch), loops, undriven and multiply driven nets
elab-%:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --blackbox jr_clk_gate -f rtl/jr_venc.f $(call build_gparams,$*)

# Whole-design synthesis of the default build at the ASAP7 slow corner, with
# per-unit cells, area, slack and worst paths. Not part of ci.
SYNTH_BUILD ?= b10w4096c3
SYNTH_EFFORT ?= medium
SYNTH_THREADS ?= 4
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_REPORTS := log.txt results.txt cells.txt memories.txt estimate.txt worst_path.txt summary.txt $(TOP).v

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(addprefix $(SYNTH_DIR)/,$(SYNTH_REPORTS))
	SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl $(SYNTH_DIR) $(TOP) $(SYNTH_EFFORT) \
	  rtl/jr_venc.f syn/jr_venc_synth.sdc \
	  $(subst -G,,$(call build_gparams,$(SYNTH_BUILD))) >$(SYNTH_DIR)/log.txt 2>&1 || \
	  (grep -v SV-276 $(SYNTH_DIR)/log.txt | tail -20; exit 1)
	python3 tools/synth_report.py $(SYNTH_DIR)
