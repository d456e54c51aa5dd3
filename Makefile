# Jarosite-VENC build and checks
SHELL := /bin/bash
BUILD ?= build
TOP := jr_venc
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

# Shipped builds: name, BIT_DEPTH, MAX_PIC_WIDTH, RDO_CAND
BUILDS := b10w4096c3 b8w1920c2 b10w1920c4 b8w4096c3
b10w4096c3_PARAMS := 10 4096 3
b8w1920c2_PARAMS  := 8 1920 2
b10w1920c4_PARAMS := 10 1920 4
b8w4096c3_PARAMS  := 8 4096 3
build_gparams = -GBIT_DEPTH=$(word 1,$($(1)_PARAMS)) -GMAX_PIC_WIDTH=$(word 2,$($(1)_PARAMS)) -GRDO_CAND=$(word 3,$($(1)_PARAMS))

VLT_WARN := -Wall -Wno-DECLFILENAME
# Every simulation build counts line, branch and cover-point coverage
COVERAGE_VFLAGS := --coverage-line --coverage-user
# The unit builds compile the simulation code at -O1 and the code that runs once at start-up
# at -O0, which together take about half the CPU time of -O2 for the same run time. Files are
# compiled one by one rather than in groups, so that the compiler cache can tell them apart.
UNIT_OPT_FAST ?= -O1
VLT_SIM = --binary --timing --assert -j 2 --output-groups 0 -O2 -CFLAGS -std=c++17 \
          -MAKEFLAGS "OPT_FAST=$(UNIT_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
          -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_VFLAGS)

# Unit builds compile through ccache when it is installed. A planted fault builds its unit in
# a copy of the tree with the same flags, so it shares the cache (in the main tree's build/)
# and recompiles only the files that its changed line touches.
CCACHE := $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
CCACHE_ENV := OBJCACHE=ccache CCACHE_DIR=$(CCACHE_DIR) CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1 \
  CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
UNIT_CACHE_ENV = $(if $(CCACHE),$(CCACHE_ENV))

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: all ci lint test elab clean mutants mutants-report coverage ci-coverage

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only $(VLT_WARN) rtl/lint.vlt -f rtl/jr_venc.f --top-module $(TOP) $(call build_gparams,$*)
	$(SLANG) -q -f rtl/jr_venc.f --top $(TOP) $(subst -G,-G ,$(call build_gparams,$*))

# make test and make ci hand a list of jobs to dv/run_tests.py, which runs them side by side
# on JOBS cores. A line gives the target, whether it counts as a test or a check, the cores it
# takes, and the targets it waits for: one that must pass, or with a + one that must only have
# ended. The runner starts first the jobs that head the longest chains in dv/job_times.txt.
# A unit test runs as its build and, on that build, one job per bench (or one for the whole).
TB_BUILD_CORES ?= 2
define newline


endef
unit_runs = $(foreach part,$(or $(UNIT_PARTS_$(1)),run),test-unit-$(1)-$(part))
UNIT_RUNS = $(foreach unit,$(UNIT_TESTS),$(call unit_runs,$(unit)))
TEST_TARGETS = $(UNIT_RUNS) test-model $(TOP_TESTS)
test_job = $(1) test $(if $(filter test-model,$(1)),2,1) $(if $(TOP_TEST_BUILD_$(1)),tb-prepare-$(TOP_TEST_BUILD_$(1)))
TEST_JOBS = $(foreach build,$(BUILDS),tb-prepare-$(build) check $(TB_BUILD_CORES)$(newline)) \
  $(foreach unit,$(UNIT_TESTS),unit-build-$(unit) check 1$(newline)$(foreach run,$(call unit_runs,$(unit)),$(run) test 1 unit-build-$(unit)$(newline))) \
  $(foreach target,test-model $(TOP_TESTS),$(call test_job,$(target))$(newline))

# A planted fault waits for its unit's build, whose objects it takes from the compiler cache
MUTANT_UNITS_BY_ID = $(shell python3 scripts/mutants.py units)
mutant_id = $(word 1,$(subst :, ,$(1)))
MUTANT_IDS = $(foreach pair,$(MUTANT_UNITS_BY_ID),$(call mutant_id,$(pair)))
CI_JOBS = $(TEST_JOBS) \
  $(foreach build,$(BUILDS),lint-$(build) check 1$(newline)elab-$(build) check 1$(newline)) \
  $(foreach proof,$(FORMAL_PROOFS),formal-$(proof) check 1$(newline)) \
  $(foreach pair,$(MUTANT_UNITS_BY_ID),mutant-$(call mutant_id,$(pair)) check 1 +unit-build-$(word 2,$(subst :, ,$(pair)))$(newline)) \
  mutants-report check 1 $(addprefix +mutant-,$(MUTANT_IDS))$(newline) \
  ci-coverage check 1 $(addprefix +,$(TEST_TARGETS))
RUN_TESTS = python3 dv/run_tests.py --cores $(JOBS) --results $(BUILD)/results --times dv/job_times.txt \
  $(if $(RECORD_TIMES),--record dv/job_times.txt)

# The job list is written while the recipe is expanded, before any of its lines runs
test:
	$(shell mkdir -p $(BUILD))$(file >$(BUILD)/jobs-test.txt,$(TEST_JOBS))
	$(RUN_TESTS) $(BUILD)/jobs-test.txt

# The continuous-integration command: lint, elab, formal proofs, mutants, every test and the
# coverage of what the tests left, in one run
ci:
	$(shell mkdir -p $(BUILD))$(file >$(BUILD)/jobs-ci.txt,$(CI_JOBS))
	$(RUN_TESTS) $(BUILD)/jobs-ci.txt

# A unit test lives in dv/unit/NAME: files.f lists its sources, tb_NAME is its top.
# unit-build-NAME builds its simulator, which test-unit-NAME then runs. The simulator's own
# make does not know the model library, so the link is always redone.
UNIT_PLUSARGS ?=
unit_run = cd $(BUILD)/unit/$(1) && ./sim +seed=1 $(UNIT_PLUSARGS) $(2)

unit-build-%:
	@mkdir -p $(BUILD)/unit/$*
	@rm -f $(BUILD)/unit/$*/sim $(BUILD)/unit/$*/coverage*.dat
	$(UNIT_CACHE_ENV) $(VERILATOR) $(VLT_SIM) $(UNIT_VFLAGS_$*) -f dv/unit/$*/files.f --top-module tb_$* -Mdir $(BUILD)/unit/$* -o sim >$(BUILD)/unit/$*/build.log 2>&1 || (tail -40 $(BUILD)/unit/$*/build.log; exit 1)

test-unit-%: unit-build-%
	$(call unit_run,$*)

# The jr_recon testbench holds four benches, and each runs alone on one shared build, chosen by
# +bench. Each part writes a coverage file of its own, and make ci runs the parts as jobs that
# wait for the build. A part does not build, so it fails when the build is missing.
UNIT_PARTS_recon := wide narrow two one
SPLIT_UNITS := recon
define unit_part
.PHONY: test-unit-$(1)-$(2)
test-unit-$(1)-$(2):
	@test -x $(BUILD)/unit/$(1)/sim || { echo "$(BUILD)/unit/$(1)/sim is missing, run make unit-build-$(1)"; exit 1; }
	$$(call unit_run,$(1),$(if $(filter run,$(2)),,+bench=$(2) +verilator+coverage+file+coverage-$(2).dat))
endef
$(foreach unit,$(SPLIT_UNITS),$(foreach part,$(UNIT_PARTS_$(unit)),$(eval $(call unit_part,$(unit),$(part)))))
$(foreach unit,$(filter-out $(SPLIT_UNITS),$(UNIT_TESTS)),$(eval $(call unit_part,$(unit),run)))

# Unit tests that take their expected values from the reference model link its library
UNIT_MODEL_FLAGS = -CFLAGS -I$(CURDIR)/dv/model -LDFLAGS "$(CURDIR)/$(MODEL_BUILD)/libjr_model.a -lm -lpthread"
UNIT_VFLAGS_xfm = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_rc = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_rdo_plan = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_cabac = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_cabac_top = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_lf = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_rmd = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_nal = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_pred = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_recon = $(UNIT_MODEL_FLAGS)
UNIT_VFLAGS_rdo = $(UNIT_MODEL_FLAGS)
$(addprefix unit-build-,xfm rc rdo rdo_plan cabac cabac_top lf rmd nal pred recon): model

# Coverage merged over every unit and top-level test that has run
COVERAGE_DIR := $(BUILD)/coverage
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@data="$$(ls $(BUILD)/tb/*/*/coverage.dat $(BUILD)/unit/*/coverage*.dat 2>/dev/null)"; \
	if [ -z "$$data" ]; then echo "coverage: no coverage data, run make test first"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data && \
	verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	python3 scripts/coverage.py --info $(COVERAGE_DIR)/merged.info --dat $(COVERAGE_DIR)/merged.dat \
	  --waivers dv/coverage_waivers.txt --report $(COVERAGE_DIR)/report.txt

# Each miss prints its own check name, and the test runner excuses only the names that
# dv/known_failures.txt lists for ci-coverage
ci-coverage: coverage

include tools/tools.mk
include tools/pnr.mk
include tools/gate.mk
-include dv/model/model.mk
-include dv/tb/tb.mk
include dv/gate/gate.mk
include formal/formal.mk

# One-line RTL faults: the table is drawn once, then each unit's share runs against its test
MUTANT_UNITS ?=
mutants:
	python3 scripts/mutants.py run $(MUTANT_UNITS)

# One row of the table, and the sum of the rows run that way
mutant-%:
	python3 scripts/mutants.py one $*

mutants-report:
	python3 scripts/mutants.py report

# Clock-enable share and power over a set of top-level tests, after make synth
POWER_DIR := $(BUILD)/power
POWER_TESTS := frame-basic="+test=frame +case=basic" \
               frame-416x240="+test=frame +case=416x240 +timeout=1500000" \
               b2b="+test=b2b +timeout=1000000" \
               decision-64="+test=decision +case=64"
.PHONY: clock-enable power

clock-enable: tb-prepare-b10w4096c3
	python3 scripts/clock_enable.py --sim $(BUILD)/tb/b10w4096c3/sim --units $(BUILD)/synth/units.csv \
	  --cases build/cases --out $(POWER_DIR) --jobs 2 $(POWER_TESTS)

power: clock-enable
	python3 scripts/power.py $(BUILD)/synth/$(TOP).v $(POWER_DIR)/enable_share.csv $(POWER_DIR)/units

# Worst-case stage-2 cycles per build, from the cycle model of the schedule
.PHONY: stage2-schedule
stage2-schedule:
	python3 scripts/stage2_schedule.py --search

clean:
	rm -rf $(BUILD)
