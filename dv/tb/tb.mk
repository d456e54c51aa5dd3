# Top-level testbench: one simulator build per shipped configuration, shared by its tests.
# The default configuration counts the cover points. Line and branch counting in the whole
# block takes the build about four times as long, so it is asked for with
# TOP_COVERAGE_VFLAGS="--coverage-line --coverage-user".
COVERAGE_BUILD := b10w4096c3
TOP_COVERAGE_VFLAGS ?= --coverage-user
TB_DIR := dv/tb
TB_OUT := $(BUILD)/tb
TB_SV := $(TB_DIR)/jr_tb_pkg.sv $(TB_DIR)/jr_tb_apb_if.sv $(TB_DIR)/jr_tb_axi_mem.sv $(TB_DIR)/jr_tb_monitor.sv \
         $(TB_DIR)/jr_tb_sao_monitor.sv $(TB_DIR)/jr_tb_cover.sv $(TB_DIR)/jr_tb_s2_profile.sv \
         $(TB_DIR)/jr_tb_venc_checker.sv $(TB_DIR)/tb_jr_venc.sv
TB_CSRC := $(TB_DIR)/jr_tb_dpi.c $(TB_DIR)/jr_tb_errors.cpp
TB_DEPS := $(TB_SV) $(TB_CSRC) $(TB_DIR)/tb_jr_venc_common.svh $(TB_DIR)/tb_jr_venc_tests.svh $(TB_DIR)/tb_jr_venc_rc_tests.svh \
           $(TB_DIR)/tb_jr_venc_jobs.svh $(TB_DIR)/tb_jr_venc_seg_tests.svh \
           $(TB_DIR)/tb_jr_venc_review_tests.svh $(TB_DIR)/tb_jr_venc_ctrl_tests.svh \
           $(TB_DIR)/tb_jr_venc_ring_tests.svh $(TB_DIR)/tb_jr_venc_deblock_tests.svh \
           $(TB_DIR)/tb_jr_venc_ring_space_tests.svh \
           $(TB_DIR)/tb_jr_venc_abort_tests.svh \
           sw/include/jr_venc_regs.h \
           $(shell cat rtl/jr_venc.f 2>/dev/null) rtl/jr_venc.f
TB_VFLAGS := --binary --timing --assert -O2 -j $(JOBS) --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
             -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/sw/include -I$(CURDIR)/dv/model" \
             -LDFLAGS "$(CURDIR)/$(MODEL_BUILD)/libjr_model.a -lm -lpthread"
TB_CASES := build/cases

# Tests start in parallel, so the model, the sources and each configuration's build are
# made under locks, once. The simulator's own make does not see a new model library, so the
# old binary is removed to make it link again.
.PHONY: tb-prepare-% tb-build-%
tb-prepare-%:
	@mkdir -p $(TB_OUT)/$*
	flock $(TB_OUT)/prepare.lock $(MAKE) --no-print-directory model sources
	flock $(TB_OUT)/$*.lock $(MAKE) --no-print-directory tb-build-$*

tb-build-%:
	@if [ ! -x $(TB_OUT)/$*/sim ] || [ -n "$$(find $(TB_DEPS) $(MODEL_BUILD)/libjr_model.a -newer $(TB_OUT)/$*/sim 2>/dev/null | head -1)" ]; then \
	  echo "building the testbench for $*"; \
	  rm -f $(TB_OUT)/$*/sim; \
	  $(VERILATOR) $(TB_VFLAGS) $(if $(filter $(COVERAGE_BUILD),$*),$(TOP_COVERAGE_VFLAGS)) $(call build_gparams,$*) -f rtl/jr_venc.f $(TB_SV) $(TB_CSRC) \
	    -I$(TB_DIR) --top-module tb_jr_venc -Mdir $(TB_OUT)/$*/obj -o ../sim \
	    >$(TB_OUT)/$*/build.log 2>&1 || { tail -40 $(TB_OUT)/$*/build.log; exit 1; }; \
	fi

# test-top-NAME runs in configuration CFG with plusargs ARGS. MODEL_PLUSARGS selects the
# model's decision options for every test, for example MODEL_PLUSARGS=+split_chroma=1.
MODEL_PLUSARGS ?=
define top_test
TOP_TESTS += test-top-$(1)
TOP_TEST_BUILD_test-top-$(1) := $(2)
.PHONY: test-top-$(1)
test-top-$(1): tb-prepare-$(2)
	@mkdir -p $(TB_OUT)/$(2)/$(1)
	$(TB_OUT)/$(2)/sim +seed=$(or $(SEED),1) $(3) $(MODEL_PLUSARGS) +out=$(TB_OUT)/$(2)/$(1) \
	  +verilator+coverage+file+$(TB_OUT)/$(2)/$(1)/coverage.dat \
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
$(eval $(call top_test,frame-qp22,b10w4096c3,+test=frame +case=qp22))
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
$(eval $(call top_test,rough-416x240,b10w4096c3,+test=frame +case=416x240 +rough_target +timeout=1500000))
$(eval $(call top_test,decision-all4x4,b10w4096c3,+test=decision +case=all4x4 +stage2_target))
$(eval $(call top_test,decision-all4x4-c4,b10w1920c4,+test=decision +case=all4x4 +stage2_target))
$(eval $(call top_test,decision-all8x8,b10w4096c3,+test=decision +case=all8x8 +stage2_target))
$(eval $(call top_test,decision-all8x8-c4,b10w1920c4,+test=decision +case=all8x8 +stage2_target))
$(eval $(call top_test,decision-all4x4-ts,b10w4096c3,+test=decision +case=all4x4-ts +stage2_target))
$(eval $(call top_test,decision-all4x4-ts-c4,b10w1920c4,+test=decision +case=all4x4-ts +stage2_target))
$(eval $(call top_test,decision-cutoff,b10w4096c3,+test=decision +case=cutoff +stage2_target))
$(eval $(call top_test,decision-edge,b10w4096c3,+test=decision +case=edge +timeout=1000000))
$(eval $(call top_test,decision-seeds,b10w4096c3,+test=seeds +stage2_target +timeout=1000000))
$(eval $(call top_test,decision-budget,b10w4096c3,+test=decision +case=qg2 +work_budget=0 +work_limit=1 +timeout=1000000))
$(eval $(call top_test,unit-idle,b10w4096c3,+test=frame +case=basic +unit_idle_checks))

# Frame sizes against their targets: one part per picture and format, each running every
# test size at two targets, then a summary that fails on any frame over its cap
FRAME_SIZE_PARTS := $(foreach source,testsrc2 mandelbrot noise,$(foreach format,nv12 p010,$(source)-$(format)))
FRAME_SIZE_JOBS ?= $(JOBS)
comma := ,

# The parts run as tests of their own, so each gets the test runner's time limit. The
# summary runs them again and prints the deviations.
$(foreach part,$(FRAME_SIZE_PARTS),$(eval $(call top_test,frame-sizes-$(part),b10w4096c3,+test=sizes \
  +source=$(word 1,$(subst -, ,$(part))) +format=$(word 2,$(subst -, ,$(part))) \
  +sizes=$(TB_OUT)/sizes-$(part).txt +timeout=40000000)))
.PHONY: test-top-frame-sizes
test-top-frame-sizes: tb-prepare-b10w4096c3
	@rm -f $(addprefix $(TB_OUT)/sizes-,$(addsuffix .txt,$(FRAME_SIZE_PARTS))) \
	  $(addprefix $(TB_OUT)/b10w4096c3/frame-sizes-,$(addsuffix .log,$(FRAME_SIZE_PARTS)))
	-@$(MAKE) --no-print-directory -k -j $(FRAME_SIZE_JOBS) \
	  $(addprefix test-top-frame-sizes-,$(FRAME_SIZE_PARTS)) >$(TB_OUT)/frame-sizes.log 2>&1
	python3 $(TB_DIR)/frame_sizes.py --frames 8 $(foreach part,$(FRAME_SIZE_PARTS), \
	  $(part)=$(TB_OUT)/sizes-$(part).txt,$(TB_OUT)/b10w4096c3/frame-sizes-$(part).log$(if $(filter noise-%,$(part)),$(comma)12)) \
	  | tee $(TB_OUT)/report-frame-sizes.txt; exit $${PIPESTATUS[0]}

# Rate control against the decoder and the model. The tests of the allowances turn them on
# in the model.
ALLOWANCES := +bit_allowance=1 +coder_allowance=1
$(eval $(call top_test,rc-tight-416x240,b10w4096c3,+test=rc +case=tight-416x240 $(ALLOWANCES) +timeout=4000000))
$(eval $(call top_test,rc-tight-200x120,b10w4096c3,+test=rc +case=tight-200x120 $(ALLOWANCES) +timeout=2000000))
$(eval $(call top_test,rc-tight-nxn,b10w4096c3,+test=rc +case=tight-nxn $(ALLOWANCES) +timeout=4000000))
$(eval $(call top_test,rc-noise-qp0,b10w4096c3,+test=rc +case=noise-qp0 +timeout=6000000))
$(eval $(call top_test,rc-one-pass,b10w4096c3,+test=rc +case=one-pass +timeout=3000000))
$(eval $(call top_test,rc-slices,b10w4096c3,+test=rc +case=slices +timeout=2000000))
$(eval $(call top_test,rc-sao-two-pass,b10w4096c3,+test=rc +case=sao-two-pass +timeout=2000000))
$(eval $(call top_test,rc-qg1,b10w4096c3,+test=rc +case=qg1 +timeout=1000000))
$(eval $(call top_test,rc-qg2,b10w4096c3,+test=rc +case=qg2 +timeout=1000000))

# Hard bit allowance and coder allowance
$(eval $(call top_test,rc-noise-qp22,b10w4096c3,+test=rc +case=noise-qp22 $(ALLOWANCES) +timeout=8000000))
$(eval $(call top_test,rc-coder-qp0,b10w4096c3,+test=rc +case=coder-qp0 $(ALLOWANCES) +timeout=6000000))
$(eval $(call top_test,rc-coder-qp22,b10w4096c3,+test=rc +case=coder-qp22 $(ALLOWANCES) +timeout=8000000))
$(eval $(call top_test,rc-qg1-allow,b10w4096c3,+test=rc +case=qg1-allow $(ALLOWANCES) +timeout=4000000))
$(eval $(call top_test,rc-qg2-allow,b10w4096c3,+test=rc +case=qg2-allow $(ALLOWANCES) +timeout=4000000))

# SAO on in both components (one luma-only and one chroma-only run), then the directed SAO cases
$(eval $(call top_test,sao-frame-basic,b10w4096c3,+test=frame +case=basic +sao=3))
$(eval $(call top_test,sao-frame-deblock,b10w4096c3,+test=frame +case=deblock +sao=3))
$(eval $(call top_test,sao-frame-p010,b10w4096c3,+test=frame +case=p010 +sao=3))
$(eval $(call top_test,sao-frame-200x120,b10w4096c3,+test=frame +case=200x120 +sao=1 +timeout=1000000))
$(eval $(call top_test,sao-frame-100x58,b10w4096c3,+test=frame +case=100x58 +sao=2))
$(eval $(call top_test,sao-frame-416x240,b10w4096c3,+test=frame +case=416x240 +sao=3 +timeout=1500000))
$(eval $(call top_test,sao-frame-narrow,b10w4096c3,+test=frame +case=narrow +sao=3 +timeout=1000000))
$(eval $(call top_test,sao-frame-flat,b10w4096c3,+test=frame +case=flat +sao=3 +timeout=1000000))
$(eval $(call top_test,sao-frame-qp0,b10w4096c3,+test=frame +case=qp0 +sao=3))
$(eval $(call top_test,sao-frame-qp51,b10w4096c3,+test=frame +case=qp51 +sao=3))
$(eval $(call top_test,sao-frame-extreme,b10w4096c3,+test=frame +case=extreme +sao=3))
$(eval $(call top_test,sao-decision-64,b10w4096c3,+test=decision +case=64 +sao=3))
$(eval $(call top_test,sao-decision-slices,b10w4096c3,+test=decision +case=slices +sao=3 +timeout=1000000))
$(eval $(call top_test,sao-decision-qg2,b10w4096c3,+test=decision +case=qg2 +sao=3 +timeout=1000000))
$(eval $(call top_test,sao-b2b,b10w4096c3,+test=b2b +sao=3 +timeout=1000000))
$(eval $(call top_test,sao-axi-errors,b10w4096c3,+test=axi-errors +sao=3))
$(eval $(call top_test,sao-b8w1920c2,b8w1920c2,+test=frame +case=full +sao=3))
$(eval $(call top_test,sao-b10w1920c4,b10w1920c4,+test=frame +case=full +sao=3))
$(eval $(call top_test,sao-b8w4096c3,b8w4096c3,+test=frame +case=full +sao=3))
$(eval $(call top_test,sao-bands,b10w4096c3,+test=sao +case=bands +timeout=1000000))
$(eval $(call top_test,sao-edges,b10w4096c3,+test=sao +case=edges +timeout=1000000))
$(eval $(call top_test,sao-merge,b10w4096c3,+test=sao +case=merge +timeout=1500000))
$(eval $(call top_test,sao-offsets8,b10w4096c3,+test=sao +case=offsets8 +timeout=1000000))
$(eval $(call top_test,sao-offsets10,b10w4096c3,+test=sao +case=offsets10 +timeout=1000000))
$(eval $(call top_test,sao-offsets8-b8w1920c2,b8w1920c2,+test=sao +case=offsets8 +timeout=1000000))

# Job queue, abort in each state, interrupts and unit enables
$(eval $(call top_test,jobs,b10w4096c3,+test=jobs +timeout=2000000))
$(eval $(call top_test,abort-states,b10w4096c3,+test=abort-states +timeout=4000000))
$(eval $(call top_test,abort-sweep,b10w4096c3,+test=abort-sweep +timeout=4000000))
$(eval $(call top_test,irq,b10w4096c3,+test=irq +timeout=1000000))
$(eval $(call top_test,unit-en,b10w4096c3,+test=unit-en +timeout=1500000))
$(eval $(call top_test,ring-thresh,b10w4096c3,+test=ring-thresh +timeout=1000000))
$(eval $(call top_test,job-mix,b10w4096c3,+test=job-mix +timeout=3000000))
$(eval $(call top_test,apb-phase,b10w4096c3,+test=apb-phase +timeout=1000000))
$(eval $(call top_test,abort-slow,b10w4096c3,+test=abort-push +case=slow +clock_force_checks +timeout=2000000))
$(eval $(call top_test,abort-push,b10w4096c3,+test=abort-push +case=push +clock_force_checks +timeout=2000000))
$(eval $(call top_test,reset-traffic,b10w4096c3,+test=reset-traffic +verilator+rand+reset+2 +verilator+seed+11 +timeout=3000000))
$(eval $(call top_test,abort-clocks,b10w4096c3,+test=abort-states +clock_force_checks +timeout=4000000))

# RING_SPACE against the reference of the free space and the threshold, on the idle block
# and while the block moves RING_WPTR
$(eval $(call top_test,ring-space-idle,b10w4096c3,+test=ring-space +case=idle +timeout=1000000))
$(eval $(call top_test,ring-space-moving,b10w4096c3,+test=ring-space +case=moving +timeout=1500000))

# Chroma deblocking at QP 51 with chroma QP offsets from 7 to 12 and negative tc offsets, at
# a fixed QP and with rate control, in P010 and NV12
$(eval $(call top_test,deblock-chroma-fixed,b10w4096c3,+test=deblock +case=fixed +timeout=4000000))
$(eval $(call top_test,deblock-chroma-rc,b10w4096c3,+test=deblock +case=rc +timeout=4000000))
$(eval $(call top_test,deblock-chroma-fixed-b8w1920c2,b8w1920c2,+test=deblock +case=fixed +timeout=4000000))
$(eval $(call top_test,deblock-chroma-rc-b8w1920c2,b8w1920c2,+test=deblock +case=rc +timeout=4000000))

# Aborts on every edge around a two-pass job's run boundary, and where stage 2 waits on the
# loop filter or the loop filter writes a CTU back
$(eval $(call top_test,abort-run-end,b10w4096c3,+test=abort-run-end +timeout=3000000))
$(eval $(call top_test,abort-run-end-b8w1920c2,b8w1920c2,+test=abort-run-end +timeout=3000000))
$(eval $(call top_test,abort-lf-wait,b10w4096c3,+test=abort-lf +case=wait +timeout=1000000))
$(eval $(call top_test,abort-lf-wait-b8w1920c2,b8w1920c2,+test=abort-lf +case=wait +timeout=1000000))
$(eval $(call top_test,abort-lf-write,b10w4096c3,+test=abort-lf +case=write +timeout=2000000))
$(eval $(call top_test,abort-lf-write-b8w1920c2,b8w1920c2,+test=abort-lf +case=write +timeout=2000000))


# Byte-limited dependent segments and slices that start in mid-row
$(eval $(call top_test,seg-mid-row,b10w4096c3,+test=seg +case=mid-row +timeout=3000000))
$(eval $(call top_test,seg-small,b10w4096c3,+test=seg +case=small +timeout=1500000))
$(eval $(call top_test,seg-merge,b10w4096c3,+test=seg +case=merge +timeout=2000000))
$(eval $(call top_test,seg-noise,b10w4096c3,+test=seg +case=noise +timeout=2000000))
$(eval $(call top_test,seg-slices,b10w4096c3,+test=seg +case=slices +timeout=3000000))
$(eval $(call top_test,slices-416x240,b10w4096c3,+test=slices +case=416x240 +timeout=3000000))
$(eval $(call top_test,slices-200x120,b10w4096c3,+test=slices +case=200x120 +timeout=1500000))
$(eval $(call top_test,slices-200x120-one,b10w4096c3,+test=slices +case=200x120-one +timeout=1500000))

# The work limit on noise in RDO_CAND 4, at the default budget, and under three memory seeds
WORK_LIMIT_ARGS := +work_limit=1 +work_budget=0 +stage2_target
$(eval $(call top_test,work-qp0-c4,b10w1920c4,+test=work +case=qp0 $(WORK_LIMIT_ARGS) +timeout=1500000))
$(eval $(call top_test,work-qp22-c4,b10w1920c4,+test=work +case=qp22 $(WORK_LIMIT_ARGS) +timeout=1500000))
$(eval $(call top_test,work-seeds-qp0-c4,b10w1920c4,+test=work-seeds +case=qp0 $(WORK_LIMIT_ARGS) +timeout=3000000))
$(eval $(call top_test,work-seeds-qp22-c4,b10w1920c4,+test=work-seeds +case=qp22 $(WORK_LIMIT_ARGS) +timeout=3000000))

# Stage-3 cycles of every CTU against 6,400, on noise at QP 0 and on the full decision
$(eval $(call top_test,stage3-qp0,b10w4096c3,+test=frame +case=qp0 +sao=3 +stage3_target))
$(eval $(call top_test,stage3-decision-64,b10w4096c3,+test=decision +case=64 +sao=3 +stage3_target))

# Pictures in the build's own format with the full decision and SAO, the job queue, abort in
# each state, in the builds other than the default, and the picture limits in every build
TB_DEPS += $(TB_DIR)/tb_jr_venc_builds.svh
define build_picture
$(eval $(call top_test,$(1)-$(2)-$(3),$(3),+test=builds +case=picture +source=$(1) +size=$(2) \
  +timeout=$(if $(filter 416x240,$(2)),6000000,2000000)))
endef

$(eval $(call build_picture,testsrc2,416x240,b8w1920c2))
$(eval $(call build_picture,mandelbrot,200x120,b8w1920c2))
$(eval $(call build_picture,noise,100x58,b8w1920c2))
$(eval $(call build_picture,mandelbrot,64x64,b8w1920c2))

$(eval $(call build_picture,mandelbrot,416x240,b10w1920c4))
$(eval $(call build_picture,noise,200x120,b10w1920c4))
$(eval $(call build_picture,testsrc2,100x58,b10w1920c4))
$(eval $(call build_picture,testsrc2,64x200,b10w1920c4))

$(eval $(call build_picture,noise,416x240,b8w4096c3))
$(eval $(call build_picture,testsrc2,200x120,b8w4096c3))
$(eval $(call build_picture,mandelbrot,100x58,b8w4096c3))
$(eval $(call build_picture,noise,64x64,b8w4096c3))

OTHER_BUILDS := b8w1920c2 b10w1920c4 b8w4096c3
$(foreach build,$(OTHER_BUILDS),$(eval $(call top_test,jobs-$(build),$(build),+test=jobs +timeout=2000000)))
$(foreach build,$(OTHER_BUILDS),$(eval $(call top_test,abort-states-$(build),$(build),+test=abort-states +timeout=4000000)))
$(foreach build,$(OTHER_BUILDS),$(eval $(call top_test,irq-$(build),$(build),+test=irq +timeout=1000000)))
$(foreach build,$(OTHER_BUILDS),$(eval $(call top_test,ring-thresh-$(build),$(build),+test=ring-thresh +timeout=1000000)))
$(foreach build,$(OTHER_BUILDS),$(eval $(call top_test,unit-en-$(build),$(build),+test=unit-en +timeout=1500000)))
$(foreach build,$(OTHER_BUILDS),$(eval $(call top_test,reset-$(build),$(build),+test=reset +verilator+rand+reset+2 +verilator+seed+7 +timeout=1500000)))
$(foreach build,$(BUILDS),$(eval $(call top_test,limits-$(build),$(build),+test=builds +case=limits +timeout=3000000)))

# The two-lane review cases: allowance drops in coding order, speculation before a 64x64 win,
# early termination beside the 64x64 sums, stage-2 cycles of a winning 64x64 CU and of
# 32x32 CUs, and CTUs whose bins all sit in the last quadrant
$(eval $(call top_test,lanes-order-bits,b10w4096c3,+test=lanes +case=order-bits +bit_allowance=1 +timeout=3000000))
$(eval $(call top_test,lanes-order-coder,b10w4096c3,+test=lanes +case=order-coder +coder_allowance=1 +coder_budget=1000 +timeout=3000000))
$(eval $(call top_test,lanes-spec64,b10w4096c3,+test=lanes +case=spec64 +timeout=3000000))
$(eval $(call top_test,lanes-stop64,b10w4096c3,+test=lanes +case=stop64 +timeout=3000000))
$(eval $(call top_test,lanes-win64-c4,b10w1920c4,+test=lanes +case=win64 +stage2_target +timeout=3000000))
$(eval $(call top_test,lanes-quads32,b10w4096c3,+test=lanes +case=quads32 +stage2_target +timeout=1500000))
$(eval $(call top_test,lanes-quads32-c4,b10w1920c4,+test=lanes +case=quads32 +stage2_target +timeout=1500000))
$(eval $(call top_test,lanes-late-bins,b10w4096c3,+test=lanes +case=late-bins +timeout=1500000))

# One job under each write slave of the memory model: random READY, AWREADY only beside
# WVALID (and with gaps of its own), one write burst at a time, and W taken only after its
# address
AXI_SLAVES := random wait-w one-burst addr-first
$(foreach slave,$(AXI_SLAVES),$(eval $(call top_test,axi-$(slave),b10w4096c3,+test=axi-slave +axi_write=$(slave) +timeout=300000)))
$(foreach slave,$(AXI_SLAVES),$(eval $(call top_test,axi-$(slave)-b8w1920c2,b8w1920c2,+test=axi-slave +axi_write=$(slave) +timeout=300000)))
$(eval $(call top_test,axi-wait-w-gaps,b10w4096c3,+test=axi-slave +axi_write=wait-w +aw_ready=30 +timeout=300000))
$(eval $(call top_test,axi-wait-w-gaps-b8w1920c2,b8w1920c2,+test=axi-slave +axi_write=wait-w +aw_ready=30 +timeout=300000))

# Stream rings of 32 to 256 bytes read as soon as RING_WPTR moves, sizes that are not a
# multiple of 16 over several wraps, rings holding one frame and a few bytes to spare, and a
# ring moved and shrunk below RING_WPTR between frames, then rings that a push must refuse
$(foreach size,32 128 240 256,$(eval $(call top_test,ring-$(size),b10w4096c3,+test=ring +case=stream +ring_size=$(size) +reader_delay=0 +timeout=200000)))
$(eval $(call top_test,ring-240-b8w1920c2,b8w1920c2,+test=ring +case=stream +ring_size=240 +reader_delay=0 +timeout=200000))
$(foreach size,408 1000 1311,$(eval $(call top_test,ring-$(size),b10w4096c3,+test=ring +case=stream +ring_size=$(size) +timeout=200000)))
$(foreach spare,16 24 31,$(eval $(call top_test,ring-frames-$(spare),b10w4096c3,+test=ring +case=frames +ring_spare=$(spare) +timeout=200000)))
$(eval $(call top_test,ring-resize,b10w4096c3,+test=ring +case=resize +ring_size=512 +timeout=200000))
$(eval $(call top_test,ring-refuse,b10w4096c3,+test=ring +case=refuse +timeout=200000))
