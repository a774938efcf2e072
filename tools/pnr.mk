# ============================================================================
# pnr.mk
# Place and route runs with gatesyn and laypnr
# ============================================================================

# The runs are the blocks of syn/config.mk, two at a time with make -j2
PNR_RUNS  := $(shell sed -n 's/^ifeq (\$$(PNR_RUN),\(.*\))$$/\1/p' syn/config.mk)
PNR_CORES ?= 3

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_RUNS))

pnr: $(addprefix pnr-,$(PNR_RUNS))
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	@mkdir -p $(BUILD)/pnr
	@$(PYTHON) tools/pnr_report.py --build $(BUILD) $(PNR_RUNS) > $(BUILD)/pnr/report.txt; \
	  status=$$?; cat $(BUILD)/pnr/report.txt; exit $$status

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@mkdir -p $(BUILD)/pnr
	@echo "pnr $*"
	@tools/pnr_run.sh $* $(BUILD) $(PNR_CORES) > $(BUILD)/pnr/$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr/$*.log; echo "FAIL pnr $*"; exit 1; }
