# ============================================================================
# simt.mk
# Tests of the SIMT reconvergence unit
# ============================================================================

SIMT_TB          := dv/simt/simt.f
SIMT_TESTS       := apb random fairness policy_change bssy_waiting yield empty_launch \
                    errors reset_traffic stream first_cycle

# The small size has too few warps to take a request in every cycle
SIMT_SMALL_TESTS := $(filter-out stream,$(SIMT_TESTS))

SIMT_TARGETS     := $(addprefix test-simt-,$(subst _,-,$(SIMT_TESTS))) \
                    $(addprefix test-simt-small-,$(subst _,-,$(SIMT_SMALL_TESTS)))

.PHONY: test-simt $(SIMT_TARGETS)

define simt_rule
test-simt-$(subst _,-,$(1)):
	$$(call sim_test,simt-$(1),$(SIMT_TB),tb_simt,$$(SEED),+test=$(1) +seed=$$(SEED))
endef
define simt_small_rule
test-simt-small-$(subst _,-,$(1)):
	$$(call sim_test,simt-small-$(1),$(SIMT_TB),tb_simt,$$(SEED),+define+TTC_SIMT_CFG_SMALL +test=$(1) +seed=$$(SEED))
endef
$(foreach t,$(SIMT_TESTS),$(eval $(call simt_rule,$(t))))
$(foreach t,$(SIMT_SMALL_TESTS),$(eval $(call simt_small_rule,$(t))))

# The full size with the register file macros behind the RAM wrapper
SIMT_TARGETS += test-simt-macros
.PHONY: test-simt-macros
test-simt-macros:
	$(call sim_test,simt-macros,dv/simt/simt_macros.f,tb_simt,$(SEED),+test=random +seed=$(SEED))

# The random tests also run on fixed seeds of their own, at both sizes
SIMT_SEEDS := 2 3

define simt_seed_rule
.PHONY: test-simt-random-seed$(1) test-simt-small-random-seed$(1)
test-simt-random-seed$(1):
	$$(call sim_test,simt-random-seed$(1),$(SIMT_TB),tb_simt,$(1),+test=random +seed=$(1))
test-simt-small-random-seed$(1):
	$$(call sim_test,simt-small-random-seed$(1),$(SIMT_TB),tb_simt,$(1),+define+TTC_SIMT_CFG_SMALL +test=random +seed=$(1))
endef
$(foreach s,$(SIMT_SEEDS),$(eval $(call simt_seed_rule,$(s))))

SIMT_TARGETS += $(foreach s,$(SIMT_SEEDS),test-simt-random-seed$(s) test-simt-small-random-seed$(s))

# Program tests of the executor
-include dv/simt/programs.mk

test-simt: $(SIMT_TARGETS) test-simt-programs
