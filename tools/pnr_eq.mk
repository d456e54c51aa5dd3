# Equivalence of each routed unit with its RTL (eqcheck)
EQCHECK ?= eqcheck
GATESYN ?= gatesyn
PNR_DIR ?= $(BUILD)/pnr
PNR_EQ_WALL ?= 3600
PNR_EQ_MEM ?= 12
PNR_EQ_THREADS ?= 4
PNR_EQ_LOCK ?= /tmp/jr_venc_pnr_eq.lock
PNR_EQ_LARGE ?= 50000

.PHONY: pnr-eq $(addprefix pnr-eq-,$(PNR_UNITS))

pnr-eq: $(addprefix pnr-eq-,$(PNR_UNITS))

# The result is written on a failure too, and the target then fails
$(addprefix pnr-eq-,$(PNR_UNITS)): pnr-eq-%:
	@rm -f $(BUILD)/pnr/$*/eq/result.txt
	python3 tools/pnr_eq.py --unit $* \
	  --netlist $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v \
	  --stages $(PNR_DIR)/$*/synth/stages --out $(BUILD)/pnr/$*/eq \
	  $(addprefix --param ,$(pnr_params_$*)) \
	  --wall $(PNR_EQ_WALL) --mem $(PNR_EQ_MEM) --threads $(PNR_EQ_THREADS) \
	  --lock $(PNR_EQ_LOCK) --large-cells $(PNR_EQ_LARGE) \
	  --eqcheck $(EQCHECK) --gatesyn $(GATESYN)
