# Top-level testbench: one simulator build per shipped configuration, shared by its tests
TB_DIR := dv/tb
TB_OUT := $(BUILD)/tb
TB_SV := $(TB_DIR)/jr_tb_pkg.sv $(TB_DIR)/jr_tb_apb_if.sv $(TB_DIR)/jr_tb_axi_mem.sv $(TB_DIR)/jr_tb_monitor.sv \
         $(TB_DIR)/tb_jr_venc.sv
TB_CSRC := $(TB_DIR)/jr_tb_dpi.c $(TB_DIR)/jr_tb_errors.cpp
TB_DEPS := $(TB_SV) $(TB_CSRC) $(TB_DIR)/tb_jr_venc_tests.svh sw/include/jr_venc_regs.h \
           $(shell cat rtl/jr_venc.f 2>/dev/null) rtl/jr_venc.f
TB_VFLAGS := --binary --timing --assert -O2 -j $(JOBS) --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
             -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/sw/include -I$(CURDIR)/dv/model" \
             -LDFLAGS "$(CURDIR)/$(MODEL_BUILD)/libjr_model.a -lm -lpthread"
TB_CASES := build/cases

# Tests start in parallel, so the model, the sources and each configuration's build are
# made under locks, once
.PHONY: tb-prepare-% tb-build-%
tb-prepare-%:
	@mkdir -p $(TB_OUT)/$*
	flock $(TB_OUT)/prepare.lock $(MAKE) --no-print-directory model sources
	flock $(TB_OUT)/$*.lock $(MAKE) --no-print-directory tb-build-$*

tb-build-%:
	@if [ ! -x $(TB_OUT)/$*/sim ] || [ -n "$$(find $(TB_DEPS) $(MODEL_BUILD)/libjr_model.a -newer $(TB_OUT)/$*/sim 2>/dev/null | head -1)" ]; then \
	  echo "building the testbench for $*"; \
	  $(VERILATOR) $(TB_VFLAGS) $(call build_gparams,$*) -f rtl/jr_venc.f $(TB_SV) $(TB_CSRC) \
	    -I$(TB_DIR) --top-module tb_jr_venc -Mdir $(TB_OUT)/$*/obj -o ../sim \
	    >$(TB_OUT)/$*/build.log 2>&1 || { tail -40 $(TB_OUT)/$*/build.log; exit 1; }; \
	fi

# test-top-NAME runs in configuration CFG with plusargs ARGS. MODEL_PLUSARGS selects the
# model's decision options for every test, for example MODEL_PLUSARGS=+mpm_candidates=1.
MODEL_PLUSARGS ?=
define top_test
TOP_TESTS += test-top-$(1)
.PHONY: test-top-$(1)
test-top-$(1): tb-prepare-$(2)
	@mkdir -p $(TB_OUT)/$(2)/$(1)
	$(TB_OUT)/$(2)/sim +seed=$(or $(SEED),1) $(3) $(MODEL_PLUSARGS) +out=$(TB_OUT)/$(2)/$(1) \
	  +cases=$(TB_CASES) +report=$(TB_OUT)/report-$(1).txt +verilator+error+limit+100000 \
	  2>&1 | tee $(TB_OUT)/$(2)/$(1).log; exit $$$${PIPESTATUS[0]}
endef

$(eval $(call top_test,apb,b10w4096c3,+test=apb))
$(eval $(call top_test,frame-basic,b10w4096c3,+test=frame +case=basic))
$(eval $(call top_test,frame-deblock,b10w4096c3,+test=frame +case=deblock))
$(eval $(call top_test,frame-p010,b10w4096c3,+test=frame +case=p010))
$(eval $(call top_test,frame-200x120,b10w4096c3,+test=frame +case=200x120 +timeout=1000000))
$(eval $(call top_test,frame-100x58,b10w4096c3,+test=frame +case=100x58))
$(eval $(call top_test,frame-416x240,b10w4096c3,+test=frame +case=416x240 +timeout=1500000))
$(eval $(call top_test,frame-narrow,b10w4096c3,+test=frame +case=narrow +timeout=1000000))
$(eval $(call top_test,frame-flat,b10w4096c3,+test=frame +case=flat +timeout=1000000))
$(eval $(call top_test,frame-qp0,b10w4096c3,+test=frame +case=qp0))
$(eval $(call top_test,frame-qp51,b10w4096c3,+test=frame +case=qp51))
$(eval $(call top_test,b2b,b10w4096c3,+test=b2b +timeout=1000000))
$(eval $(call top_test,decision-64,b10w4096c3,+test=decision +case=64))
$(eval $(call top_test,decision-slices,b10w4096c3,+test=decision +case=slices +timeout=1000000))
$(eval $(call top_test,decision-qg2,b10w4096c3,+test=decision +case=qg2 +timeout=1000000))
$(eval $(call top_test,decision-stripes,b10w4096c3,+test=decision +case=stripes +timeout=1000000))
$(eval $(call top_test,decision-flat,b10w4096c3,+test=decision +case=flat))
$(eval $(call top_test,decision-nxn,b10w4096c3,+test=decision +case=nxn +timeout=1000000))
$(eval $(call top_test,frame-extreme,b10w4096c3,+test=frame +case=extreme))
$(eval $(call top_test,reset,b10w4096c3,+test=reset +verilator+rand+reset+2 +verilator+seed+7 +timeout=1500000))
$(eval $(call top_test,abort,b10w4096c3,+test=abort +timeout=3000000))
$(eval $(call top_test,b8w1920c2,b8w1920c2,+test=frame +case=full))
$(eval $(call top_test,b10w1920c4,b10w1920c4,+test=frame +case=full))
$(eval $(call top_test,b8w4096c3,b8w4096c3,+test=frame +case=full))
$(eval $(call top_test,apb-b8w1920c2,b8w1920c2,+test=apb))
$(eval $(call top_test,axi-errors,b10w4096c3,+test=axi-errors))
$(eval $(call top_test,cycle-targets-rough,b10w4096c3,+test=frame +case=basic +cycle_targets))
$(eval $(call top_test,cycle-targets-decision,b10w4096c3,+test=decision +case=64 +cycle_targets))
$(eval $(call top_test,decision-all4x4,b10w4096c3,+test=decision +case=all4x4 +stage2_target))
$(eval $(call top_test,decision-all4x4-c4,b10w1920c4,+test=decision +case=all4x4 +stage2_target))
$(eval $(call top_test,decision-all8x8,b10w4096c3,+test=decision +case=all8x8 +stage2_target))
$(eval $(call top_test,decision-all8x8-c4,b10w1920c4,+test=decision +case=all8x8 +stage2_target))
$(eval $(call top_test,decision-all4x4-ts,b10w4096c3,+test=decision +case=all4x4-ts +stage2_target))
$(eval $(call top_test,decision-all4x4-ts-c4,b10w1920c4,+test=decision +case=all4x4-ts +stage2_target))
$(eval $(call top_test,decision-cutoff,b10w4096c3,+test=decision +case=cutoff +stage2_target))
$(eval $(call top_test,decision-seeds,b10w4096c3,+test=seeds +stage2_target +timeout=1000000))
$(eval $(call top_test,unit-idle,b10w4096c3,+test=frame +case=basic +unit_idle_checks))
