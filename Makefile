# ============================================================================
# Makefile
# Lint, tests, elaboration checks and synthesis
# ============================================================================

# The included fragments define rules of their own, so the default is set here
.DEFAULT_GOAL := all

include tools/tools.mk
include dv/mutants/mutants.mk
include tools/netlist.mk
include formal/formal.mk
include dv/simt/simt.mk
include dv/lsu/lsu.mk
include dv/rt/rt.mk
include dv/rt/arith/arith.mk
include dv/coverage/coverage.mk
include dv/coverage/coverage_simt.mk
include dv/coverage/coverage_lsu.mk
include dv/coverage/coverage_rt.mk
include protocol/protocol.mk

BUILD       ?= build
SEED        ?= 1
PYTHON      ?= python3
VENV        := $(BUILD)/venv
RTL_FULL    := rtl/ttc_full.f
RTL_SMALL   := rtl/ttc_small.f
SIMT_FULL   := rtl/ttc_simt_full.f
SIMT_SMALL  := rtl/ttc_simt_small.f
SIMT_PROOF  := rtl/ttc_simt_proof.f
LSU_FULL    := rtl/ttc_lsu_full.f
LSU_SMALL   := rtl/ttc_lsu_small.f
LSU_PROOF   := rtl/ttc_lsu_proof.f
RT_FULL     := rtl/ttc_rt_full.f
RT_SMALL    := rtl/ttc_rt_small.f
RT_PROOF    := rtl/ttc_rt_proof.f
VERILATOR   ?= verilator
SLANG       ?= slang

.PHONY: all ci lint format test elab synth synth-simt synth-lsu formal clean
.PHONY: lint-verilator lint-slang test-units test-top lint-simt elab-simt lint-lsu elab-lsu lint-rt elab-rt

# Units whose own tests pass, and whose mutants CI runs
CI_UNITS    := frontend collect arb spipe wb \
               simt_intake simt_state simt_update simt_select simt_csr \
               lsu_intake lsu_smem lsu_coalesce lsu_track lsu_axi lsu_gather lsu_wb lsu_csr \
               rt_intake rt_fetch rt_trav rt_resp rt_csr rt_box rt_tri rt_fp rt_rcp

all: lint test elab

# Every test and proof writes its own log, so they run side by side
CI_JOBS     ?= $(shell nproc)

ci:
	$(MAKE) lint
	$(MAKE) -j$(CI_JOBS) test
	$(MAKE) elab
	$(MAKE) mutants-ci UNITS="$(CI_UNITS)"
	$(MAKE) coverage COV_JOBS=$(CI_JOBS)
	$(MAKE) -j$(CI_JOBS) formal SBY="sby -j 2"

# ============================================================================
# Lint
# ============================================================================

lint: lint-verilator lint-slang lint-simt lint-lsu lint-rt

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module ttc_top -f $(RTL_FULL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_top -f $(RTL_SMALL)

lint-slang:
	$(SLANG) --quiet --top ttc_top -f $(RTL_FULL)
	$(SLANG) --quiet --top ttc_top -f $(RTL_SMALL)

# SIMT reconvergence unit, both shipped sizes and the proof size
lint-simt:
	$(VERILATOR) --lint-only -Wall --top-module ttc_simt_top -f $(SIMT_FULL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_simt_top -f $(SIMT_SMALL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_simt_top -f $(SIMT_PROOF)
	$(SLANG) --quiet --top ttc_simt_top -f $(SIMT_FULL)
	$(SLANG) --quiet --top ttc_simt_top -f $(SIMT_SMALL)
	$(SLANG) --quiet --top ttc_simt_top -f $(SIMT_PROOF)

# Load-store unit, both shipped sizes and the proof size
lint-lsu:
	$(VERILATOR) --lint-only -Wall --top-module ttc_lsu_top -f $(LSU_FULL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_lsu_top -f $(LSU_SMALL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_lsu_top -f $(LSU_PROOF)
	$(SLANG) --quiet --top ttc_lsu_top -f $(LSU_FULL)
	$(SLANG) --quiet --top ttc_lsu_top -f $(LSU_SMALL)
	$(SLANG) --quiet --top ttc_lsu_top -f $(LSU_PROOF)

# Traversal unit, both shipped sizes and the proof size
lint-rt:
	$(VERILATOR) --lint-only -Wall --top-module ttc_rt_top -f $(RT_FULL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_rt_top -f $(RT_SMALL)
	$(VERILATOR) --lint-only -Wall --top-module ttc_rt_top -f $(RT_PROOF)
	$(SLANG) --quiet --top ttc_rt_top -f $(RT_FULL)
	$(SLANG) --quiet --top ttc_rt_top -f $(RT_SMALL)
	$(SLANG) --quiet --top ttc_rt_top -f $(RT_PROOF)

# Verible keeps the column alignment of ports and connections, and the
# declaration blocks and assertions that it would realign are fenced off.
FORMAT_FLAGS := --indentation_spaces=2 --wrap_spaces=2 --column_limit=100 \
                --assignment_statement_alignment=preserve --case_items_alignment=preserve \
                --class_member_variable_alignment=preserve --distribution_items_alignment=preserve \
                --enum_assignment_statement_alignment=preserve --formal_parameters_alignment=preserve \
                --module_net_variable_alignment=preserve --named_parameter_alignment=preserve \
                --named_port_alignment=preserve --port_declarations_alignment=preserve \
                --struct_union_members_alignment=preserve

format:
	verible-verilog-format --inplace $(FORMAT_FLAGS) rtl/*.sv

# ============================================================================
# Structural check
# ============================================================================

elab: elab-simt elab-lsu elab-rt
	$(call run_elab,$(RTL_FULL),ttc_top,)
	$(call run_elab,$(RTL_SMALL),ttc_top,)

elab-simt:
	$(call run_elab,$(SIMT_FULL),ttc_simt_top,)
	$(call run_elab,$(SIMT_SMALL),ttc_simt_top,)

elab-lsu:
	$(call run_elab,$(LSU_FULL),ttc_lsu_top,)
	$(call run_elab,$(LSU_SMALL),ttc_lsu_top,)

elab-rt:
	$(call run_elab,$(RT_FULL),ttc_rt_top,)
	$(call run_elab,$(RT_SMALL),ttc_rt_top,)

# ============================================================================
# Tests
# ============================================================================

# A run passes when the simulator exits with 0, the log holds the testbench's
# pass line and no error line.
TEST_DIR  := $(BUILD)/test
PASS_LINE := PASS|PASSED|[1-9][0-9]* passed, 0 failed

# sim_test: name, file list, top, seed, extra arguments, pass line if not the
# usual, run function if not run_sim
define sim_test
	@mkdir -p $(TEST_DIR)
	@echo "test $(1)"
	@$(call $(or $(7),run_sim),$(2),$(3),$(4),$(5)) > $(TEST_DIR)/$(1).log 2>&1 \
	  || { tail -n 30 $(TEST_DIR)/$(1).log; echo "FAIL $(1)"; exit 1; }
	@grep -Eq '$(or $(6),$(PASS_LINE))' $(TEST_DIR)/$(1).log \
	  || { tail -n 30 $(TEST_DIR)/$(1).log; echo "FAIL $(1): no pass line"; exit 1; }
	@! grep -Eq '^(ERROR|%Error)' $(TEST_DIR)/$(1).log \
	  || { grep -E '^(ERROR|%Error)' $(TEST_DIR)/$(1).log | head; echo "FAIL $(1)"; exit 1; }
	@grep -E '$(or $(6),$(PASS_LINE))' $(TEST_DIR)/$(1).log | tail -n 2
endef

test: test-units test-top test-simt test-lsu test-lsu-units test-rt test-rt-arith

UNIT_TESTS := frontend-full frontend-small collect-full collect-small \
              arb-full arb-small arb-macros wb-full wb-small csr spipe

.PHONY: $(addprefix test-,$(UNIT_TESTS))

test-units: $(addprefix test-,$(UNIT_TESTS))

test-frontend-full:
	$(call sim_test,frontend-full,dv/frontend/frontend.f,tb_frontend,$(SEED),)
test-frontend-small:
	$(call sim_test,frontend-small,dv/frontend/frontend.f,tb_frontend,$(SEED),+define+TTC_CFG_SMALL)
test-collect-full:
	$(call sim_test,collect-full,dv/collect/collect.f,tb_collect,$(SEED),)
test-collect-small:
	$(call sim_test,collect-small,dv/collect/collect.f,tb_collect,$(SEED),+define+TTC_CFG_SMALL)
test-arb-full:
	$(call sim_test,arb-full,dv/arb/arb.f,tb_arb,$(SEED),)
test-arb-small:
	$(call sim_test,arb-small,dv/arb/arb.f,tb_arb,$(SEED),+define+TTC_CFG_SMALL)
test-arb-macros:
	$(call sim_test,arb-macros,dv/arb/arb.f,tb_arb,$(SEED),+define+TTC_ASAP7_MACROS)
test-wb-full:
	$(call sim_test,wb-full,dv/wb/wb.f,tb_wb,$(SEED),)
test-wb-small:
	$(call sim_test,wb-small,dv/wb/wb.f,tb_wb,$(SEED),+define+TTC_CFG_SMALL)
test-csr:
	$(call sim_test,csr,dv/csr/csr.f,tb_csr,$(SEED),)

# Load-store unit: shared memory and registers alone
LSU_UNIT_TESTS := lsu-smem-full lsu-smem-small lsu-smem-macros lsu-csr-full lsu-csr-small lsu-csr-proof

.PHONY: test-lsu-units $(addprefix test-,$(LSU_UNIT_TESTS))

test-lsu-units: $(addprefix test-,$(LSU_UNIT_TESTS))

test-lsu-smem-full:
	$(call sim_test,lsu-smem-full,dv/lsu/smem/smem.f,tb_lsu_smem,$(SEED),)
test-lsu-smem-small:
	$(call sim_test,lsu-smem-small,dv/lsu/smem/smem.f,tb_lsu_smem,$(SEED),+define+TTC_LSU_CFG_SMALL)
test-lsu-smem-macros:
	$(call sim_test,lsu-smem-macros,dv/lsu/smem/smem_macros.f,tb_lsu_smem,$(SEED),)
test-lsu-csr-full:
	$(call sim_test,lsu-csr-full,dv/lsu/csr/csr.f,tb_lsu_csr,$(SEED),+seed=$(SEED))
test-lsu-csr-small:
	$(call sim_test,lsu-csr-small,dv/lsu/csr/csr.f,tb_lsu_csr,$(SEED),+define+TTC_LSU_CFG_SMALL +seed=$(SEED))
test-lsu-csr-proof:
	$(call sim_test,lsu-csr-proof,dv/lsu/csr/csr.f,tb_lsu_csr,$(SEED),+define+TTC_LSU_CFG_PROOF +seed=$(SEED))

# Target (c): the scalar pipelines against softfloatpy
SPIPE_VECTORS := $(BUILD)/spipe/vectors.hex
SPIPE_PASS    := spipe: 100000 of 100000 vector sets match in mode (ieee|ftz)

$(SPIPE_VECTORS): $(VENV)/.done dv/spipe/gen_vectors.py
	@mkdir -p $(dir $@)
	$(VENV)/bin/python dv/spipe/gen_vectors.py --count 100000 --seed 1 --out $@

test-spipe: $(SPIPE_VECTORS)
	$(call sim_test,spipe,dv/spipe/spipe.f,tb_spipe,$(SEED),+vectors=$(SPIPE_VECTORS),$(SPIPE_PASS))
	@test "$$(grep -Ec '$(SPIPE_PASS)' $(TEST_DIR)/spipe.log)" = 2 \
	  || { echo "FAIL spipe: both subnormal modes must match in full"; exit 1; }

# Top level: directed, random and reset tests
# The proofs' checkers and invariants run in every top-level test
TOP_FILES  := dv/top/top.f -f dv/top/formal_bind.f dv/model/ttc_fp.c
TOP_TESTS  := apb random errors reset zero_mask mem_order compress readers \
              scalar_rate exit_slots launch_release quad0 hazards simd_ports
TOP_TESTS  += peak_rate expand_reader scalar_busy barrier_scalar lane_write reset_traffic relaunch_stale
SMALL_TESTS := random errors reset hazards exit_slots relaunch_stale

TOP_TARGETS := $(addprefix test-top-,$(subst _,-,$(TOP_TESTS))) \
               $(addprefix test-small-,$(subst _,-,$(SMALL_TESTS))) \
               test-top-random-state test-top-scalar-stream

.PHONY: test-top-kernels $(TOP_TARGETS)

test-top: $(TOP_TARGETS) test-top-kernels

define top_rule
test-top-$(subst _,-,$(1)):
	$$(call sim_test,top-$(1),$(TOP_FILES),tb_top,$(SEED),+test=$(1) +seed=$(SEED))
endef
define small_rule
test-small-$(subst _,-,$(1)):
	$$(call sim_test,small-$(1),$(TOP_FILES),tb_top,$(SEED),+define+TTC_CFG_SMALL +test=$(1) +seed=$(SEED))
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rule,$(t))))
$(foreach t,$(SMALL_TESTS),$(eval $(call small_rule,$(t))))

test-top-random-state:
	$(call sim_test,top-random-state,$(TOP_FILES),tb_top,7,+test=random +seed=7,,run_sim_random_state)

test-top-scalar-stream:
	$(call sim_test,top-scalar-stream,$(TOP_FILES),tb_top,$(SEED),+test=trace +seed=$(SEED) +trace=dv/tests/cases/scalar_stream.trace +mode=hint +verbose)

# Kernel traces in every mode, then targets (a) and (b)
KERNELS      := vecadd reduction histogram256 scan transpose
KERNEL_MODES := off hint-ovf hint hintu-comp-ovf hintu-comp

# The testbench reads the mode words hint, hintu, comp and ovf from the name
define kernel_rule
test-kernel-$(1)-$(2):
	$$(call sim_test,kernel-$(1)-$(2),$(TOP_FILES),tb_top,$(SEED),+test=trace +seed=$(SEED) +trace=dv/tests/cases/$(1).trace +mode=$(2) +verbose)
KERNEL_TARGETS += test-kernel-$(1)-$(2)
endef
$(foreach k,$(KERNELS),$(foreach m,$(KERNEL_MODES),$(eval $(call kernel_rule,$(k),$(m)))))

.PHONY: $(KERNEL_TARGETS)

test-top-kernels: $(KERNEL_TARGETS)
	$(PYTHON) dv/top/targets.py $(TEST_DIR) | tee $(TEST_DIR)/targets.txt

# ============================================================================
# Python environment for the test generators
# ============================================================================

$(VENV)/.done: dv/spipe/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/spipe/requirements.txt
	touch $@

# ============================================================================
# Synthesis and proofs, outside CI
# ============================================================================

synth:
	@mkdir -p $(BUILD)/synth
	$(run_synth) $(RTL_FULL) ttc_top $(BUILD)/synth TTC_ASAP7_MACROS > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth/synth.log; exit 1; }
	@$(synth_summary) $(BUILD)/synth

synth-lsu:
	@mkdir -p $(BUILD)/synth_lsu
	$(run_synth_lsu) $(LSU_FULL) ttc_lsu_top $(BUILD)/synth_lsu TTC_ASAP7_MACROS > $(BUILD)/synth_lsu/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth_lsu/synth.log; exit 1; }
	@$(synth_summary) $(BUILD)/synth_lsu

synth-simt:
	@mkdir -p $(BUILD)/synth_simt
	$(run_synth_simt) $(SIMT_FULL) ttc_simt_top $(BUILD)/synth_simt TTC_ASAP7_MACROS > $(BUILD)/synth_simt/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth_simt/synth.log; exit 1; }
	@$(synth_summary) $(BUILD)/synth_simt

# Place and route, unit by unit (make -j2 pnr)
include tools/pnr.mk

clean:
	rm -rf $(BUILD)
