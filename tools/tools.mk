# Synthesis-tool targets. Every command line of the synthesis tool lives here.
GATESYN ?= gatesyn


elab: $(addprefix elab-,$(BUILDS))

# Refuses latches (the clock-gate wrapper is the one intended latch), loops, undriven and multiply driven nets
elab-%:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --blackbox jr_clk_gate -f rtl/jr_venc.f $(call build_gparams,$*)
