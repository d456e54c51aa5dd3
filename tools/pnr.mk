# Layout targets: each unit synthesized flat, then placed and routed by laypnr
# under the stock OpenROAD flow scripts, checked and proved equal to its RTL.
# Every command line of the layout tools lives here.
LAYPNR ?= /usr/local/bin/laypnr
PNR_DIR ?= $(BUILD)/pnr
PNR_ABS = $(abspath $(PNR_DIR))
PNR_JOBS ?= 2
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_CORNERS := WC BC

# Largest first, so that the long layouts start at once
PNR_UNITS := jr_recon jr_rmd jr_xfm jr_rdo jr_lf jr_pred jr_cabac jr_rc jr_fetch jr_nal jr_regs \
             jr_axi_wr_arb
PNR_CHECKS := gate-test gate-reset

# Each unit takes only the parameters of the default build that it declares
pnr_params_all := BIT_DEPTH=10 MAX_PIC_WIDTH=4096 RDO_CAND=3
pnr_params_pic := BIT_DEPTH=10 MAX_PIC_WIDTH=4096
pnr_params_jr_regs := $(pnr_params_all)
pnr_params_jr_rmd := $(pnr_params_all)
pnr_params_jr_rdo := $(pnr_params_all)
pnr_params_jr_fetch := $(pnr_params_pic)
pnr_params_jr_recon := $(pnr_params_pic)
pnr_params_jr_lf := $(pnr_params_pic)
pnr_params_jr_cabac := $(pnr_params_pic)
pnr_params_jr_pred := BIT_DEPTH=10
pnr_params_jr_xfm := BIT_DEPTH=10
pnr_params_jr_nal := BIT_DEPTH=10
pnr_params_jr_rc :=
pnr_params_jr_axi_wr_arb :=

# The tree builder spends skew on timing unless a limit bounds it
PNR_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 60

pnr_results = $(PNR_ABS)/$(1)/flow/results/asap7/$(1)/base
pnr_flow = cd $(PNR_ABS)/$(1)/flow && $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk WORK_HOME=$(PNR_ABS)/$(1)/flow \
  PNR_UNIT=$(1) PNR_NETLIST=$(PNR_ABS)/$(1)/synth/$(1).v PNR_SDC=$(CURDIR)/syn/jr_venc.sdc \
  PNR_LAYOUT_DIR=$(CURDIR)/syn/layout OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  CTS_ARGS="$(PNR_CTS_ARGS)" POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/post_route.tcl

.PHONY: pnr pnr-units
pnr:
	-$(MAKE) -k -j$(PNR_JOBS) pnr-units $(addprefix pnr-run-,$(PNR_CHECKS))
	python3 syn/layout/check_layout.py summary $(PNR_DIR) "$(PNR_UNITS)" "$(PNR_CHECKS)"

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# One unit from its RTL to its equivalence proof, step by step, stopping at the first failure
pnr-jr_%:
	@for target in synth flow check eq; do \
	  $(MAKE) --no-print-directory pnr-$$target-jr_$* || { echo "jr_$*: FAIL at $$target"; exit 1; }; \
	done

pnr-synth-jr_%:
	@mkdir -p $(PNR_DIR)/jr_$*/synth
	@rm -f $(PNR_DIR)/jr_$*/layout.txt $(PNR_DIR)/jr_$*/eq/result.txt
	SYNTH_FLAT=1 SYNTH_THREADS=$(PNR_CORES) $(GATESYN) tools/synth.tcl $(PNR_DIR)/jr_$*/synth jr_$* \
	  $(SYNTH_EFFORT) rtl/jr_venc.f syn/jr_venc_synth.sdc $(pnr_params_jr_$*) \
	  >$(PNR_DIR)/jr_$*/synth/log.txt 2>&1 || (tail -20 $(PNR_DIR)/jr_$*/synth/log.txt; exit 1)

# The flow's steps run as separate calls, each told that the netlist it copied
# is up to date, so that none of them starts the flow's own synthesis again. Each
# call runs its targets one at a time, because some of the flow's files are made
# as side effects that a parallel make asks for too early. The large intermediate
# databases go once the final one is written.
pnr-flow-jr_%:
	rm -rf $(PNR_DIR)/jr_$*/flow
	mkdir -p $(PNR_DIR)/jr_$*/flow
	$(call pnr_flow,jr_$*) synth >$(PNR_ABS)/jr_$*/flow/make.log 2>&1 || (tail -30 $(PNR_ABS)/jr_$*/flow/make.log; exit 1)
	for step in floorplan place cts route finish; do \
	  $(call pnr_flow,jr_$*) -o $(call pnr_results,jr_$*)/1_2_yosys.v -o $(call pnr_results,jr_$*)/1_2_yosys.sdc \
	    $$step >>$(PNR_ABS)/jr_$*/flow/make.log 2>&1 || \
	    { tail -30 $(PNR_ABS)/jr_$*/flow/make.log; exit 1; }; \
	done
	cd $(call pnr_results,jr_$*) && rm -f [2345]_*.odb 6_1_fill.odb 6_1_merged.gds

pnr-check-jr_%:
	python3 syn/layout/check_layout.py unit $(PNR_DIR)/jr_$* jr_$* "$(PNR_CORNERS)"

# A netlist check of the whole design, run by make pnr after make synth
pnr-run-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/status.txt
	@if $(MAKE) --no-print-directory $* >$(PNR_DIR)/$*/log.txt 2>&1; then echo PASS >$(PNR_DIR)/$*/status.txt; \
	else echo FAIL >$(PNR_DIR)/$*/status.txt; tail -20 $(PNR_DIR)/$*/log.txt; exit 1; fi

include tools/pnr_eq.mk
