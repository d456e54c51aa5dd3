# Synthesis-tool targets. Every command line of the synthesis tool lives here.
GATESYN ?= gatesyn


elab: $(addprefix elab-,$(BUILDS))

# Refuses latches (the clock-gate wrapper is the one intended latch), loops, undriven and multiply driven nets
elab-%:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --blackbox jr_clk_gate -f rtl/jr_venc.f $(call build_gparams,$*)

# Whole-design synthesis of the default build at the ASAP7 slow corner, with
# per-unit cells, area, slack and worst paths. Not part of ci. SYNTH_TOP names one
# unit to synthesize alone, with every module below it kept, into its own folder and
# with the cells and area of each module. A unit takes only its own parameters, for
# example SYNTH_TOP=jr_recon SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096".
SYNTH_BUILD ?= b10w4096c3
SYNTH_PARAMS ?= $(subst -G,,$(call build_gparams,$(SYNTH_BUILD)))
SYNTH_EFFORT ?= medium
SYNTH_THREADS ?= 4
SYNTH_TOP ?= $(TOP)
SYNTH_DIR ?= $(if $(filter $(TOP),$(SYNTH_TOP)),$(BUILD)/synth,$(BUILD)/synth-$(SYNTH_TOP))
SYNTH_REPORTS := log.txt results.txt cells.txt memories.txt estimate.txt worst_path.txt summary.txt \
                 modules.csv $(SYNTH_TOP).v

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(addprefix $(SYNTH_DIR)/,$(SYNTH_REPORTS))
	SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl $(SYNTH_DIR) $(SYNTH_TOP) $(SYNTH_EFFORT) \
	  rtl/jr_venc.f syn/jr_venc_synth.sdc \
	  $(SYNTH_PARAMS) >$(SYNTH_DIR)/log.txt 2>&1 || \
	  (grep -v SV-276 $(SYNTH_DIR)/log.txt | tail -20; exit 1)
	python3 tools/synth_report.py $(SYNTH_DIR) $(SYNTH_TOP)
