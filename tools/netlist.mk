# ============================================================================
# netlist.mk
# Equivalence, gate-level simulation and reset of netlists
# ============================================================================

# Included by the top Makefile, which sets BUILD, PYTHON, SEED and sim_test.
# None of these targets runs in CI.

NETLIST_BUILD   = $(BUILD)/netlist
EQUIV_BUILD     = $(NETLIST_BUILD)/equiv
EQUIV_RESULTS  ?= $(EQUIV_BUILD)/results.tsv
EQUIV_BUDGET   ?= 1800
EQUIV_THREADS  ?= 2
EQUIV_JOBS     ?= 2
EQUIV_RUN       = $(PYTHON) tools/equiv.py --results $(EQUIV_RESULTS) \
                  --budget $(EQUIV_BUDGET) --threads $(EQUIV_THREADS)

.PHONY: equiv gate-sim gate-reset equiv-fault equiv-simt gate-simt gate-simt-routed

# ============================================================================
# Equivalence
# ============================================================================

# equiv proves the routed netlist of every layout run of syn/config.mk. The
# synthesis of each run is repeated with a stage folder for the hints, and
# the reference is written from the same variables, so it reads the same
# sources, defines and top. A run without a routed netlist fails, unless
# EQUIV_ALLOW_SYNTH=1, which proves the run's synthesized netlist instead
# and says so in the table.
PNR_DIR           ?= $(BUILD)/pnr
PNR_SYNTH_TCL     ?= tools/pnr_synth.tcl
EQUIV_ALLOW_SYNTH ?=
EQUIV_RUNS        := $(shell sed -n 's/^ifeq (\$$(PNR_RUN),\(.*\))$$/\1/p' syn/config.mk 2>/dev/null)
EQUIV_ROUTED      := $(addprefix equiv-run-,$(EQUIV_RUNS))

# Runs whose top holds the reset synchronizer prove without the control rule
# (see equiv-small-top below).
EQUIV_TOP_RUNS    ?= top_small simt_small lsu_small rt_small

$(EQUIV_ROUTED): equiv-run-%:
	@mkdir -p $(EQUIV_BUILD)
	$(EQUIV_RUN) --name run-$* --kind routed --pnr-run $* --pnr-dir $(PNR_DIR) \
	  --pnr-synth-tcl $(PNR_SYNTH_TCL) $(if $(filter $*,$(EQUIV_TOP_RUNS)),--job-line 'control_rule: off') \
	  $(if $(EQUIV_ALLOW_SYNTH),--allow-synth) --work $(EQUIV_BUILD)/run-$*

# equiv-synth proves netlists synthesized here: every unit at full size with
# the register file on its macros, and the small configuration whole, which
# also covers the glue of the top level.
EQUIV_UNITS := ibuf warp_sched scoreboard collect bank_arb vrf spipe wb csr counters rst_sync
EQUIV_SYNTH := $(addprefix equiv-full-,$(subst _,-,$(EQUIV_UNITS))) equiv-small-top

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

.PHONY: equiv-synth $(EQUIV_ROUTED) $(EQUIV_SYNTH)

# equiv_all: cases, table. Every case runs, then the table decides. A case without
# a row of its own counts as failed.
define equiv_all
	@mkdir -p $(EQUIV_BUILD)
	@rm -f $(2)
	@test -n "$(1)" || { echo "FAIL equiv: no cases (is syn/config.mk there?)"; exit 1; }
	-@$(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) EQUIV_RESULTS=$(2) $(1)
	@echo "equivalence results:"
	@cut -f1-8 $(2) | column -t -s "$$(printf '\t')"
	@test "$$(cut -f1 $(2) | sort -u | wc -l)" = "$(words $(1))" \
	  || { echo "FAIL equiv: $(words $(1)) cases, $$(wc -l < $(2)) results"; exit 1; }
	@! cut -f5 $(2) | grep -qv '^proved$$' \
	  || { echo "FAIL equiv: not every netlist was proved"; exit 1; }
	@echo "PASS equiv: $(words $(1)) netlists proved, $$(cut -f2 $(2) | grep -c '^routed$$') of them routed"
endef

equiv:
	$(call equiv_all,$(EQUIV_ROUTED),$(EQUIV_BUILD)/routed.tsv)

equiv-synth:
	$(call equiv_all,$(EQUIV_SYNTH),$(EQUIV_BUILD)/synth.tsv)

# ============================================================================
# SIMT unit
# ============================================================================

# equiv-simt proves the routed netlist of every SIMT layout run, and the
# full-size netlist of make synth-simt as it is, with its 60 register file
# macros compared at their pins. That netlist is proved without stage hints,
# and with the control rule off because its top holds the reset synchronizer.
SIMT_NETLIST    ?= $(BUILD)/synth_simt/ttc_simt_top.v
EQUIV_SIMT_RUNS := $(filter simt_%,$(EQUIV_RUNS))
EQUIV_SIMT      := $(addprefix equiv-run-,$(EQUIV_SIMT_RUNS)) equiv-full-simt

$(BUILD)/synth_simt/ttc_simt_top.v:
	$(MAKE) synth-simt

equiv-full-simt: $(SIMT_NETLIST)
	@mkdir -p $(EQUIV_BUILD)
	$(EQUIV_RUN) --name full-simt --top ttc_simt_top --filelist rtl/ttc_simt_full.f \
	  --define TTC_ASAP7_MACROS --macro-lib fakeregfile_32x46.lib --netlist $(SIMT_NETLIST) \
	  --job-line 'control_rule: off' --work $(EQUIV_BUILD)/full-simt

.PHONY: equiv-full-simt

equiv-simt:
	$(call equiv_all,$(EQUIV_SIMT),$(EQUIV_BUILD)/simt.tsv)

# ============================================================================
# Load-store unit
# ============================================================================

# equiv-lsu proves the routed netlist of every load-store unit layout run,
# with the hints of the repeated synthesis as for every routed run. The unit
# tops hold no reset synchronizer and keep the control rule. The whole small
# block lsu_small holds one, so it is in EQUIV_TOP_RUNS.
EQUIV_LSU_RUNS := $(filter lsu_%,$(EQUIV_RUNS))
EQUIV_LSU      := $(addprefix equiv-run-,$(EQUIV_LSU_RUNS))

.PHONY: equiv-lsu

equiv-lsu:
	$(call equiv_all,$(EQUIV_LSU),$(EQUIV_BUILD)/lsu.tsv)

# Small block synthesis
LSU_SMALL_BUILD    = $(BUILD)/synth_lsu_small
LSU_SMALL_NETLIST ?= $(LSU_SMALL_BUILD)/ttc_lsu_top.v

.PHONY: synth-lsu-small lsu-small-netlist

synth-lsu-small:
	@mkdir -p $(LSU_SMALL_BUILD)
	$(run_synth_lsu) $(LSU_FULL) ttc_lsu_top $(LSU_SMALL_BUILD) TTC_LSU_CFG_SMALL TTC_ASAP7_MACROS \
	  > $(LSU_SMALL_BUILD)/synth.log 2>&1 || { tail -n 20 $(LSU_SMALL_BUILD)/synth.log; exit 1; }
	@$(synth_summary) $(LSU_SMALL_BUILD)

# The netlist is made once and kept, so a new one needs make synth-lsu-small
lsu-small-netlist:
	@test -f $(LSU_SMALL_NETLIST) || $(MAKE) --no-print-directory synth-lsu-small

# ============================================================================
# Traversal unit
# ============================================================================

# equiv-rt proves the routed netlist of every traversal layout run, with the
# hints of the repeated synthesis. The whole small block rt_small holds the
# reset synchronizer, so it is in EQUIV_TOP_RUNS.
EQUIV_RT_RUNS := $(filter rt_%,$(EQUIV_RUNS))
EQUIV_RT      := $(addprefix equiv-run-,$(EQUIV_RT_RUNS))

.PHONY: equiv-rt

equiv-rt:
	$(call equiv_all,$(EQUIV_RT),$(EQUIV_BUILD)/rt.tsv)

# Full-size and small block synthesis. The script takes a flat list, so the
# nested list of the extended-format units is expanded first.
RT_SYNTH_BUILD    = $(BUILD)/synth_rt
RT_SMALL_BUILD    = $(BUILD)/synth_rt_small
RT_SMALL_NETLIST ?= $(RT_SMALL_BUILD)/ttc_rt_top.v

# synth_rt: folder, defines
define synth_rt
	@mkdir -p $(1)
	@grep -hE '^rtl/.*\.sv$$' rtl/ttc_fp_ext.f $(RT_FULL) > $(1)/files.f
	$(run_synth_rt) $(1)/files.f ttc_rt_top $(1) $(2) \
	  > $(1)/synth.log 2>&1 || { tail -n 20 $(1)/synth.log; exit 1; }
	@$(synth_summary) $(1)
endef

.PHONY: synth-rt synth-rt-small rt-small-netlist

synth-rt:
	$(call synth_rt,$(RT_SYNTH_BUILD),TTC_ASAP7_MACROS)

synth-rt-small:
	$(call synth_rt,$(RT_SMALL_BUILD),TTC_RT_CFG_SMALL TTC_ASAP7_MACROS)

# The netlist is made once and kept, so a new one needs make synth-rt-small
rt-small-netlist:
	@test -f $(RT_SMALL_NETLIST) || $(MAKE) --no-print-directory synth-rt-small

# ============================================================================
# Gate-level simulation
# ============================================================================

# The full-size netlist of make synth, with the platform's cell models and
# the project's model of the RAM macro. Timing checks are off, so the run is
# zero delay and every flop starts unknown. gate-routed runs the same two
# tests on the routed netlist of the small top level (layout run top_small).
GATE_NETLIST ?= $(BUILD)/synth/ttc_top.v
GATE_DEFINES ?=
GATE_NAME    ?= gate
GATE_ROUTED  ?= $(PNR_DIR)/top_small/final/ttc_top.v
GATE_CELLS    = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
                  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

run_gate_sim = $(SIMULATOR) sim +define+TTC_GATE_NETLIST $(GATE_DEFINES) -f $(1) $(GATE_NETLIST) $(GATE_CELLS) -nospecify \
               --top $(2) --seed $(3) $(4)

.PHONY: gate-routed

$(BUILD)/synth/ttc_top.v:
	$(MAKE) synth

gate-sim: $(GATE_NETLIST)
	$(call sim_test,$(GATE_NAME)-random,dv/gate/gate_top.f dv/model/ttc_fp.c,tb_top,$(SEED),+test=random +seed=$(SEED),,run_gate_sim)

gate-reset: $(GATE_NETLIST)
	$(call sim_test,$(GATE_NAME)-reset,dv/gate/gate_reset.f,tb_gate_reset,$(SEED),,PASS gate reset,run_gate_sim)

gate-routed:
	@test -f $(GATE_ROUTED) || { echo "FAIL gate-routed: no routed netlist $(GATE_ROUTED)"; exit 1; }
	$(MAKE) --no-print-directory gate-sim gate-reset GATE_NETLIST=$(GATE_ROUTED) \
	  GATE_DEFINES=+define+TTC_CFG_SMALL GATE_NAME=gate-routed

# The SIMT unit: the random test of its top-level testbench and its own reset
# test, on the full-size netlist of make synth-simt. gate-simt-routed runs
# both on the routed netlist of the layout run simt_small.
SIMT_GATE_ROUTED ?= $(PNR_DIR)/simt_small/final/ttc_simt_top.v

.PHONY: gate-simt-sim gate-simt-reset

gate-simt-sim gate-simt-reset: GATE_NETLIST = $(SIMT_NETLIST)

gate-simt: gate-simt-sim gate-simt-reset

gate-simt-sim: $(SIMT_NETLIST)
	$(call sim_test,$(GATE_NAME)-simt-random,dv/gate/simt_gate_top.f,tb_simt,$(SEED),+test=random +seed=$(SEED),,run_gate_sim)

gate-simt-reset: $(SIMT_NETLIST)
	$(call sim_test,$(GATE_NAME)-simt-reset,dv/gate/simt_gate_reset.f,tb_simt_gate_reset,$(SEED),,PASS simt gate reset,run_gate_sim)

gate-simt-routed:
	@test -f $(SIMT_GATE_ROUTED) || { echo "FAIL gate-simt-routed: no routed netlist $(SIMT_GATE_ROUTED)"; exit 1; }
	$(MAKE) --no-print-directory gate-simt SIMT_NETLIST=$(SIMT_GATE_ROUTED) \
	  GATE_DEFINES=+define+TTC_SIMT_CFG_SMALL GATE_NAME=gate-routed

# The load-store unit: the random test of its top-level testbench and its
# own reset test, on the small netlist of make synth-lsu-small, with the
# project's model of fakeram7_256x32. gate-lsu-routed runs both on the routed
# netlist of the layout run lsu_small.
LSU_GATE_ROUTED ?= $(PNR_DIR)/lsu_small/final/ttc_lsu_top.v

.PHONY: gate-lsu gate-lsu-sim gate-lsu-reset gate-lsu-routed

gate-lsu-sim gate-lsu-reset: GATE_NETLIST = $(LSU_SMALL_NETLIST)
gate-lsu-sim gate-lsu-reset: GATE_DEFINES = +define+TTC_LSU_CFG_SMALL

gate-lsu: gate-lsu-sim gate-lsu-reset

gate-lsu-sim: lsu-small-netlist
	$(call sim_test,$(GATE_NAME)-lsu-random,dv/gate/lsu_gate_top.f,tb_lsu,$(SEED),+test=random +seed=$(SEED),PASS test=random seed=$(SEED),run_gate_sim)

gate-lsu-reset: lsu-small-netlist
	$(call sim_test,$(GATE_NAME)-lsu-reset,dv/gate/lsu_gate_reset.f,tb_lsu_gate_reset,$(SEED),,PASS lsu gate reset,run_gate_sim)

gate-lsu-routed:
	@test -f $(LSU_GATE_ROUTED) || { echo "FAIL gate-lsu-routed: no routed netlist $(LSU_GATE_ROUTED)"; exit 1; }
	$(MAKE) --no-print-directory gate-lsu LSU_SMALL_NETLIST=$(LSU_GATE_ROUTED) GATE_NAME=gate-routed

# The traversal unit: one case of its top-level testbench and its own reset
# test, on the small netlist of make synth-rt-small, with the project's models
# of both macros. gate-rt-routed runs both on the routed netlist of the layout
# run rt_small.
RT_GATE_ROUTED ?= $(PNR_DIR)/rt_small/final/ttc_rt_top.v
RT_GATE_CASE   ?= closed_mesh

.PHONY: gate-rt gate-rt-sim gate-rt-reset gate-rt-routed

gate-rt-sim gate-rt-reset: GATE_NETLIST = $(RT_SMALL_NETLIST)
gate-rt-sim gate-rt-reset: GATE_DEFINES = +define+TTC_RT_CFG_SMALL

gate-rt: gate-rt-sim gate-rt-reset

gate-rt-sim: rt-small-netlist rt-cases
	$(call sim_test,$(GATE_NAME)-rt-$(RT_GATE_CASE),dv/gate/rt_gate_top.f,tb_rt,$(SEED),+test=case +seed=$(SEED) +cases=$(RT_CASE_DIR)/$(RT_GATE_CASE),PASS test=case seed=$(SEED),run_gate_sim)

gate-rt-reset: rt-small-netlist
	$(call sim_test,$(GATE_NAME)-rt-reset,dv/gate/rt_gate_reset.f,tb_rt_gate_reset,$(SEED),,PASS rt gate reset,run_gate_sim)

gate-rt-routed:
	@test -f $(RT_GATE_ROUTED) || { echo "FAIL gate-rt-routed: no routed netlist $(RT_GATE_ROUTED)"; exit 1; }
	$(MAKE) --no-print-directory gate-rt RT_SMALL_NETLIST=$(RT_GATE_ROUTED) GATE_NAME=gate-routed

# ============================================================================
# Planted fault
# ============================================================================

# A deliberate test bug: in a copy of the routed netlist of one layout run,
# one AND2 becomes an OR2, and make equiv on that copy must find the
# difference (exit 1 of the checker). A pass, no answer or a missing run
# fails this target.
FAULT_RUN   ?= spipe
FAULT_BUILD  = $(NETLIST_BUILD)/fault
FAULT_PNR    = $(FAULT_BUILD)/pnr/$(FAULT_RUN)
FAULT_VARS   = objects/asap7/$(FAULT_RUN)/base
FAULT_SYNTH  = results/asap7/$(FAULT_RUN)/base

equiv-fault:
	@rm -rf $(FAULT_BUILD)
	@mkdir -p $(FAULT_PNR)/final $(FAULT_PNR)/$(FAULT_VARS) $(FAULT_PNR)/$(FAULT_SYNTH)
	@ls $(PNR_DIR)/$(FAULT_RUN)/final/*.v > /dev/null \
	  || { echo "FAIL equiv-fault: run $(FAULT_RUN) has no routed netlist"; exit 1; }
	cp $(PNR_DIR)/$(FAULT_RUN)/$(FAULT_VARS)/vars.sh $(FAULT_PNR)/$(FAULT_VARS)/
	cp $(PNR_DIR)/$(FAULT_RUN)/$(FAULT_SYNTH)/1_2_yosys.v $(FAULT_PNR)/$(FAULT_SYNTH)/
	netlist=$$(ls $(PNR_DIR)/$(FAULT_RUN)/final/*.v) && \
	  $(PYTHON) tools/fault.py --netlist $$netlist --out $(FAULT_PNR)/final/$$(basename $$netlist) \
	    --from-cell AND2x2_ASAP7_75t_R --to-cell OR2x2_ASAP7_75t_R
	-$(MAKE) --no-print-directory equiv EQUIV_RUNS=$(FAULT_RUN) PNR_DIR=$(FAULT_BUILD)/pnr \
	  EQUIV_BUILD=$(FAULT_BUILD)/equiv > $(FAULT_BUILD)/equiv.log 2>&1
	@grep -E '^equiv |^  the designs|^(PASS|FAIL) equiv' $(FAULT_BUILD)/equiv.log
	@grep -q '^FAIL equiv: not every netlist was proved' $(FAULT_BUILD)/equiv.log \
	  && cut -f5 $(FAULT_BUILD)/equiv/routed.tsv | grep -qx 'FAILED (exit 1)' \
	  || { echo "FAIL equiv-fault: make equiv did not find the planted fault"; exit 1; }
	@echo "PASS equiv-fault: make equiv found the planted fault"
