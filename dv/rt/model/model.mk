# ============================================================================
# model.mk
# Traversal test cases and expected responses
# ============================================================================

BUILD              ?= build
PYTHON             ?= python3

RT_MODEL_DIR       := dv/rt/model
RT_MODEL_OUT       := $(BUILD)/rt/cases
RT_MODEL_COMMITTED := dv/tests/cases/rt
RT_MODEL_STAMP     := $(RT_MODEL_OUT)/.generated
RT_MODEL_DEPS      := $(wildcard $(RT_MODEL_DIR)/*.py) \
                      $(wildcard dv/rt/arith/*.py) \
                      $(shell find $(RT_MODEL_COMMITTED) -type f 2>/dev/null)

.PHONY: rt-cases rt-cases-commit rt-cases-exhaustive

# Every case, the stream included, is written into the build folder, and the
# committed cases must match the generator's output byte for byte
rt-cases: $(RT_MODEL_STAMP)

$(RT_MODEL_STAMP): $(RT_MODEL_DEPS)
	@rm -f $@
	@mkdir -p $(RT_MODEL_OUT)
	$(PYTHON) $(RT_MODEL_DIR)/gen_cases.py --out $(RT_MODEL_OUT) --check $(RT_MODEL_COMMITTED) \
	  > $(RT_MODEL_OUT)/summary.txt; status=$$?; cat $(RT_MODEL_OUT)/summary.txt; exit $$status
	@touch $@

# Rewrite the committed cases after a change of the generator or the model
rt-cases-commit:
	$(PYTHON) $(RT_MODEL_DIR)/gen_cases.py --out $(RT_MODEL_COMMITTED) --committed

# Brute force over every reachable triangle, without the distance filter
rt-cases-exhaustive:
	@mkdir -p $(BUILD)/rt/cases_exhaustive
	$(PYTHON) $(RT_MODEL_DIR)/gen_cases.py --out $(BUILD)/rt/cases_exhaustive --exhaustive \
	  > $(BUILD)/rt/cases_exhaustive/summary.txt; status=$$?; \
	  cat $(BUILD)/rt/cases_exhaustive/summary.txt; exit $$status
