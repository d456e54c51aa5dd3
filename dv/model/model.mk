# Reference model: build, source pictures and the decode check
MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -Wall -Wextra -D_POSIX_C_SOURCE=200809L
MODEL_SOURCES := $(filter-out $(MODEL_DIR)/main.c $(MODEL_DIR)/test_library.c,$(wildcard $(MODEL_DIR)/*.c))
MODEL_OBJECTS := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_SOURCES))
CASES_DIR := build/cases

.PHONY: model model-files sources sources-files test-model model-bdrate model-bdrate-wide

# Tests start in parallel and several of them need the model and the pictures, so both
# are made under a lock
model:
	@mkdir -p $(MODEL_BUILD)
	flock $(MODEL_BUILD).lock $(MAKE) --no-print-directory model-files

model-files: $(MODEL_BUILD)/jr_model $(MODEL_BUILD)/libjr_model.a $(MODEL_BUILD)/test_library

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_DIR)/model.h $(MODEL_DIR)/jr_model.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -c $< -o $@

$(MODEL_BUILD)/libjr_model.a: $(MODEL_OBJECTS)
	ar rcs $@ $^

$(MODEL_BUILD)/jr_model: $(MODEL_BUILD)/main.o $(MODEL_BUILD)/libjr_model.a
	$(MODEL_CC) -o $@ $^ -lm -lpthread

$(MODEL_BUILD)/test_library: $(MODEL_BUILD)/test_library.o $(MODEL_BUILD)/libjr_model.a
	$(MODEL_CC) -o $@ $^ -lm -lpthread

sources:
	@mkdir -p $(CASES_DIR)
	flock $(CASES_DIR).lock $(MAKE) --no-print-directory sources-files

sources-files:
	$(MODEL_DIR)/make_sources.sh $(CASES_DIR)
	python3 dv/tests/cases/make_cases.py $(CASES_DIR)

test-model: model sources
	JOBS=$(JOBS) $(MODEL_DIR)/test_model.sh $(MODEL_BUILD)/jr_model $(CASES_DIR) $(MODEL_BUILD)/test

# Rate of the block's decision against the exhaustive decision, QP 22 to 37.
# MODEL_OPTIONS gives job options to the block's encodes only, for example
# MODEL_OPTIONS="--same-depth 1", and BDRATE_OPTIONS to both encodes; each set of
# options works in its own folder, so two runs can go at once. The exhaustive encodes
# are kept per model binary and BDRATE_OPTIONS, so later runs only encode the tested
# side. BDRATE_BASELINE names the results.json of an earlier run to compare with.
BDRATE_PICTURES := testsrc2_416x240_nv12 mandelbrot_416x240_nv12 testsrc2_200x120_p010 noise_200x120_p010
MODEL_OPTIONS ?=
BDRATE_OPTIONS ?=
model_empty :=
model_space := $(model_empty) $(model_empty)
model_tag = $(subst $(model_space),,$(subst --,-,$(strip $(1))))
BDRATE_WORK := $(MODEL_BUILD)/bdrate$(call model_tag,$(BDRATE_OPTIONS))$(if $(strip $(BDRATE_OPTIONS)),_)$(call model_tag,$(MODEL_OPTIONS))
BDRATE_BASELINE ?=
BDRATE_FLAGS = --model $(MODEL_BUILD)/jr_model --anchor-cache $(MODEL_BUILD)/bdrate_anchor \
	--jobs $(or $(JOBS),1) $(if $(BDRATE_BASELINE),--baseline $(BDRATE_BASELINE)) \
	--options "$(BDRATE_OPTIONS)" --test-options "$(MODEL_OPTIONS)"

model-bdrate: model sources
	python3 $(MODEL_DIR)/bdrate.py $(BDRATE_FLAGS) --work $(BDRATE_WORK) \
		$(addprefix $(CASES_DIR)/,$(addsuffix .yuv,$(BDRATE_PICTURES)))

# The same against a wider set, the four pictures and the test set's other 416x240
# pictures, to tell close options apart. Its figure is not the target's.
BDRATE_WIDE_PICTURES := $(BDRATE_PICTURES) testsrc2_416x240_p010 mandelbrot_416x240_p010 \
	noise_416x240_nv12 noise_416x240_p010

model-bdrate-wide: model sources
	python3 $(MODEL_DIR)/bdrate.py $(BDRATE_FLAGS) --work $(BDRATE_WORK)_wide --measure-only \
		$(addprefix $(CASES_DIR)/,$(addsuffix .yuv,$(BDRATE_WIDE_PICTURES)))
