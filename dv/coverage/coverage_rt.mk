# ============================================================================
# coverage_rt.mk
# Coverage builds and runs of the traversal unit
# ============================================================================

# The test lists come from dv/rt/rt.mk and the builds and runs from
# coverage.mk, so the Makefile includes this file after both.
ifndef RT_CASE_NAMES
$(error coverage_rt.mk needs the test lists of dv/rt/rt.mk)
endif

COV_RT_LIMIT ?= 90

# ============================================================================
# Builds
# ============================================================================

COV_RT_COVER := -f dv/rt/cover_bind.f

$(eval $(call cov_build,rt-small,tb_rt,dv/rt/rt.f,+define+TTC_RT_CFG_SMALL $(COV_RT_COVER)))

# The full size takes longer to build and run, so it runs outside CI
$(eval $(call cov_build,rt-full,tb_rt,dv/rt/rt.f,$(COV_RT_COVER)))

# ============================================================================
# Runs
# ============================================================================

# The arguments of each test are those of its small-size target in rt.mk.
# Every run needs the cases that the reference model writes.
COV_RT_CASES   = $(RT_CASE_DIR)
COV_RT_STAMP   = $(RT_MODEL_STAMP)

COV_RT_ARGS_errors                 = +test=case +inject=3 +cases=$(COV_RT_CASES)/errors
COV_RT_ARGS_rr01                   = +test=case +mem=rr01 +cases=$(COV_RT_CASES)/rr01
COV_RT_ARGS_rr03_back_to_back      = +test=case +mem=b2b +cases=$(COV_RT_CASES)/rr03_small
COV_RT_ARGS_rr03_far_apart         = +test=case +mem=far +cases=$(COV_RT_CASES)/rr03_small
COV_RT_ARGS_long_leaf              = +test=case +cases=$(COV_RT_CASES)/long_leaf_small
COV_RT_ARGS_reset_traffic          = +test=reset_traffic +cases=$(COV_RT_CASES)/$(RT_CASE_RESET)
COV_RT_ARGS_first_cycle            = +test=first_cycle +cases=$(COV_RT_CASES)/$(RT_CASE_FIRST)
COV_RT_ARGS_resp_backpressure_full = +test=resp_full +cases=$(COV_RT_CASES)/$(RT_CASE_FULL)
COV_RT_ARGS_latency_ar             = +test=latency_ar +cases=$(COV_RT_CASES)/$(RT_CASE_TIMED)
COV_RT_ARGS_latency_node           = +test=latency_node +cases=$(COV_RT_CASES)/$(RT_CASE_TIMED)
COV_RT_ARGS_latency_tri            = +test=latency_tri +cases=$(COV_RT_CASES)/$(RT_CASE_TIMED)
COV_RT_ARGS_setup_rate             = +test=setup_rate +cases=$(COV_RT_CASES)/$(RT_CASE_RATE)
COV_RT_ARGS_apb_refused            = +test=apb_refused +cases=$(COV_RT_CASES)/errors

# The full size holds the same directed tests, with its own cases where the
# outcome depends on the size
COV_RT_FULL_ARGS_rr03_back_to_back = +test=case +mem=b2b +cases=$(COV_RT_CASES)/rr03_full
COV_RT_FULL_ARGS_rr03_far_apart    = +test=case +mem=far +cases=$(COV_RT_CASES)/rr03_full
COV_RT_FULL_ARGS_long_leaf         = +test=case +cases=$(COV_RT_CASES)/long_leaf_full
COV_RT_FULL_ARGS_stream            = +test=stream +cases=$(COV_RT_CASES)/stream

# Each random run takes its seed's scene and the error case
COV_RT_COMMA        := ,
cov_rt_random_cases  = +cases=$(COV_RT_CASES)/random_seed$(1)$(COV_RT_COMMA)$(COV_RT_CASES)/errors

cov_rt_args      = $(or $(COV_RT_ARGS_$(1)),+test=case +cases=$(COV_RT_CASES)/$(1))
cov_rt_full_args = $(or $(COV_RT_FULL_ARGS_$(1)),$(call cov_rt_args,$(1)))

# Every top-level test of the small size, and the random test with seed 2.
# The latency tests time single rays one after another, and the random test
# with seeds 1 and 3 repeats the error case. Together they take half of the
# run time and reach no line, branch or bin that the others leave, so they
# run with the full size outside CI. The longest runs are started first.
COV_RT_TESTS       ?= reset_traffic \
                      $(filter-out latency_ar latency_node latency_tri reset_traffic,\
                        $(RT_CASE_NAMES) $(RT_DIRECTED))
COV_RT_SEEDS       ?= 2
COV_RT_MORE_TESTS  ?= latency_ar latency_node latency_tri
COV_RT_MORE_SEEDS  ?= $(filter-out $(COV_RT_SEEDS),$(RT_SEEDS))
COV_RT_FULL_TESTS  ?= $(RT_CASE_NAMES) $(RT_DIRECTED) stream

COV_DATA :=
$(foreach s,$(COV_RT_SEEDS),$(eval $(call cov_run,rt-small-random-seed$(s),rt-small,tb_rt,\
  +test=random +seed=$(s) $(call cov_rt_random_cases,$(s)),$(COV_RT_STAMP))))
$(foreach t,$(COV_RT_TESTS),$(eval $(call cov_run,rt-small-$(t),rt-small,tb_rt,\
  $(call cov_rt_args,$(t)) +seed=$(COV_SEED),$(COV_RT_STAMP))))
COV_RT_SMALL_DATA := $(COV_DATA)

COV_DATA :=
$(foreach s,$(COV_RT_MORE_SEEDS),$(eval $(call cov_run,rt-small-random-seed$(s),rt-small,tb_rt,\
  +test=random +seed=$(s) $(call cov_rt_random_cases,$(s)),$(COV_RT_STAMP))))
$(foreach t,$(COV_RT_MORE_TESTS),$(eval $(call cov_run,rt-small-$(t),rt-small,tb_rt,\
  $(call cov_rt_args,$(t)) +seed=$(COV_SEED),$(COV_RT_STAMP))))
COV_RT_MORE_DATA := $(COV_DATA)

COV_DATA :=
$(foreach t,$(COV_RT_FULL_TESTS),$(eval $(call cov_run,rt-full-$(t),rt-full,tb_rt,\
  $(call cov_rt_full_args,$(t)) +seed=$(COV_SEED),$(COV_RT_STAMP))))
$(foreach s,$(RT_SEEDS),$(eval $(call cov_run,rt-full-random-seed$(s),rt-full,tb_rt,\
  +test=random +seed=$(s) $(call cov_rt_random_cases,$(s)),$(COV_RT_STAMP))))
COV_RT_FULL_DATA := $(COV_DATA)

COV_DATA :=

# ============================================================================
# Report
# ============================================================================

# Files of the unit that must carry line points. The package holds no
# procedural code, and the top only wiring and assertions.
COV_RT_FILES := $(filter-out rtl/ttc_rt_pkg.sv rtl/ttc_rt_top.sv,$(wildcard rtl/ttc_rt_*.sv)) \
                rtl/ttc_fp_ext_add.sv rtl/ttc_fp_ext_mul.sv rtl/ttc_fp_dot2.sv \
                rtl/ttc_fp_rcp.sv \
                rtl/ttc_rst_sync.sv rtl/ttc_ram_sp.sv rtl/ttc_ram_1r1w.sv \
                rtl/ttc_apb_decode.sv rtl/ttc_counter_bank.sv rtl/ttc_csr_status.sv

# Bins that no stimulus can reach, by their name in the coverage data. Each
# one's reason is given in the verification plan.
COV_RT_UNREACHABLE := \
  $(addprefix cg_rt_end.x_end_root.,occluded_x_empty reference_x_empty memory_x_empty \
    stack_x_empty step_limit_x_empty occluded_x_reserved memory_x_reserved \
    stack_x_reserved step_limit_x_reserved stack_x_leaf step_limit_x_leaf) \
  $(addprefix cg_rt_error.x_fault_position.,rlast_early_x_last rlast_missing_x_first \
    rlast_missing_x_middle) \
  $(addprefix cg_rt_drop.x_place_content.,unknown_id_x_hit at_r_x_hit)

# Hits past the last triangle of a leaf, for leaves of at most $(1) triangles
cov_rt_past_leaf = $(foreach k,$(shell seq 0 $$(($(1) - 2))),\
  $(foreach i,$(shell seq $$(($(k) + 1)) $$(($(1) - 1))),cg_rt_leaf.x_last_position.last[$(k)]_x_hit[$(i)]))

# Triangles per leaf at the small and full sizes, as in ttc_rt_pkg
COV_RT_SMALL_UNREACHABLE := $(COV_RT_UNREACHABLE) $(call cov_rt_past_leaf,4)
COV_RT_FULL_UNREACHABLE  := $(COV_RT_UNREACHABLE) $(call cov_rt_past_leaf,8)

COV_RT_SETS      := --set rt-small $(COV_RT_SMALL_DATA)
COV_RT_FULL_SETS := --set rt-small $(COV_RT_SMALL_DATA) $(COV_RT_MORE_DATA) \
                    --set rt-full $(COV_RT_FULL_DATA)

.PHONY: coverage-rt coverage-rt-full

# The unit is reported and checked apart, and is not yet part of make
# coverage
coverage-rt: $(COV_RT_SMALL_DATA)
	@mkdir -p $(COV_DIR)
	@$(call cov_rt_report,$(COV_DIR)/report_rt.txt,$(COV_DIR)/misses_rt.txt,$(COV_RT_SETS),$(COV_RT_SMALL_UNREACHABLE)); \
	status=$$?; cat $(COV_DIR)/report_rt.txt; exit $$status

coverage-rt-full: $(COV_RT_SMALL_DATA) $(COV_RT_MORE_DATA) $(COV_RT_FULL_DATA)
	@mkdir -p $(COV_DIR)
	@$(call cov_rt_report,$(COV_DIR)/report_rt_full.txt,$(COV_DIR)/misses_rt_full.txt,$(COV_RT_FULL_SETS),$(COV_RT_FULL_UNREACHABLE)); \
	status=$$?; cat $(COV_DIR)/report_rt_full.txt; exit $$status
