# ============================================================================
# model.mk
# Traversal test cases and expected responses
# ============================================================================

BUILD           ?= build
PYTHON          ?= python3

RT_MODEL_DIR    := dv/rt/model
RT_CASES        := $(BUILD)/rt/cases
RT_COMMITTED    := dv/tests/cases/rt
RT_CASES_STAMP  := $(RT_CASES)/.generated
RT_CASES_DEPS   := $(wildcard $(RT_MODEL_DIR)/*.py) \
                   $(wildcard dv/rt/arith/*.py) \
                   $(shell find $(RT_COMMITTED) -type f 2>/dev/null)

.PHONY: rt-cases rt-cases-commit rt-cases-exhaustive

# Every case, the stream included, is written into the build folder, and the
# committed cases must match the generator's output byte for byte
rt-cases: $(RT_CASES_STAMP)

$(RT_CASES_STAMP): $(RT_CASES_DEPS)
	@rm -f $@
	@mkdir -p $(RT_CASES)
	$(PYTHON) $(RT_MODEL_DIR)/gen_cases.py --out $(RT_CASES) --check $(RT_COMMITTED) \
	  > $(RT_CASES)/summary.txt; status=$$?; cat $(RT_CASES)/summary.txt; exit $$status
	@touch $@

# Rewrite the committed cases after a change of the generator or the model
rt-cases-commit:
	$(PYTHON) $(RT_MODEL_DIR)/gen_cases.py --out $(RT_COMMITTED) --committed

# Brute force over every reachable triangle, without the distance filter
rt-cases-exhaustive:
	@mkdir -p $(BUILD)/rt/cases_exhaustive
	$(PYTHON) $(RT_MODEL_DIR)/gen_cases.py --out $(BUILD)/rt/cases_exhaustive --exhaustive \
	  > $(BUILD)/rt/cases_exhaustive/summary.txt; status=$$?; \
	  cat $(BUILD)/rt/cases_exhaustive/summary.txt; exit $$status
