# ============================================================================
# pnr.mk
# Place and route runs with gatesyn and laypnr
# ============================================================================

# The runs are the blocks of syn/config.mk, two at a time with make -j2
PNR_RUNS      := $(shell sed -n 's/^ifeq (\$$(PNR_RUN),\(.*\))$$/\1/p' syn/config.mk)
PNR_SIMT_RUNS := $(filter simt_%,$(PNR_RUNS))
PNR_LSU_RUNS  := $(filter lsu_%,$(PNR_RUNS))
PNR_RT_RUNS   := $(filter rt_%,$(PNR_RUNS))
PNR_CORES     ?= 3

.PHONY: pnr pnr-report pnr-simt pnr-simt-report pnr-lsu pnr-lsu-report pnr-rt pnr-rt-report
.PHONY: $(addprefix pnr-,$(PNR_RUNS))

pnr: $(addprefix pnr-,$(PNR_RUNS))
	$(MAKE) --no-print-directory pnr-report

# pnr_report: runs, table
define pnr_report
	@mkdir -p $(BUILD)/pnr
	@$(PYTHON) tools/pnr_report.py --build $(BUILD) $(1) > $(2); \
	  status=$$?; cat $(2); exit $$status
endef

pnr-report:
	$(call pnr_report,$(PNR_RUNS),$(BUILD)/pnr/report.txt)

# The SIMT unit's runs alone
pnr-simt: $(addprefix pnr-,$(PNR_SIMT_RUNS))
	$(MAKE) --no-print-directory pnr-simt-report

pnr-simt-report:
	$(call pnr_report,$(PNR_SIMT_RUNS),$(BUILD)/pnr/report_simt.txt)

# The load-store unit's runs alone
pnr-lsu: $(addprefix pnr-,$(PNR_LSU_RUNS))
	$(MAKE) --no-print-directory pnr-lsu-report

pnr-lsu-report:
	$(call pnr_report,$(PNR_LSU_RUNS),$(BUILD)/pnr/report_lsu.txt)

# The traversal unit's runs alone
pnr-rt: $(addprefix pnr-,$(PNR_RT_RUNS))
	$(MAKE) --no-print-directory pnr-rt-report

pnr-rt-report:
	$(call pnr_report,$(PNR_RT_RUNS),$(BUILD)/pnr/report_rt.txt)

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@mkdir -p $(BUILD)/pnr
	@echo "pnr $*"
	@tools/pnr_run.sh $* $(BUILD) $(PNR_CORES) > $(BUILD)/pnr/$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr/$*.log; echo "FAIL pnr $*"; exit 1; }
