# ============================================================================
# arith.mk
# Traversal arithmetic unit tests against the exact model
# ============================================================================

# The Makefile includes this file before it sets its defaults, and the rule
# targets below expand BUILD when they are read, so the same defaults are set here.
BUILD            ?= build
PYTHON           ?= python3

RT_ARITH_DIR     := dv/rt/arith
RT_ARITH_BUILD    = $(BUILD)/rt_arith
RT_ARITH_GEN     := $(RT_ARITH_DIR)/gen_vectors.py
RT_ARITH_MODEL   := $(RT_ARITH_DIR)/rt_arith.py
RT_ARITH_SEED    := 1
RT_ARITH_COUNT   := 100000
RT_ARITH_BEATS   := 20000
RT_ARITH_MESHES  := $(sort $(wildcard dv/tests/cases/rt/meshes/*.mesh))
RT_ARITH_COMMA   := ,

RT_ARITH_TESTS := rcp box box-touch tri tri-small tri-watertight box-rate tri-rate tri-rate-small

.PHONY: test-rt-arith test-rt-arith-model test-rt-arith-rcp-sweep $(addprefix test-rt-arith-,$(RT_ARITH_TESTS))

test-rt-arith: $(addprefix test-rt-arith-,$(RT_ARITH_TESTS))

# ============================================================================
# Vectors, written with a fixed seed
# ============================================================================

$(RT_ARITH_BUILD)/rcp.hex: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) rcp --count $(RT_ARITH_COUNT) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/rcp_sweep.hex: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) rcp-sweep --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/box.hex: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) box --count $(RT_ARITH_COUNT) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/box_touch.hex: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) box-touch --count $(RT_ARITH_COUNT) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/tri.hex: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) tri --count $(RT_ARITH_COUNT) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/watertight.hex: $(RT_ARITH_GEN) $(RT_ARITH_MODEL) $(RT_ARITH_MESHES)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_DIR)/gen_meshes.py --check
	$(PYTHON) $(RT_ARITH_GEN) watertight --meshes $(RT_ARITH_MESHES) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/box_rate.txt: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) box-rate --count $(RT_ARITH_BEATS) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/tri_rate.txt: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) tri-rate --count $(RT_ARITH_BEATS) --seed $(RT_ARITH_SEED) --out $@

$(RT_ARITH_BUILD)/tri_rate_small.txt: $(RT_ARITH_GEN) $(RT_ARITH_MODEL)
	@mkdir -p $(dir $@)
	$(PYTHON) $(RT_ARITH_GEN) tri-rate --count $(RT_ARITH_BEATS) --slots 4 --max-leaf 4 --seed $(RT_ARITH_SEED) --out $@

# ============================================================================
# Tests
# ============================================================================

# The model against the host's binary32 arithmetic, where that applies
test-rt-arith-model:
	$(PYTHON) $(RT_ARITH_MODEL) --self-check 20000 --seed $(RT_ARITH_SEED)

test-rt-arith-rcp: $(RT_ARITH_BUILD)/rcp.hex
	$(call sim_test,rt-arith-rcp,$(RT_ARITH_DIR)/rcp.f,tb_rt_rcp,$(SEED),+vectors=$<,rt-rcp: $(RT_ARITH_COUNT) of $(RT_ARITH_COUNT) cases match)

# Every significand once, outside the aggregate target because of its file size
test-rt-arith-rcp-sweep: $(RT_ARITH_BUILD)/rcp_sweep.hex
	$(call sim_test,rt-arith-rcp-sweep,$(RT_ARITH_DIR)/rcp.f,tb_rt_rcp,$(SEED),+vectors=$< +gap_percent=0 +watchdog=10000000,rt-rcp: 8388608 of 8388608 cases match)

test-rt-arith-box: $(RT_ARITH_BUILD)/box.hex
	$(call sim_test,rt-arith-box,$(RT_ARITH_DIR)/box_core.f,tb_rt_box_core,$(SEED),+vectors=$<,rt-box-core: $(RT_ARITH_COUNT) of $(RT_ARITH_COUNT) cases match)

test-rt-arith-box-touch: $(RT_ARITH_BUILD)/box_touch.hex
	$(call sim_test,rt-arith-box-touch,$(RT_ARITH_DIR)/box_core.f,tb_rt_box_core,$(SEED),+vectors=$< +require_touched,rt-box-core: $(RT_ARITH_COUNT) of $(RT_ARITH_COUNT) cases match$(RT_ARITH_COMMA) [1-9][0-9]* touched boxes$(RT_ARITH_COMMA) 0 rejected)

test-rt-arith-tri: $(RT_ARITH_BUILD)/tri.hex
	$(call sim_test,rt-arith-tri,$(RT_ARITH_DIR)/tri_core.f,tb_rt_tri_core,$(SEED),+vectors=$<,rt-tri-core: $(RT_ARITH_COUNT) of $(RT_ARITH_COUNT) cases match)

# The first-beat buffer has one entry per slot, so the small size runs too
test-rt-arith-tri-small: $(RT_ARITH_BUILD)/tri.hex
	$(call sim_test,rt-arith-tri-small,$(RT_ARITH_DIR)/tri_core.f,tb_rt_tri_core,$(SEED),+define+TTC_RT_CFG_SMALL +vectors=$<,rt-tri-core: $(RT_ARITH_COUNT) of $(RT_ARITH_COUNT) cases match)

test-rt-arith-tri-watertight: $(RT_ARITH_BUILD)/watertight.hex
	$(call sim_test,rt-arith-tri-watertight,$(RT_ARITH_DIR)/tri_core.f,tb_rt_tri_core,$(SEED),+vectors=$< +watertight,rt-tri-core: watertight$(RT_ARITH_COMMA) [1-9][0-9]* of [1-9][0-9]* rays occluded)

test-rt-arith-box-rate: $(RT_ARITH_BUILD)/box_rate.txt
	$(call sim_test,rt-arith-box-rate,$(RT_ARITH_DIR)/box.f,tb_rt_box,$(SEED),+stream=$<,rt-box-rate: $(RT_ARITH_BEATS) of $(RT_ARITH_BEATS) beats at one per cycle)

test-rt-arith-tri-rate: $(RT_ARITH_BUILD)/tri_rate.txt
	$(call sim_test,rt-arith-tri-rate,$(RT_ARITH_DIR)/tri.f,tb_rt_tri,$(SEED),+stream=$<,rt-tri-rate: $(RT_ARITH_BEATS) of $(RT_ARITH_BEATS) beats at one per cycle)

test-rt-arith-tri-rate-small: $(RT_ARITH_BUILD)/tri_rate_small.txt
	$(call sim_test,rt-arith-tri-rate-small,$(RT_ARITH_DIR)/tri.f,tb_rt_tri,$(SEED),+define+TTC_RT_CFG_SMALL +stream=$<,rt-tri-rate: $(RT_ARITH_BEATS) of $(RT_ARITH_BEATS) beats at one per cycle)
