# ============================================================================
# rt.mk
# Top-level tests of the traversal unit
# ============================================================================

# The cases and their expected results are written by the reference model
-include dv/rt/model/model.mk

# The proofs' checkers run in every top-level test
RT_TB         := dv/rt/rt.f -f dv/rt/formal_bind.f
RT_CASE_DIR   = $(BUILD)/rt/cases
RT_SMALL_DEF  := +define+TTC_RT_CFG_SMALL
RT_SEEDS      := 1 2 3
RT_COMMA      := ,
RT_MACRO_TB   := dv/rt/rt.f dv/models/fakeregfile_32x46.sv dv/models/fakeram7_256x32.sv

# Cases of both sizes, each run as it is with random latency, interleaving,
# AR and response backpressure
RT_CASE_NAMES := closed_mesh open_random thin_triangles axis_rays tmin_tmax degenerate \
                 root_kinds stack_limit step_limit step_limit_zero error_order repeated_tags

# Cases of the directed tests and the targets
RT_CASE_RESET := random_seed1
RT_CASE_FIRST := root_kinds
RT_CASE_FULL  := random_seed2
RT_CASE_TIMED  = $(RT_CASE_DIR)/random_seed1$(RT_COMMA)$(RT_CASE_DIR)/stack_limit$(RT_COMMA)$(RT_CASE_DIR)/errors
RT_CASE_RATE  := random_seed3

RT_DIRECTED   := errors rr01 rr03_back_to_back rr03_far_apart long_leaf \
                 reset_traffic first_cycle resp_backpressure_full resp_backpressure_errors \
                 latency_ar latency_node latency_tri setup_rate apb_refused

RT_TARGETS    := $(addprefix test-rt-,$(subst _,-,$(RT_CASE_NAMES) $(RT_DIRECTED))) \
                 $(addprefix test-rt-small-,$(subst _,-,$(RT_CASE_NAMES) $(RT_DIRECTED))) \
                 $(addprefix test-rt-random-seed,$(RT_SEEDS)) \
                 $(addprefix test-rt-small-random-seed,$(RT_SEEDS)) \
                 test-rt-stream test-rt-random-state test-rt-macros-apb-refused

.PHONY: test-rt $(RT_TARGETS)

test-rt: $(RT_TARGETS)

# rt_pair: name, arguments at the full size, arguments at the small size
define rt_pair
test-rt-$(subst _,-,$(1)): rt-cases
	$$(call sim_test,rt-$(1),$(RT_TB),tb_rt,$$(SEED),+seed=$$(SEED) $(2))
test-rt-small-$(subst _,-,$(1)): rt-cases
	$$(call sim_test,rt-small-$(1),$(RT_TB),tb_rt,$$(SEED),$(RT_SMALL_DEF) +seed=$$(SEED) $(3))
endef

# ============================================================================
# Cases
# ============================================================================

$(foreach c,$(RT_CASE_NAMES),$(eval $(call rt_pair,$(c),\
  +test=case +cases=$(RT_CASE_DIR)/$(c),+test=case +cases=$(RT_CASE_DIR)/$(c))))

# Every error kind, with beats of unknown IDs among the traffic
$(eval $(call rt_pair,errors,\
  +test=case +inject=3 +cases=$(RT_CASE_DIR)/errors,\
  +test=case +inject=3 +cases=$(RT_CASE_DIR)/errors))

# Second beats of several IDs in consecutive cycles
$(eval $(call rt_pair,rr01,\
  +test=case +mem=rr01 +cases=$(RT_CASE_DIR)/rr01,\
  +test=case +mem=rr01 +cases=$(RT_CASE_DIR)/rr01))

# An error beat before and after a hitting triangle of one burst
$(eval $(call rt_pair,rr03_back_to_back,\
  +test=case +mem=b2b +cases=$(RT_CASE_DIR)/rr03_full,\
  +test=case +mem=b2b +cases=$(RT_CASE_DIR)/rr03_small))
$(eval $(call rt_pair,rr03_far_apart,\
  +test=case +mem=far +cases=$(RT_CASE_DIR)/rr03_full,\
  +test=case +mem=far +cases=$(RT_CASE_DIR)/rr03_small))

# A hit in the middle of the longest leaf, then the next ray in that slot
$(eval $(call rt_pair,long_leaf,\
  +test=case +cases=$(RT_CASE_DIR)/long_leaf_full,\
  +test=case +cases=$(RT_CASE_DIR)/long_leaf_small))

# ============================================================================
# Random, reset and backpressure tests
# ============================================================================

# Each seed runs its own random scene and the error case, twice each, with
# memory, port and gap modes drawn from the seed

define rt_random_rule
test-rt-random-seed$(1): rt-cases
	$$(call sim_test,rt-random-seed$(1),$(RT_TB),tb_rt,$(1),+test=random +seed=$(1) +cases=$(RT_CASE_DIR)/random_seed$(1)$$(RT_COMMA)$(RT_CASE_DIR)/errors)
test-rt-small-random-seed$(1): rt-cases
	$$(call sim_test,rt-small-random-seed$(1),$(RT_TB),tb_rt,$(1),$(RT_SMALL_DEF) +test=random +seed=$(1) +cases=$(RT_CASE_DIR)/random_seed$(1)$$(RT_COMMA)$(RT_CASE_DIR)/errors)
endef
$(foreach s,$(RT_SEEDS),$(eval $(call rt_random_rule,$(s))))

$(eval $(call rt_pair,reset_traffic,\
  +test=reset_traffic +cases=$(RT_CASE_DIR)/$(RT_CASE_RESET),\
  +test=reset_traffic +cases=$(RT_CASE_DIR)/$(RT_CASE_RESET)))
$(eval $(call rt_pair,first_cycle,\
  +test=first_cycle +cases=$(RT_CASE_DIR)/$(RT_CASE_FIRST),\
  +test=first_cycle +cases=$(RT_CASE_DIR)/$(RT_CASE_FIRST)))
$(eval $(call rt_pair,resp_backpressure_full,\
  +test=resp_full +cases=$(RT_CASE_DIR)/$(RT_CASE_FULL),\
  +test=resp_full +cases=$(RT_CASE_DIR)/$(RT_CASE_FULL)))

# Every slot full with rays that end in the intake among them, so that both
# ends of a cycle meet a response queue that is not empty
$(eval $(call rt_pair,resp_backpressure_errors,\
  +test=resp_full +cases=$(RT_CASE_DIR)/errors,\
  +test=resp_full +cases=$(RT_CASE_DIR)/errors))

# Refused APB accesses after the error case, at both sizes and with the RAMs
# on the macros' simulation models
$(eval $(call rt_pair,apb_refused,\
  +test=apb_refused +cases=$(RT_CASE_DIR)/errors,\
  +test=apb_refused +cases=$(RT_CASE_DIR)/errors))

# The proofs' invariants read the stack RAM's own array by name, which the
# macro build does not have, so this run leaves their checkers out
test-rt-macros-apb-refused: rt-cases
	$(call sim_test,rt-macros-apb-refused,$(RT_MACRO_TB),tb_rt,$(SEED),+define+TTC_ASAP7_MACROS +seed=$(SEED) +test=apb_refused +cases=$(RT_CASE_DIR)/errors)

# The design's flops start from random values before the first reset
test-rt-random-state: rt-cases
	$(call sim_test,rt-random-state,$(RT_TB),tb_rt,7,+test=random +seed=7 +cases=$(RT_CASE_DIR)/random_seed1$(RT_COMMA)$(RT_CASE_DIR)/errors,,run_sim_random_state_rt)

# ============================================================================
# Targets
# ============================================================================

# One ray at a time over a random scene, and over stack and error ends
$(foreach t,latency_ar latency_node latency_tri,$(eval $(call rt_pair,$(t),\
  +test=$(t) +cases=$$(RT_CASE_TIMED),\
  +test=$(t) +cases=$$(RT_CASE_TIMED))))
$(eval $(call rt_pair,setup_rate,\
  +test=setup_rate +cases=$(RT_CASE_DIR)/$(RT_CASE_RATE),\
  +test=setup_rate +cases=$(RT_CASE_DIR)/$(RT_CASE_RATE)))

# The small size has too few slots to keep a 64-cycle memory busy, so the
# stream target runs at the full size only
test-rt-stream: rt-cases
	$(call sim_test,rt-stream,$(RT_TB),tb_rt,$(SEED),+seed=$(SEED) +test=stream +cases=$(RT_CASE_DIR)/stream)
