# ============================================================================
# programs.mk
# Program tests of the SIMT unit and its efficiency table
# ============================================================================

# ============================================================================
# Programs and limits
# ============================================================================

# diverge32 needs 32 threads, so the small size runs the 8-way version
PROGRAMS_FULL  := nested_if loop_break exit_region spin_lock warpsync_reduce \
                  warpsync_disjoint brx_call diverge32 yield_loop misnested
PROGRAMS_SMALL := $(subst diverge32,diverge8,$(PROGRAMS_FULL))
PROGRAM_POLICIES := 0 1

# Largest fairness limit of both shipped sizes
PROGRAM_LMAX   := 255

# Every program runs at limit 1 and at the largest limit unless listed here.
# At limit 1 every event rotates, and a rotation releases a waiting BSYNC
# early, so the EXIT release of exit_region and the deadlock of misnested
# only happen while no rotation is due. spin_lock needs a rotation for every
# hand-over, up to N x N x L events a warp, so it runs at 1 and at 4.
PROGRAM_LIMITS_exit_region := $(PROGRAM_LMAX)
PROGRAM_LIMITS_misnested   := $(PROGRAM_LMAX)
PROGRAM_LIMITS_spin_lock   := 1 4

program_limits = $(or $(PROGRAM_LIMITS_$(1)),1 $(PROGRAM_LMAX))

# Limit of each program in the efficiency table
program_table_limit = $(lastword $(call program_limits,$(1)))

PROGRAM_FILES := dv/simt/simt.f
PROGRAM_ARGS  := +define+TTC_SIMT_EXEC +test=prog

# ============================================================================
# Test targets
# ============================================================================

# program_case: program, size prefix (empty or small-), policy, limit, defines
define program_case
test-simt-$(2)prog-$(subst _,-,$(1))-p$(3)-l$(4):
	$$(call sim_test,simt-$(2)prog-$(1)-p$(3)-l$(4),$(PROGRAM_FILES),tb_simt,$$(SEED),$(5) \
	  $(PROGRAM_ARGS) +program=$(1) +policy=$(3) +limit=$(4) +seed=$$(SEED))

test-simt-$(2)prog-$(subst _,-,$(1)): test-simt-$(2)prog-$(subst _,-,$(1))-p$(3)-l$(4)
PROGRAM_CASES += test-simt-$(2)prog-$(subst _,-,$(1))-p$(3)-l$(4)
endef

define program_rule
$(foreach p,$(PROGRAM_POLICIES),$(foreach l,$(call program_limits,$(1)),\
  $(eval $(call program_case,$(1),$(2),$(p),$(l),$(3)))))
PROGRAM_TARGETS += test-simt-$(2)prog-$(subst _,-,$(1))
endef

$(foreach n,$(PROGRAMS_FULL),$(eval $(call program_rule,$(n),,)))
$(foreach n,$(PROGRAMS_SMALL),$(eval $(call program_rule,$(n),small-,+define+TTC_SIMT_CFG_SMALL)))

.PHONY: test-simt-programs test-simt-efficiency $(PROGRAM_TARGETS) $(PROGRAM_CASES)

test-simt-programs: $(PROGRAM_TARGETS)

# ============================================================================
# Efficiency table
# ============================================================================

EFFICIENCY_LOGS := $(foreach n,$(PROGRAMS_FULL),$(foreach p,$(PROGRAM_POLICIES),\
                     simt-prog-$(n)-p$(p)-l$(call program_table_limit,$(n))))

test-simt-efficiency: $(foreach n,$(PROGRAMS_FULL),$(foreach p,$(PROGRAM_POLICIES),\
                        test-simt-prog-$(subst _,-,$(n))-p$(p)-l$(call program_table_limit,$(n))))
	$(PYTHON) dv/simt/efficiency.py $(addprefix $(TEST_DIR)/,$(addsuffix .log,$(EFFICIENCY_LOGS))) \
	  | tee $(TEST_DIR)/simt-efficiency.txt

# ============================================================================
# Planted faults against the path checks
# ============================================================================

# Every program case above, as size/program/policy/limit
PATH_FAULT_RUNS  := $(foreach n,$(PROGRAMS_FULL),$(foreach p,$(PROGRAM_POLICIES),\
                      $(foreach l,$(call program_limits,$(n)),full/$(n)/$(p)/$(l)))) \
                    $(foreach n,$(PROGRAMS_SMALL),$(foreach p,$(PROGRAM_POLICIES),\
                      $(foreach l,$(call program_limits,$(n)),small/$(n)/$(p)/$(l))))
PATH_FAULTS_JOBS ?= 3
# Names of the faults to run, every fault when empty
PATH_FAULTS_ONLY ?=

# The script fills in the fields for each run
PATH_FAULTS_SIM   = $(call run_sim,{filelist},{top},{seed},{args})

.PHONY: test-simt-path-faults

test-simt-path-faults:
	$(PYTHON) dv/simt/path_faults.py --sim '$(PATH_FAULTS_SIM)' --filelist $(PROGRAM_FILES) \
	  --runs "$(strip $(PATH_FAULT_RUNS))" --args "$(PROGRAM_ARGS)" \
	  --small-args "+define+TTC_SIMT_CFG_SMALL" --seed $(SEED) \
	  --build $(BUILD)/simt_path_faults --jobs $(PATH_FAULTS_JOBS) --faults "$(PATH_FAULTS_ONLY)"
