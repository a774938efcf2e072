# ============================================================================
# coverage.mk
# Line, branch and functional coverage in Verilator
# ============================================================================

BUILD        ?= build
PYTHON       ?= python3
VERILATOR    ?= verilator
COV_DIR      := $(BUILD)/coverage
COV_JOBS     ?= 2
COV_LIMIT    ?= 90
COV_SEED     ?= 1

# The C++ compile takes far longer than the runs, so it is not optimized.
# Only the RTL is measured (scope.vlt).
COV_FLAGS    := -j 1 --binary --timing --assert --coverage-line --coverage-user \
                -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
                --x-assign fast --x-initial fast \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                dv/coverage/scope.vlt

# ============================================================================
# Builds
# ============================================================================

# cov_build: name, top, file list and further arguments. A build depends on
# the RTL, the folder of its file list and the models.
COV_SOURCES := $(wildcard rtl/*.sv rtl/*.f dv/models/*.sv dv/common/*.sv) dv/coverage/scope.vlt

define cov_build
$(COV_DIR)/$(1)/V$(2): $(COV_SOURCES) $(wildcard $(dir $(3))*.sv $(dir $(3))*.f) \
  $(if $(findstring dv/top,$(3)),$(wildcard dv/model/*.sv dv/model/*.c))
	@mkdir -p $(COV_DIR)/$(1)
	@echo "coverage build $(1)"
	@$(VERILATOR) $(COV_FLAGS) --top-module $(2) -f $(3) $(4) -Mdir $(COV_DIR)/$(1) \
	  > $(COV_DIR)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/$(1)/build.log; echo "FAIL coverage build $(1)"; exit 1; }
endef

# Unit testbenches at the full size
COV_UNITS := frontend:tb_frontend collect:tb_collect arb:tb_arb wb:tb_wb csr:tb_csr spipe:tb_spipe
cov_unit_name = $(firstword $(subst :, ,$(1)))
cov_unit_top  = $(lastword $(subst :, ,$(1)))

$(foreach u,$(COV_UNITS),$(eval $(call cov_build,unit-$(call cov_unit_name,$(u)),$(call cov_unit_top,$(u)),dv/$(call cov_unit_name,$(u))/$(call cov_unit_name,$(u)).f,)))

# The register file with the macro model instead of the behavioural RAM
$(eval $(call cov_build,unit-arb-macros,tb_arb,dv/arb/arb.f,+define+TTC_ASAP7_MACROS))

# One top-level build at the small size runs every top-level test
$(eval $(call cov_build,top-small,tb_top,dv/top/top.f,+define+TTC_CFG_SMALL dv/model/ttc_fp.c))

# ============================================================================
# Runs
# ============================================================================

# The scalar pipelines take fewer vector sets than their own test, which
# already checks the full set.
COV_VECTORS    := $(COV_DIR)/spipe_vectors.hex
COV_SPIPE_PASS := spipe: ([1-9][0-9]*) of \1 vector sets match in mode ftz

$(COV_VECTORS): $(VENV)/.done dv/spipe/gen_vectors.py
	@mkdir -p $(@D)
	@$(VENV)/bin/python dv/spipe/gen_vectors.py --count 20000 --seed 1 --out $@ > $@.log

# cov_run: run name, build name, top, plusargs. A run counts only with the
# testbench's pass line and no error line, as in the simulator's tests.
define cov_run
$(COV_DIR)/runs/$(1).dat: $(COV_DIR)/$(2)/V$(3) $(5)
	@mkdir -p $(COV_DIR)/runs
	@echo "coverage run $(1)"
	@rm -f $$@
	@$(COV_DIR)/$(2)/V$(3) +verilator+seed+$(COV_SEED) +verilator+coverage+file+$$@.tmp $(4) \
	  > $(COV_DIR)/runs/$(1).log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/runs/$(1).log; echo "FAIL coverage run $(1)"; exit 1; }
	@grep -Eq '$$(or $(6),$$(PASS_LINE))' $(COV_DIR)/runs/$(1).log \
	  || { tail -n 30 $(COV_DIR)/runs/$(1).log; echo "FAIL coverage run $(1): no pass line"; exit 1; }
	@! grep -Eq '(^ERROR|%Error)' $(COV_DIR)/runs/$(1).log \
	  || { grep -E '(^ERROR|%Error)' $(COV_DIR)/runs/$(1).log | head; echo "FAIL coverage run $(1)"; exit 1; }
	@mv $$@.tmp $$@
COV_DATA += $(COV_DIR)/runs/$(1).dat
endef

$(eval $(call cov_run,frontend,unit-frontend,tb_frontend,+seed=$(COV_SEED)))
$(eval $(call cov_run,collect,unit-collect,tb_collect,+seed=$(COV_SEED)))
$(eval $(call cov_run,arb,unit-arb,tb_arb,+seed=$(COV_SEED)))
$(eval $(call cov_run,arb-macros,unit-arb-macros,tb_arb,+seed=$(COV_SEED)))
$(eval $(call cov_run,wb,unit-wb,tb_wb,+seed=$(COV_SEED)))
$(eval $(call cov_run,csr,unit-csr,tb_csr,+seed=$(COV_SEED)))
$(eval $(call cov_run,spipe,unit-spipe,tb_spipe,+seed=$(COV_SEED) +vectors=$(COV_VECTORS),$(COV_VECTORS),$(COV_SPIPE_PASS)))

COV_UNIT_DATA := $(COV_DATA)
COV_DATA      :=

# Every top-level test that runs at the small size. The rate tests need the
# warps of the full size.
COV_TOP_TESTS ?= apb random errors reset zero_mask mem_order compress readers \
                 exit_slots launch_release quad0 hazards simd_ports relaunch_stale
$(foreach t,$(COV_TOP_TESTS),$(eval $(call cov_run,top-small-$(t),top-small,tb_top,+test=$(t) +seed=$(COV_SEED))))

# The random tests draw modes, masks and back-pressure from their seed, and
# a few seeds more reach mode and pool bins that seed 1 leaves empty.
COV_SEEDS ?= 2 3 4 5 6 7 8
$(foreach s,$(COV_SEEDS),$(foreach t,random errors reset,$(eval $(call cov_run,top-small-$(t)-seed$(s),top-small,tb_top,+test=$(t) +seed=$(s)))))

# Hint plus U with compression, flushed subnormals and overflow forbidden is
# one draw in 25, so one random run holds that mode rather than leave it to
# the seeds
$(eval $(call cov_run,top-small-random-hintu-comp-ftz,top-small,tb_top,+test=random +seed=$(COV_SEED) +mode=hintu-comp-ftz))

COV_TOP_DATA := $(COV_DATA)
COV_DATA     :=

# The corner-case and peak-rate tests need the full size. Its build and runs
# take far longer than the rest, so they run outside CI.
$(eval $(call cov_build,top-full,tb_top,dv/top/top.f,dv/model/ttc_fp.c))

COV_FULL_TESTS ?= peak_rate expand_reader scalar_busy barrier_scalar lane_write reset_traffic \
                  scalar_rate
$(foreach t,$(COV_FULL_TESTS),$(eval $(call cov_run,top-full-$(t),top-full,tb_top,+test=$(t) +seed=$(COV_SEED))))

COV_FULL_DATA := $(COV_DATA)

# ============================================================================
# Report
# ============================================================================

.PHONY: coverage coverage-report coverage-top-full

# The SIMT and load-store runs are defined in coverage_simt.mk and
# coverage_lsu.mk, which the Makefile includes after this file and the test
# lists.
coverage:
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory -j$(COV_JOBS) coverage-report

# cov_lsu_report: report file, misses file and sets. Besides the limits, the
# load-store unit fails on a bin that was never hit, unless
# COV_LSU_UNREACHABLE names it.
define cov_lsu_report
$(PYTHON) dv/coverage/report.py --exclude dv/coverage/exclusions.tsv \
  --title "load-store unit" --expect $(COV_LSU_FILES) \
  --limit $(COV_LSU_LIMIT) --misses $(2) $(3) > $(1); status=$$?; \
if [ $$status = 0 ]; then \
  test -f $(2) || status=1; \
  awk '$$1 == "bin" { print $$2 }' $(2) \
    | grep -vxF -e '' $(addprefix -e ,$(COV_LSU_UNREACHABLE)) > $(2).bins; \
  if [ -s $(2).bins ]; then \
    { echo "coverage: FAIL, bins never hit and not listed as unreachable:"; \
      sed 's/^/  /' $(2).bins; } >> $(1); \
    status=1; \
  fi; \
fi; \
test $$status = 0
endef

# cov_rt_report: report file, misses file, sets and the bins that no
# stimulus can reach, as cov_lsu_report for the traversal unit. Its target is
# coverage-rt in coverage_rt.mk.
define cov_rt_report
$(PYTHON) dv/coverage/report.py --exclude dv/coverage/exclusions.tsv \
  --title "traversal unit" --expect $(COV_RT_FILES) \
  --limit $(COV_RT_LIMIT) --misses $(2) $(3) > $(1); status=$$?; \
if [ $$status = 0 ]; then \
  test -f $(2) || status=1; \
  awk '$$1 == "bin" { print $$2 }' $(2) \
    | grep -vxF -e '' $(foreach b,$(4),-e '$(b)') > $(2).bins; \
  if [ -s $(2).bins ]; then \
    { echo "coverage: FAIL, bins never hit and not listed as unreachable:"; \
      sed 's/^/  /' $(2).bins; } >> $(1); \
    status=1; \
  fi; \
fi; \
test $$status = 0
endef

# The operand collector, the SIMT unit and the load-store unit are reported
# and checked apart. All three must pass, and the report holds all three.
coverage-report: $(COV_UNIT_DATA) $(COV_TOP_DATA)
	@$(PYTHON) dv/coverage/report.py --exclude dv/coverage/exclusions.tsv \
	  --title "operand collector" \
	  --limit $(COV_LIMIT) --misses $(COV_DIR)/misses.txt \
	  --set units-full $(COV_UNIT_DATA) \
	  --set top-small $(COV_TOP_DATA) \
	  > $(COV_DIR)/report.txt; collector=$$?; \
	$(PYTHON) dv/coverage/report.py --exclude dv/coverage/exclusions.tsv \
	  --title "SIMT reconvergence unit" --expect $(COV_SIMT_FILES) \
	  --limit $(COV_LIMIT) --misses $(COV_DIR)/misses_simt.txt \
	  --set simt-full $(COV_SIMT_FULL_DATA) \
	  --set simt-small $(COV_SIMT_SMALL_DATA) \
	  --set simt-macros $(COV_SIMT_MACRO_DATA) \
	  >> $(COV_DIR)/report.txt; simt=$$?; \
	$(call cov_lsu_report,$(COV_DIR)/report_lsu.txt,$(COV_DIR)/misses_lsu.txt,$(COV_LSU_SETS)); lsu=$$?; \
	cat $(COV_DIR)/report_lsu.txt >> $(COV_DIR)/report.txt; \
	cat $(COV_DIR)/report.txt; test $$collector = 0 && test $$simt = 0 && test $$lsu = 0

coverage-top-full: $(COV_FULL_DATA)
	@$(PYTHON) dv/coverage/report.py --exclude dv/coverage/exclusions.tsv \
	  --limit 0 --misses $(COV_DIR)/misses_full.txt \
	  --set top-full $(COV_FULL_DATA) \
	  > $(COV_DIR)/report_full.txt; status=$$?; cat $(COV_DIR)/report_full.txt; exit $$status
