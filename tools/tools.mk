# ============================================================================
# tools.mk
# Commands of the team's simulator and synthesis tools
# ============================================================================

SIMULATOR       := poppy
SYNTHESIS       := gatesyn
EQUIVALENCE     := eqcheck

# Simulation: file list, top, seed, extra arguments
run_sim = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) $(4)

# Simulation with a random start state of the design flops
run_sim_random_state = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) \
                       --two-state=random:$(3) --two-state-module ttc_top $(4)

# The same for the traversal unit
run_sim_random_state_rt = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) \
                          --two-state=random:$(3) --two-state-module ttc_rt_top $(4)

# Structural check: latches, loops, undriven and multiply driven nets
run_elab = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches $(3) -f $(1)

# Synthesis of the full design (tools/synth.tcl reads its settings from the environment)
run_synth = $(SYNTHESIS) tools/synth.tcl

# Synthesis of the SIMT unit, whose RAM wrapper maps to the register file macros
SYNTH_SIMT_UNITS := u_rst_sync u_intake u_state u_update u_select u_resp u_csr
run_synth_simt   = SYNTH_MACRO_LIBS=fakeregfile_32x46.lib \
                   SYNTH_UNITS="$(SYNTH_SIMT_UNITS)" $(SYNTHESIS) tools/synth.tcl

# Synthesis summary: cells, slack of the layout estimate, worst path per unit
synth_summary = summary() { grep -E 'FLOW-04[012]' $$1/synth.log && cat $$1/units.rpt; }; summary

# Synthesis of the load-store unit, whose banks map to the single-port macros
SYNTH_LSU_UNITS := u_rst_sync u_intake u_smem u_coalesce u_track u_axi u_gather u_wb u_csr
run_synth_lsu   = SYNTH_MACRO_LIBS=fakeram7_256x32.lib \
                  SYNTH_UNITS="$(SYNTH_LSU_UNITS)" $(SYNTHESIS) tools/synth.tcl

# Synthesis of the traversal unit, whose buffers map to the register file
# macros and whose stack maps to the single-port macros
SYNTH_RT_UNITS := u_rst_sync u_intake u_fetch u_box u_tri u_trav u_resp u_csr
run_synth_rt   = SYNTH_MACRO_LIBS="fakeregfile_32x46.lib fakeram7_256x32.lib" \
                 SYNTH_UNITS="$(SYNTH_RT_UNITS)" $(SYNTHESIS) tools/synth.tcl
