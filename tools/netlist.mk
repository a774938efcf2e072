# ============================================================================
# netlist.mk
# Equivalence, gate-level simulation and reset of netlists
# ============================================================================

# Included by the top Makefile, which sets BUILD, PYTHON, SEED and sim_test.
# None of these targets runs in CI.

NETLIST_BUILD   = $(BUILD)/netlist
EQUIV_BUILD     = $(NETLIST_BUILD)/equiv
EQUIV_RESULTS   = $(EQUIV_BUILD)/results.tsv
EQUIV_BUDGET   ?= 1800
EQUIV_THREADS  ?= 2
EQUIV_JOBS     ?= 2
EQUIV_RUN       = $(PYTHON) tools/equiv.py --results $(EQUIV_RESULTS) \
                  --budget $(EQUIV_BUDGET) --threads $(EQUIV_THREADS)

.PHONY: equiv gate-sim gate-reset equiv-fault

# ============================================================================
# Equivalence
# ============================================================================

# Full size, unit by unit, with the register file on its macros. Each unit
# is synthesized on its own with the stage hints, then proved.
EQUIV_UNITS := ibuf warp_sched scoreboard collect bank_arb vrf spipe wb csr counters rst_sync

# The small configuration is proved whole, which also covers the glue of
# the top level.
EQUIV_CASES := $(addprefix equiv-full-,$(subst _,-,$(EQUIV_UNITS))) equiv-small-top

define equiv_unit_rule
equiv-full-$(subst _,-,$(1)):
	@mkdir -p $(EQUIV_BUILD)
	$(EQUIV_RUN) --name full-$(1) --top ttc_$(1) --filelist rtl/ttc_full.f \
	  --define TTC_ASAP7_MACROS --work $(EQUIV_BUILD)/full-$(1)
endef
$(foreach u,$(EQUIV_UNITS),$(eval $(call equiv_unit_rule,$(u))))

# The reset synchronizer drives the clears of the whole block, and the
# control rule refuses it as a clear without a partner of its own in the
# word-level reference, so the rule is off for this case alone.
equiv-small-top:
	@mkdir -p $(EQUIV_BUILD)
	$(EQUIV_RUN) --name small-top --top ttc_top --filelist rtl/ttc_small.f \
	  --job-line 'control_rule: off' --work $(EQUIV_BUILD)/small-top

.PHONY: $(EQUIV_CASES)

# Every case runs, then the table decides. A case without a row of its own
# counts as failed.
equiv:
	@mkdir -p $(EQUIV_BUILD)
	@rm -f $(EQUIV_RESULTS)
	-@$(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) $(EQUIV_CASES)
	@echo "equivalence results:"
	@column -t -s "$$(printf '\t')" $(EQUIV_RESULTS) 2>/dev/null | cut -c1-160 || true
	@test "$$(cut -f1 $(EQUIV_RESULTS) | sort -u | wc -l)" = "$(words $(EQUIV_CASES))" \
	  || { echo "FAIL equiv: $(words $(EQUIV_CASES)) cases, $$(wc -l < $(EQUIV_RESULTS)) results"; exit 1; }
	@! cut -f5 $(EQUIV_RESULTS) | grep -qv '^proved$$' \
	  || { echo "FAIL equiv: not every netlist was proved"; exit 1; }
	@echo "PASS equiv: $(words $(EQUIV_CASES)) netlists proved"

# ============================================================================
# Gate-level simulation
# ============================================================================

# The full-size netlist of make synth, with the platform's cell models and
# the project's model of the RAM macro. Timing checks are off, so the run is
# zero delay and every flop starts unknown.
GATE_NETLIST ?= $(BUILD)/synth/ttc_top.v
GATE_CELLS    = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
                  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

run_gate_sim = $(SIMULATOR) sim -f $(1) $(GATE_NETLIST) $(GATE_CELLS) -nospecify \
               --top $(2) --seed $(3) $(4)

$(GATE_NETLIST):
	$(MAKE) synth

gate-sim: $(GATE_NETLIST)
	$(call sim_test,gate-random,dv/gate/gate_top.f dv/model/ttc_fp.c,tb_top,$(SEED),+test=random +seed=$(SEED),,run_gate_sim)

gate-reset: $(GATE_NETLIST)
	$(call sim_test,gate-reset,dv/gate/gate_reset.f,tb_gate_reset,$(SEED),,PASS gate reset,run_gate_sim)

# ============================================================================
# Planted fault
# ============================================================================

# A deliberate test bug: one AND2 of the status registers' netlist becomes an
# OR2 in a copy, and the check must find the difference. Any other outcome,
# a pass or no answer among them, fails this target.
FAULT_UNIT  := csr
FAULT_BUILD  = $(EQUIV_BUILD)/fault-$(FAULT_UNIT)

equiv-fault:
	@mkdir -p $(EQUIV_BUILD)
	@test -f $(EQUIV_BUILD)/full-$(FAULT_UNIT)/in/net.v \
	  || $(MAKE) --no-print-directory equiv-full-$(subst _,-,$(FAULT_UNIT))
	@mkdir -p $(NETLIST_BUILD)/fault
	$(PYTHON) tools/fault.py --netlist $(EQUIV_BUILD)/full-$(FAULT_UNIT)/in/net.v \
	  --out $(NETLIST_BUILD)/fault/net.v --from-cell AND2x2_ASAP7_75t_R --to-cell OR2x2_ASAP7_75t_R
	@rm -f $(NETLIST_BUILD)/fault/results.tsv
	-$(PYTHON) tools/equiv.py --results $(NETLIST_BUILD)/fault/results.tsv --budget $(EQUIV_BUDGET) \
	  --threads $(EQUIV_THREADS) --name fault-$(FAULT_UNIT) --kind planted --top ttc_$(FAULT_UNIT) \
	  --filelist rtl/ttc_full.f --define TTC_ASAP7_MACROS --netlist $(NETLIST_BUILD)/fault/net.v \
	  --hints $(EQUIV_BUILD)/full-$(FAULT_UNIT)/in/st --work $(FAULT_BUILD)
	@cut -f5,6 $(NETLIST_BUILD)/fault/results.tsv | grep -q '^FAILED (exit 1)' \
	  || { echo "FAIL equiv-fault: the planted fault was not found"; exit 1; }
	@echo "PASS equiv-fault: the planted fault was found"
