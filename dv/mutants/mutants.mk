# ============================================================================
# mutants.mk
# Mutant table runs for the full table and for CI
# ============================================================================

ifndef run_sim
include tools/tools.mk
endif

BUILD           ?= build
PYTHON          ?= python3
VENV            ?= $(BUILD)/venv
MUTANTS_BUILD   := $(BUILD)/mutants
MUTANTS_VECTORS := $(MUTANTS_BUILD)/spipe_vectors.txt
MUTANTS_JOBS    ?= $(shell nproc)
UNITS           ?=

# The runner fills in the fields for each row
MUTANTS_SIM      = $(call run_sim,{filelist},{top},{seed},{args})
MUTANTS_RUN      = $(PYTHON) dv/mutants/run.py --sim '$(MUTANTS_SIM)' \
                   --vectors $(MUTANTS_VECTORS) --build $(MUTANTS_BUILD) --jobs $(MUTANTS_JOBS) \
                   --rt-cases $(BUILD)/rt/cases --rt-arith $(BUILD)/rt_arith

# The traversal unit's mutant tests read its cases and arithmetic vectors
MUTANTS_RT_INPUTS := rt-cases $(addprefix $(BUILD)/rt_arith/,box.hex tri.hex rcp.hex)

.PHONY: mutants mutants-ci

mutants: $(MUTANTS_VECTORS) $(MUTANTS_RT_INPUTS)
	$(MUTANTS_RUN)

mutants-ci: $(MUTANTS_VECTORS) $(MUTANTS_RT_INPUTS)
	@test -n "$(UNITS)" || { echo "mutants-ci: set UNITS to the units whose tests pass"; exit 1; }
	$(MUTANTS_RUN) --units "$(UNITS)"

$(MUTANTS_VECTORS): $(VENV)/.done dv/spipe/gen_vectors.py
	mkdir -p $(@D)
	$(VENV)/bin/python dv/spipe/gen_vectors.py --count 100000 --seed 1 --out $@ > $@.log
