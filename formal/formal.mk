# ============================================================================
# formal.mk
# SymbiYosys proofs at the small configuration
# ============================================================================

# Included by the top Makefile, which sets BUILD. Each proof runs from its
# own folder, because the .sby files name their sources relative to it. A
# proof passes only when every task ends in PASS, so a failed, unknown,
# timed-out or broken task fails its target. The proofs are independent, so
# make -j runs them side by side.

SBY           ?= sby
FORMAL_BUILD   = $(abspath $(or $(BUILD),build))/formal
FORMAL_PROOFS := arb grant hazard dispatch uniform credit simt-order simt-threads \
                 lsu-order lsu-hazard lsu-smem lsu-progress

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# formal_run: proof folder, .sby name, tasks (all when empty), build folder
# and target name when the proof folder holds more than one proof
define formal_run
	@mkdir -p $(FORMAL_BUILD)/$(or $(4),$(1))
	@echo "formal $(or $(4),$(1)) $(3)"
	@cd formal/$(1) && $(SBY) -f --prefix $(FORMAL_BUILD)/$(or $(4),$(1))/$(2) $(2).sby $(3) \
	  > $(FORMAL_BUILD)/$(or $(4),$(1))/sby.log 2>&1 \
	  || { grep -E 'summary:|DONE' $(FORMAL_BUILD)/$(or $(4),$(1))/sby.log | tail -n 30; \
	       echo "FAIL formal-$(subst _,-,$(or $(4),$(1)))"; exit 1; }
	@grep -E 'DONE|Elapsed clock' $(FORMAL_BUILD)/$(or $(4),$(1))/sby.log
endef

# Single grant and grant bounds of the bank arbiter
formal-arb:
	$(call formal_run,arb,arb,)

# Grant contract that the top-level proofs assume when they cut the arbiter
formal-grant:
	$(call formal_run,grant,grant,prove)

# No RAW, WAR or WAW violation on any register
formal-hazard:
	$(call formal_run,hazard,hazard,prove cover)

# Planted faults of the order proof, each on its own copy of the RTL
.PHONY: formal-hazard-faults
formal-hazard-faults:
	formal/hazard/faults.sh $(FORMAL_BUILD)

# Every issued instruction dispatched exactly once, and within a bound
formal-dispatch:
	$(call formal_run,dispatch,dispatch,prove bound cover reach)

# Planted faults of the dispatch proofs, each on its own copy of the RTL
.PHONY: formal-dispatch-faults
formal-dispatch-faults:
	formal/dispatch/faults.sh $(FORMAL_BUILD)

# A set U bit gives one value in every lane of a read
formal-uniform:
	$(call formal_run,uniform,uniform,prove cover)

# Planted faults of the uniform proof, each on its own copy of the RTL
.PHONY: formal-uniform-faults
formal-uniform-faults:
	formal/uniform/faults.sh $(FORMAL_BUILD)

# Scalar credit returned by the writeback unit within a bound
formal-credit:
	$(call formal_run,credit,credit,prove cover)

# Planted faults of the credit proof, each on its own copy of the RTL
.PHONY: formal-credit-faults
formal-credit-faults:
	formal/credit/faults.sh $(FORMAL_BUILD)

# SIMT unit: one response per accepted request, in order
formal-simt-order:
	$(call formal_run,simt,simt_order,prove,simt_order)

# SIMT unit: group, barrier, progress and fault rules against reference state
formal-simt-threads:
	$(call formal_run,simt,simt_threads,prove cover,simt_threads)

# Planted faults of the SIMT proofs, each on its own copy of the RTL
.PHONY: formal-simt-faults
formal-simt-faults:
	formal/simt/faults.sh $(FORMAL_BUILD)

# Load-store unit: one writeback per load and fence, AXI IDs, entry freeing
formal-lsu-order:
	$(call formal_run,lsu,lsu_order,prove cover,lsu_order)

# Load-store unit: sector order on the AXI port and fence order
formal-lsu-hazard:
	$(call formal_run,lsu,lsu_hazard,prove,lsu_hazard)

# Load-store unit: one access per bank and cycle, passes per instruction
formal-lsu-smem:
	$(call formal_run,lsu,lsu_smem,prove cover,lsu_smem)

# Load-store unit: completion bound of loads and fences and the turns it
# rests on, bounded at depth 12 because the induction does not close
formal-lsu-progress:
	$(call formal_run,lsu,lsu_progress,bmc cover,lsu_progress)

# The k-induction attempt of the completion bound, which fails
.PHONY: formal-lsu-progress-prove
formal-lsu-progress-prove:
	$(call formal_run,lsu,lsu_progress,prove,lsu_progress_prove)

# Planted faults of the load-store unit proofs, each on its own copy of the RTL
.PHONY: formal-lsu-faults
formal-lsu-faults:
	formal/lsu/faults.sh $(FORMAL_BUILD)

# Traversal unit: one response per ray, slots and bursts, beats and visit
# order, by k-induction
.PHONY: formal-rt-prove formal-rt-bmc formal-rt-cover formal-rt-faults
formal-rt-prove:
	$(call formal_run,rt,rt,prove,rt_prove)

# Traversal unit: the same properties from reset to a stated depth
formal-rt-bmc:
	$(call formal_run,rt,rt,bmc,rt_bmc)

# Traversal unit: reachability of the cases the properties are about
formal-rt-cover:
	$(call formal_run,rt,rt,cover,rt_cover)

# Traversal unit: reachability of a leaf hit, pops and a full stack
.PHONY: formal-rt-cover-deep
formal-rt-cover-deep:
	$(call formal_run,rt,rt,deep,rt_deep)

# Planted faults of the traversal unit proofs, each on its own copy of the RTL
formal-rt-faults:
	formal/rt/faults.sh $(FORMAL_BUILD)
