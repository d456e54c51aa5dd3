# Formal proofs: every formal/*.sby runs in build/formal, and any result other
# than a pass (a failure, an error, a timeout or an undecided induction) fails
SBY ?= sby
FORMAL_DIR := build/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))

.PHONY: formal

formal:
	@passed=0; \
	failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory formal-$$proof >/dev/null; then \
	    echo "$$proof: pass ($$((SECONDS - start)) s)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "$$proof: fail ($$((SECONDS - start)) s), see $(FORMAL_DIR)/$$proof.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One proof on its own, as the CI run schedules them. The .sby files name their sources
# relative to build/formal.
formal-%: formal/%.sby
	@mkdir -p $(FORMAL_DIR)
	@if (cd $(FORMAL_DIR) && $(SBY) -f --prefix $* ../../formal/$*.sby >$*.log 2>&1); then \
	  echo "$*: pass"; \
	else \
	  tail -20 $(FORMAL_DIR)/$*.log; echo "$*: fail, see $(FORMAL_DIR)/$*.log"; exit 1; \
	fi
