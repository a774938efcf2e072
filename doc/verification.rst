.. ===========================================================================
.. verification.rst
.. Test plan, cover points and coverage figures
.. ===========================================================================

=============================
Titicaca-OC Verification Plan
=============================

1. Environment
==============

Every unit has a testbench of its own that checks it cycle by cycle against a
reference written for that testbench. The top-level testbench drives the whole
block with models of the fetch side, the barrier unit, the four execution
neighbours and the writeback ports. It checks every dispatch, every scalar
result, the register contents stored back to memory by the programs, the
counters and the error bits against the reference model of ``dv/model``. The
scalar pipelines are checked bit for bit against vectors from softfloatpy.
Expected values come from these references, never from the design.

The testbenches are listed in the following table.

============  ====================================  ============================================
Testbench     Units                                 Reference
============  ====================================  ============================================
tb_frontend   ttc_ibuf, ttc_warp_sched,             Front-end reference model
              ttc_scoreboard, ttc_age_matrix        (tb_frontend_ref.sv)
tb_collect    ttc_collect, ttc_vcu, ttc_scu and     Table of issued instructions and a register
              their pickers                         file model that answers the grants
tb_arb        ttc_bank_arb, ttc_vrf, ttc_ram_sp     Reference allocator, grant rules and bounds
tb_wb         ttc_wb, its queues, lanes and         Write rules of the interface specification
              uniform detector                      (Section 8.2)
tb_csr        ttc_csr, ttc_counters                 Register map, error and counter rules
tb_spipe      ttc_spipe and its FP submodules       softfloatpy vectors
tb_top        ttc_top                               Reference model and neighbour models
============  ====================================  ============================================

The top-level testbench selects its test with ``+test=NAME``, so one build runs
every top-level test. The simulator runs every test of ``make test``. Verilator
runs the same testbenches for line, branch and functional coverage (``make
coverage``, Section 8), because the simulator counts no line or branch
coverage.

2. Tests
========

The tests are listed in the following table by make target. A run passes only
with exit status 0, the testbench's pass line and no error line. The
corner-case and peak-rate targets are described in Section 6.

========================  ====================================================================
Target                    Stimulus
========================  ====================================================================
test-frontend-full        20 cases: decode errors, barrier timing, zero mask, EXIT flush,
                          back-to-back issue, many readers, barrier with scalar work in
                          flight, scalar collectors busy, control and reserved opcodes, launch
                          and release errors, buffer back-pressure, throughput, random phases,
                          reset under traffic. Also at the small size (test-frontend-small)
test-collect-full         Random issue with refused grants, port stalls and scalar credits,
                          directed store and load order, reset in traffic. Also at the small
                          size
test-arb-full             Random and hot-bank requests against the reference allocator, grant
                          bounds, reset in a hot phase. Also at the small size, and with the
                          register file built from the macro model (test-arb-macros)
test-wb-full              Write rules, dropped results, full queues, throughput with and
                          without expansions, random phases, reset. Also at the small size
test-csr                  Reset values, reads and writes, pslverr cases, errors and irq,
                          counters, high-half latch, back-to-back and random accesses, reset
                          under traffic
test-spipe                100,000 operand sets in each subnormal mode, random gaps, a reset
                          with requests in flight
test-top-apb              Register map, unmapped and misaligned addresses, read-only
                          registers, strobes, reserved mode value, address aliasing, wait
                          states
test-top-random           Random programs in random modes, with random back-pressure,
                          latencies, barriers and mode changes at idle points
test-top-errors           Random programs with reserved opcodes and injected decode, launch,
                          release and writeback errors
test-top-reset            Reset in random traffic, then a slot, a launch, writebacks and an
                          APB read in the first cycle after reset
test-top-zero-mask        Zero-mask writers followed by readers and writers of their registers
test-top-mem-order        Store and load of one warp on one bank, and a load by another warp
                          after a barrier
test-top-compress         Compressed values read as vector and scalar, expanded by a one-lane
                          write, read again after a mode change
test-top-readers          Twelve readers of one register in flight with stalled SIMD ports,
                          then a writer of it
test-top-scalar-rate      Scalar-only stream with overflow forbidden and allowed, which must
                          hold a scalar issue in every cycle of a 1,024-cycle window
test-top-exit-slots       EXIT with slots of the same warp behind it, and relaunches
test-top-launch-release   Launches, barriers and releases in the first cycle allowed
test-top-quad0            Every register in bank 0, mostly uniform, full masks
test-top-hazards          Four or five registers per warp, every neighbour ready
test-top-simd-ports       Both SIMD ports ready, and each one stalled in turn
test-top-relaunch-stale   A warp launched again while slots of its previous program arrive,
                          each with a credit: two in its first two cycles, two in one cycle,
                          one beside an issue of the warp and one beside its EXIT, with the
                          other warps idle or running. Checks the cycle of every credit pulse
                          by the credit rule and that the warp ends within 3,000 cycles
test-small-*              random, errors, reset, hazards, exit_slots and relaunch_stale at the
                          small size
test-top-random-state     Random test from a random start state of every flop
test-top-scalar-stream    Scalar stream trace in hint mode
test-top-kernels          Five kernel traces in five modes each, then targets (a) and (b)
formal-arb                Arbiter grant rules and grant bounds, proved (small size)
formal-grant              Grant contract of the arbiter, proved (small size)
formal                    Ordering, exactly-once dispatch and stored U value, bounded (small
                          size)
========================  ====================================================================

3. Features and Rules
=====================

The rules of the interface specification are listed in the following table, by
section, with the tests that check them and the cover points that show that
they were hit. Cover points are named by covergroup and cross or coverpoint of
``dv/top/ttc_tb_cover.sv`` (Section 8.3). "None" means that the rule is checked
by directed stimulus or by a value compare and has no bin of its own.

========  ============================  ==============================  ==========================
Section   Rule                          Tests                           Cover point
========  ============================  ==============================  ==========================
2         Outputs low in reset, any     test-top-reset,                 cg_reset.cp_state,
          port usable in the first      test-top-reset-traffic, unit    cg_first_cycle.cp_port
          cycle after reset             reset phases
3         Valid held with its payload   Hold assertions of ttc_top and  cg_port.x_port_outcome
          until the transfer            the port checker in every
                                        top-level test
4.1       Two slots per cycle, slot 0   test-frontend-full, every       cg_slot.x_slot_same
          older                         top-level test
4.2       Credits, returned one cycle   test-frontend-full,             cg_port.x_port_outcome
          after issue, and the owed     test-top-relaunch-stale, and    (slot bins)
          credits of stale slots        every top-level test, whose
                                        reference model checks every
                                        credit pulse and whose fetch
                                        model fails a slot that holds
                                        a credit and is not taken
4.3       Slot outcomes and their       test-frontend-full,             cg_slot.x_slot_outcome
          order                         test-top-exit-slots,
                                        test-top-errors,
                                        test-top-relaunch-stale
4.4       Warp states, arrive,          test-frontend-full,             cg_warp.cp_event
          release, done                 test-top-launch-release,
                                        test-top-mem-order
5.1, 5.2  Opcode classes and reserved   test-frontend-full,             cg_issue.x_kind_mode,
          encodings                     test-top-errors,                cg_retire.x_what_scal
                                        test-collect-full
5.3, 5.4  Rounding, subnormals, NaN,    test-spipe, scalar results in   cg_spipe.x_kind_rm_ftz
          minimum and maximum,          every top-level test,
          conversions                   test-top-scalar-busy
6.1       One vector and one scalar     test-top-peak-rate,             cg_issue.x_set_path,
          issue per cycle, retire at    test-top-scalar-rate,           cg_retire.x_what_scal
          issue                         test-top-zero-mask,
                                        test-frontend-full
6.1       RAW, WAW and WAR              test-top-hazards,               cg_source.x_mask_u_comp
                                        test-top-readers,
                                        test-frontend-full
6.2       Scalar eligibility, overflow  test-top-scalar-busy,           cg_issue.x_set_path,
          allowed and forbidden         test-frontend-full,             cg_pool.x_pool_ovf,
                                        test-top-random                 cg_stall.x_slot_ovf
6.3       Operands as of the            Reference model in every        cg_source.x_mask_u_comp
          instruction's place in        top-level test,
          program order                 test-collect-full
6.4       SIMD port binding, LSU        test-top-simd-ports,            cg_port.x_port_outcome,
          order, memory before arrive,  test-top-mem-order,             cg_pool.cp_pool
          SFU and LSU caps              test-collect-full
7         Writeback on any port,        test-wb-full, test-top-errors   cg_write.x_result_u_comp,
          results without a pending                                     cg_error.cp_error
          write dropped
8.1       Bank and row mapping          test-arb-full, test-top-quad0   cg_subarray.x_sub_kind
8.2       U write rules, reads that     test-wb-full,                   cg_write.x_result_u_comp,
          follow U                      test-top-compress,              cg_source.x_mask_u_comp,
                                        test-top-expand-reader,         cg_bank.cp_expansion
                                        test-top-kernels
8.3       Activation counts             Counter check at the end of     None (counter values)
                                        every top-level round,
                                        test-top-kernels
9.1       Zero wait states and the      test-top-apb, test-csr          None (directed)
          pslverr cases
9.2       Register map, reset values,   test-top-apb, test-csr,         cg_mode.x_mode
          MODE written only while idle  test-top-random (refused busy
                                        write)
9.3       Counter timing, clear and     test-csr, counter check in      None (counter values)
          high-half latch               every top-level round
10        Errors and interrupt          test-top-errors, test-csr       cg_error.x_error_enabled
11        Grant bounds of 48 and 44     formal-arb, test-arb-full       cg_subarray.x_sub_kind
          cycles                                                        (refused bins)
11        Peak issue rate               test-top-peak-rate,             cg_issue.x_set_path
                                        test-top-scalar-rate
========  ============================  ==============================  ==========================

4. Error Cases
==============

The error cases of the interface specification (Section 10) are listed in the
following table.

==========================  ======================================  ============================
Error                       Tests                                   Cover point
==========================  ======================================  ============================
ERR_DECODE                  test-top-errors, test-top-reset,        cg_error.cp_error (decode),
                            test-frontend-full (decode_errors)      cg_slot.x_slot_outcome
ERR_LAUNCH                  test-top-errors, test-frontend-full     cg_error.cp_error (launch),
                            (launch_release_errors)                 cg_warp.cp_event
ERR_RELEASE                 test-top-errors, test-frontend-full     cg_error.cp_error (barrier)
                            (launch_release_errors)
ERR_OPCODE                  test-top-errors, test-frontend-full     cg_error.cp_error (opcode)
                            (control_and_reserved)
ERR_WB                      test-top-errors, test-wb-full           cg_error.cp_error (wb)
Set and clear in one cycle  test-csr (every error)                  cg_error.cp_at_clear (not
                                                                    hit at the top level,
                                                                    Section 8.4)
==========================  ======================================  ============================

5. Contention Outcomes
======================

The contention outcomes of the interface specification (Section 12) are listed
in the following table.

================================  ====================================  ============================
Case                              Tests                                 Cover point
================================  ====================================  ============================
Both slots name one warp          test-frontend-full, top-level random  cg_slot.x_slot_same
                                  tests
Launch and a slot of the warp     test-frontend-full                    None
Launch while warp_done_o is high  test-top-launch-release,              cg_warp.cp_event
                                  test-frontend-full                    (launch_at_done)
Release as BAR issues             test-frontend-full                    cg_error.cp_error (barrier)
                                  (launch_release_errors)
EXIT and a slot of the warp       test-top-exit-slots,                  cg_warp.cp_event
                                  test-frontend-full,                   (exit_with_slot)
                                  test-top-relaunch-stale (stale slot)
Issue and a stale slot of the     test-top-relaunch-stale               None
warp
Two ready instructions            Every top-level test                  None
Scalar collectors busy            test-top-scalar-busy,                 cg_pool.x_pool_ovf,
                                  test-frontend-full                    cg_stall.x_slot_ovf
Two collectors for SIMD           test-top-simd-ports,                  cg_port.x_port_outcome
                                  test-collect-full
Memory order                      test-top-mem-order,                   cg_port.x_port_outcome (lsu)
                                  test-collect-full
Several writeback ports           test-wb-full, every top-level test    cg_port.x_port_outcome (wb
                                                                        bins)
Reads and writes on a subarray    test-arb-full, test-top-quad0,        cg_subarray.x_sub_kind
                                  test-top-lane-write
Two results, one register         test-top-errors (ERR_WB)              cg_error.cp_error (wb)
MODE write beside a slot          test-top-random (pause and switch)    None
Counter read, clear and event     test-csr                              None
Error and its clear               test-csr                              cg_error.cp_at_clear (not
                                                                        hit, Section 8.4)
================================  ====================================  ============================

6. Corner Cases and Peak Issue Rate
===================================

Each corner case of the requirements has a top-level test of its own, checked
against the reference model. Each test also counts in the testbench that its
case took place, and fails when a count stays at zero. The tests are listed in
the following table. They need the 32 warps of the full size, so the simulator
runs them at the full size only.

========================  ==========================================  ==========================
Target                    Case                                        Cover point
========================  ==========================================  ==========================
test-top-expand-reader    Partial-mask write to a U register while a  cg_write.x_result_u_comp,
                          collector waits to read it, reader in a     cg_bank.cp_expansion
                          vector and in a scalar collector, older
                          and younger than the writer
test-top-scalar-busy      Every scalar collector busy, overflow       cg_pool.x_pool_ovf,
                          allowed and forbidden, in both subnormal    cg_stall.x_slot_ovf,
                          modes                                       cg_issue.x_set_path
test-top-barrier-scalar   Barrier release with scalar work of the     cg_warp.cp_event
                          waiting warps in collectors and pipelines
test-top-lane-write       One-lane scalar read of a quad that a       cg_subarray.x_sub_kind
                          write needs in the same cycle               (flex_write)
test-top-reset-traffic    Reset during an expansion, with every       cg_reset.cp_state
                          vector collector in use and with a full     (expansion bin not hit,
                          writeback queue, then every port in the     Section 8.4),
                          first cycle after reset                     cg_first_cycle.cp_port
test-top-peak-rate        One vector and one scalar issue in every    cg_issue.x_set_path
                          cycle of a 1,024-cycle window (interface
                          specification, Section 11)
========================  ==========================================  ==========================

7. Design Review Findings
=========================

Every finding of the design review is listed in the following table with the
runs that cover it.

======  ========================================================  ==============================
ID      Tests                                                     Cover point
======  ========================================================  ==============================
DR-01   test-top-simd-ports, test-collect-full and -small,        cg_port.x_port_outcome
        formal-dispatch (bounded)
DR-02   test-top-zero-mask, test-frontend-full                    cg_retire.x_what_scal
DR-03   test-top-exit-slots, test-frontend-full                   cg_warp.cp_event
                                                                  (exit_with_slot)
DR-04   test-top-mem-order, test-collect-full                     cg_port.x_port_outcome (lsu)
DR-05   formal-arb, test-arb-full, test-top-quad0,                cg_subarray.x_sub_kind
        test-top-scalar-busy
DR-06   make synth                                                None (timing)
DR-07   test-top-hazards, test-frontend-full, formal-hazard       cg_source.x_slot_u
        (bounded), make synth
DR-08   test-top-scalar-rate, test-top-peak-rate,                 cg_pool.x_pool_ovf,
        test-top-kernels                                          cg_bank.x_bank_flex
DR-09   formal-arb, formal-grant, bounded top-level proofs        None (proofs)
DR-10   test-top-compress, test-top-expand-reader,                cg_write.x_result_u_comp
        formal-uniform (bounded)
DR-11   test-top-readers, test-frontend-full                      None
DR-12   test-top-scalar-rate, test-top-peak-rate                  cg_write.x_source_u
DR-13   test-top-launch-release, test-frontend-full               cg_warp.cp_event
DR-14   test-top-reset, test-top-reset-traffic                    cg_reset.cp_state
DR-15   test-spipe                                                cg_spipe.x_kind_rm_ftz
DR-16   test-top-launch-release and every top-level test          cg_port.x_port_outcome (slot
                                                                  bins)
DR-17   test-top-exit-slots, test-frontend-full                   cg_slot.x_slot_outcome
DR-18   Reference model check in every top-level test,            cg_source.x_slot_u
        test-top-kernels, test-top-expand-reader
======  ========================================================  ==============================

8. Coverage
===========

8.1 Line and Branch Coverage
----------------------------

``make coverage`` builds the unit testbenches at the full size and the
top-level testbench at the small size in Verilator, runs them with seed 1, and
reads Verilator's coverage files with ``dv/coverage/report.py``. The top-level
build runs every top-level test that passes at the small size: apb, random,
errors, reset, zero_mask, mem_order, compress, readers, exit_slots,
launch_release, quad0, hazards, simd_ports and relaunch_stale, the random,
errors and reset tests again with seeds 2 to 8, and the random test once more
in hint-plus-U mode with compression, flushed subnormals and overflow
forbidden, a mode that the drawn seeds may miss. The rate and corner-case tests
need the 32 warps of the full size and run in Verilator only in the separate
full-size run of Section 8.5. The coverage builds leave out the checkers of the
proofs, which the simulator's top-level runs bind in. The same target also
builds and runs the testbenches of the SIMT unit and of the load-store unit,
whose figures are reported and checked apart (Sections 10.7 and 11.6).

Only the RTL is measured, because ``dv/coverage/scope.vlt`` turns coverage off
in the testbench files. A line counts as hit when a statement on it ran. A
branch is each arm of an ``if``, of a ``case`` and of a conditional operator,
the empty ``else`` of an ``if`` included. The run fails below 90% of lines or
of branches, on a missing or unparsed coverage file, on a failing test and on
an exclusion that no longer matches exactly one source line.

Verilator places line points on procedural code only. Continuous assignments
and the functions of ``ttc_pkg`` and ``ttc_fp_pkg`` carry no point, so the
figures cover the 1,514 lines of procedural code of the RTL and say nothing of
the rest. Verilator 5.052 also never counts an ``if`` arm that holds only a
``return`` statement. The two such arms of ``align_limit`` in
``ttc_spipe_fp.sv`` ran, since their ``else`` arms count fewer calls than the
function body does, but they stay among the misses and are not excluded.

The figures are listed in the following table.

===============================  ========================  ====================  ======================
Configuration                    Lines                     Branches              Measured by
===============================  ========================  ====================  ======================
Unit tests, full size            1,490 of 1,490 (100.0%)   565 of 567 (99.6%)    make coverage
Top-level tests, small size      1,486 of 1,497 (99.3%)    557 of 566 (98.4%)    make coverage
Both, the checked figure         1,514 of 1,514 (100.0%)   573 of 577 (99.3%)    make coverage
Corner-case and rate, full size  1,497 of 1,498 (99.9%)    572 of 576 (99.3%)    make coverage-top-full
===============================  ========================  ====================  ======================

The checked row was measured again after the binary32 parts took width
parameters for the traversal unit. The other rows were measured before that
change and were not run again. Two of the four missed branches are arms of
``ttc_fp_lza`` selected by a parameter that the operand collector never sets.

Most of the time of ``make coverage`` goes to the C++ compile of the Verilator
builds. Its wall time, which now includes the SIMT unit, is given in Section
10.10.

8.2 Exclusions
--------------

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with its reason, and
the report fails when a row no longer matches exactly one line. The exclusions
are listed in the following table.

==================  ================================  ==========================================
File                Line                              Reason
==================  ================================  ==========================================
ttc_warp_sched.sv   default of the warp state case    Its four items cover every value of the
                                                      2-bit state, so the default cannot be
                                                      reached
ttc_top.sv          property p_hold                   Failure action of the four dispatch hold
                                                      assertions, which runs only when one of
                                                      them fails
ttc_collect_age.sv  order check of the age matrix     Feeds the a_order assertion, and runs only
                                                      when the allocation order is broken,
                                                      which the assertion would report
==================  ================================  ==========================================

8.3 Functional Cover Points
---------------------------

The covergroups of ``dv/top/ttc_tb_cover.sv`` are bound into every instance of
``ttc_top`` and sample its internal events in both simulators. Verilator's
``get_coverage()`` returns 0, so the bins are read from its coverage files by
``report.py``, and only plain crosses are used. The covergroups are listed in
the following table.

==============  ==============================  ==================================================
Covergroup      Sampled                         Coverpoints and crosses
==============  ==============================  ==================================================
cg_issue        Every issue that does not       Class (INT32, FP32, vector-only, SFU, memory) by
                retire at issue                 MODE.SCAL by MODE.COMP, and scalar-set class by
                                                path (vector, scalar, overflow) by MODE.SCAL
                                                (hint, hint plus U)
cg_retire       Every retire at issue           Zero mask or control by MODE.SCAL
cg_mode         Every issue                     MODE.SCAL by OVF by COMP by FTZ
cg_source       Every issue with a register     Mask kind (full, several quads, one quad, one
                source                          lane) by U of the sources (none, some, all) by
                                                MODE.COMP, and slot by U of the sources
cg_write        Every result taken for writing  Result (uniform, full, several quads, one quad,
                                                one lane) by old U by MODE.COMP, and source (port,
                                                scalar pipeline) by old U
cg_pool         Every cycle in which a pool is  Pool (vector, SFU cap, LSU cap, scalar) by
                full                            MODE.OVF and by MODE.SCAL
cg_stall        Every STALL_VCU and STALL_SCU   Slot by MODE.OVF
                event
cg_subarray     Every subarray in every cycle   Subarray by contention (two fixed reads, read and
                                                write, two writes, read refused, write refused,
                                                flexible read beside a write)
cg_bank         Every bank in every cycle       Expansion read granted, and flexible read placed
                                                in quad 0 or in another quad, by bank
cg_port         Every cycle with a valid on a   Port (SIMD 0 and 1, SFU, LSU, three writeback
                port                            ports, two decode slots) by transfer or stall
cg_slot         Every valid decode slot         Slot by outcome (accepted, waits, dropped with
                                                ERR_DECODE, dropped silently), and slot by both
                                                slots naming one warp
cg_warp         Warp events                     Launch, refused launch, launch in the cycle of
                                                warp_done_o, arrive, release after arrive, release
                                                before arrive, EXIT beside a slot of its warp,
                                                warp done
cg_spipe        Every scalar pipeline request   Operation group by rounding mode by MODE.FTZ
cg_error        Every error event               Error by ERR_ENABLE, and error in the cycle of a
                                                clear of ERR_STATUS
cg_reset        Every fall of rst_ni after the  Block idle or busy, expansion in flight, every
                first reset                     vector collector full, results queued, scalar work
                                                in flight
cg_first_cycle  First cycle after every reset   Decode slot, launch, writeback, APB access
==============  ==============================  ==================================================

8.4 Cover Points Not Reached
----------------------------

The small-size run of ``make coverage`` hits 383 of 407 bins. The full-size run
of Section 8.5 hit 439 of 469 (the full size has 16 subarrays against 8), and
the two together hit 465 of 469, when it was last run, before the instruction
buffer returned the credits of stale slots. The bins that neither run reaches are listed
in the following table with the reason.

========================================  ====================================================
Bins                                      Reason
========================================  ====================================================
cg_error.cp_at_clear (at_clear)           No top-level test puts an error event in the cycle
                                          of an ERR_STATUS clear. The clear race of
                                          test-top-errors drives the release in the access
                                          phase of the clear, and the scheduler registers the
                                          release before ERR_STATUS sees it, so the event
                                          lands one cycle after the clear and the test passes
                                          without the race. test-csr checks the rule at the
                                          unit's ports
cg_pool.x_pool_scal (scalar_x_off)        Cannot occur. With scalarization off nothing issues
                                          on the scalar slot, and the mode changes only while
                                          the block is idle
cg_pool.x_pool_scal (sfu_x_off)           Not reached by the stimulus. No run fills the SFU
                                          cap with scalarization off
cg_reset.cp_state (expansion)             Not shown. test-top-reset-traffic counts a reset as
                                          during an expansion once a result that will expand
                                          has been taken at its port, and resets one or two
                                          cycles later. In the full-size run none of its three
                                          such resets fell within three cycles after a quad-0
                                          read request, so the reset lands before the
                                          expansion starts
========================================  ====================================================

8.5 Corner-Case and Rate Tests at the Full Size
-----------------------------------------------

``make coverage-top-full`` builds the top-level testbench at the full size and
runs the six corner-case and rate tests and test-top-scalar-rate in Verilator,
outside CI. It took 11 minutes 58 seconds of wall time with two jobs, of which
about five for the build. Every run passed, with the same counts and rates as
in the simulator. The peak-rate window held 1,024 of 1,024 cycles with both
slots issuing, each of the four reader cases of test-top-expand-reader was
reached 31 to 34 times, and test-top-reset-traffic counted each of its three
reset cases three times (but see Section 8.4 on the reset during an expansion).
Both rounds of test-top-scalar-rate held a scalar issue in 1,024 of 1,024
cycles. Its line and branch figures are in Section 8.1 and are not part of the
checked figure.

9. Verilator
============

Every unit testbench at the full size, the top-level testbench at the small
size with the 13 tests of Section 8.1, and the top-level testbench at the full
size with the seven tests of Section 8.5 build and pass in Verilator 5.052, and
so does ``tb_simt`` with every run of Section 10.7. No change to the
testbenches was needed for this beyond the one the corner-case tests were
written with. Verilator stops a run at its first ``$error``, where
the simulator counts on, so a failing run in Verilator shows its first error
only. At the full size the top-level testbench runs at about 70 to 150 cycles a
second in the unoptimized coverage build.

10. SIMT Reconvergence Unit
===========================

This section is the test plan of the SIMT reconvergence unit. The datasheet
named here is the Titicaca-OC SIMT Reconvergence Unit Datasheet.

10.1 Environment
----------------

The testbench ``tb_simt`` drives the launch, event, response and APB ports of
``ttc_simt_top``. It compares every response and the cycle in which it is
valid, both ready outputs, ``irq_o``, every register read and every counter
with the transaction-level model of ``dv/simt/ttc_simt_model_pkg.sv``.
Requests come from one agent per warp. A random agent answers each response
with a random event of its group, a stream agent keeps one request in every
cycle, a spin agent runs a lock hand-over, and the program executor of
``dv/simt/ttc_simt_exec_pkg.sv`` runs a control-flow program and checks the
path of every thread and the final memory. A progress monitor checks the
bound of datasheet Section 7.3 on the model and on the unit in every run.

A run passes with the testbench's pass line and no error line. Every test
fails when one of its cases is never reached, and a watchdog stops a run in
which nothing is taken or returned for 4,000 cycles while a request is
outstanding. The test is selected with ``+test=NAME``, so one build runs every
test of its size.

10.2 Tests
----------

The tests are listed in the following table by make target. Every target runs
at the full size and, as ``test-simt-small-*``, at the small size, except
where the table says otherwise.

===========================  ===================================================================
Target                       Stimulus
===========================  ===================================================================
test-simt-apb                Reset values, read-write fields with junk in the other bits,
                             read-only, unmapped and misaligned addresses, partial strobes, a
                             zero fairness limit, an error set in the cycle of its clear, and
                             the counters
test-simt-random             Eight phases of random traffic over both policies and the limits
                             1, 2, 3, 7, 16 and the maximum, with random response back-pressure
                             and requests that fail their checks, then a response queue filled
                             behind a stalled port
test-simt-fairness           Spin agents on four warps at the limits 1 and the maximum under
                             both policies, with the longest wait of a thread against N x L
test-simt-policy-change      CTRL writes every 3 to 30 cycles under random traffic
test-simt-bssy-waiting       BSSY on a barrier with waiting threads in four outcomes, then
                             random traffic rich in BSSY and BSYNC
test-simt-yield              Rotations by YIELD worked by hand, then random traffic rich in
                             YIELD
test-simt-empty-launch       Empty launches on every warp, a launch in the last busy cycle of
                             its warp, then random traffic with 30% empty launches
test-simt-errors             Every error case under traffic on half of the warps, each error
                             alone with its warp field and interrupt, an event in the last
                             busy cycle, and two errors in and around one cycle
test-simt-reset-traffic      Six resets under traffic, with responses queued or passes in
                             flight, then a request on every port in the first cycle after
test-simt-stream             One request per cycle for 2,000 events, each response 6 cycles
                             after its request. Full size only
test-simt-first-cycle        Launch, event and APB access in the first cycle after each of
                             three resets
test-simt-macros             test-simt-random with the register file macros behind the RAM
                             wrapper. Full size only
test-simt-prog-NAME-pP-lL    Program NAME under policy P at fairness limit L, on up to four
                             warps at once (Section 10.3)
test-simt-path-faults        The programs without the model, on copies of the RTL that each
                             hold one deliberate test bug, to show that each form of path
                             check fails on at least one
===========================  ===================================================================

10.3 Programs
-------------

Every program runs under both policies at the limits 1 and 255, except
exit_region and misnested, which run at 255 only, and spin_lock, which runs at
1 and 4. At limit 1 every event rotates, which releases a waiting BSYNC early,
so the EXIT release of exit_region and the deadlock of misnested only happen at
the largest limit. The small size runs diverge8 in place of diverge32. The
programs are listed in the following table. A path check compares each
thread's path with the path it takes when run alone. A shared check, for
programs whose threads communicate, checks mutual exclusion, one entry per
thread, the final memory and the paths with spin iterations collapsed.

===================  ===========================================================  ==========
Program              Control flow                                                 Check
===================  ===========================================================  ==========
nested_if            Nested if-else on three bits of a per-thread value           Path
loop_break           Two nested loops with per-thread trip counts, left by BREAK  Path
exit_region          Threads that exit inside a region release the others' BSYNC  Path
spin_lock            Spin lock taken inside a BSSY/BSYNC region, released after   Shared
                     the BSYNC
warpsync_reduce      Tree reduction over the warp with WARPSYNC between steps     Shared
warpsync_disjoint    Two disjoint WARPSYNC sets split by BRX, with a flag from    Shared
                     one set to the other
brx_call             Calls and returns through BRX with per-thread targets        Path
diverge32            32-way BRX to one block per way, then a BRA tree over the    Path
                     bits of the way
yield_loop           YIELD in a loop with per-thread trip counts                  Path
misnested            Two regions whose BSYNCs each half of the warp reaches in    Fault
                     the other order
===================  ===========================================================  ==========

10.4 Features and Rules
-----------------------

The rules of the datasheet are listed in the following table by datasheet
section, with the tests that check them and the cover points that show that they were hit. Cover
points are named by covergroup and cross or coverpoint of
``dv/simt/ttc_simt_cover.sv`` (Section 10.6). "Every test" means every run
with the model. "None" means that the rule is checked by a directed sequence
or a compare and has no bin of its own.

========  ==============================  ============================  ==============================
Section   Rule                            Tests                         Cover point
========  ==============================  ============================  ==============================
2         Outputs low in reset, every     test-simt-reset-traffic,      cg_simt_reset.cp_state,
          port usable in the first        test-simt-first-cycle         cg_simt_first_cycle.cp_port
          cycle, reset frees every warp
          and drops every pass
3, 4.1    Response held until taken,      Every test (hold assertion    cg_simt_held.cp_port,
          readies low while passes and    and ready check)              cg_simt_resp.x_level_ready
          responses fill the queue
4.1       One response per request that   Every test                    cg_simt_outcome.x_op_outcome,
          passes its checks, in take                                    cg_simt_launch.cp_outcome
          order, none for one that fails
4.1       Alternation of the two          Ready check in every test     cg_simt_both.cp_taken
          request ports
4.2       Latency 6, one request per      test-simt-stream, latency     None (cycle compare)
          cycle                           check in every test
5         The eight operations            test-simt-random,             cg_simt_outcome.x_op_outcome
                                          test-simt-bssy-waiting,
                                          test-simt-yield, programs
6.2       Convergence and sync barrier    test-simt-random,             cg_simt_release.cp_kind
          releases, BSSY on a barrier     test-simt-bssy-waiting,
          with waiting threads            programs
7.1       Rotation, continuation, and     test-simt-random,             cg_simt_rule.x_rule_policy
          minimum PC or round robin by    test-simt-yield, programs
          policy                          under both policies
7.1       Early release by a rotation     test-simt-random,             cg_simt_release.cp_kind
                                          test-simt-prog-spin-lock      (early)
7.1       Policy and limit of the take    test-simt-policy-change       cg_simt_ctrl.cp_take
          cycle
7.2       Done, fault and empty launch    test-simt-empty-launch,       cg_simt_outcome.x_op_outcome,
                                          test-simt-errors,             cg_simt_launch.cp_outcome
                                          test-simt-prog-misnested
7.3       Progress within N x L passes    test-simt-fairness, the       cg_simt_fairness.x_limit_cause
                                          monitor in every test
8         Error cases, sticky bits,       test-simt-errors,             cg_simt_error.x_error_traffic,
          warp field and interrupt        test-simt-apb                 cg_simt_error.x_error_enabled
9         Event or launch in the cycle    test-simt-errors,             cg_simt_boundary.cp_port
          its warp's response is queued   test-simt-empty-launch
9         EXIT or BREAK removing the      test-simt-prog-exit-region,   cg_simt_release.cp_kind
          last missing member             test-simt-bssy-waiting        (by_exit, by_break)
9         Error status write and a new    test-simt-apb                 cg_simt_error.cp_at_clear
          error in one cycle
9         Two errors in one cycle         test-simt-errors              cg_simt_error.cp_two
10        Registers, APB errors and       test-simt-apb, counter check  None (register and counter
          counters                        after every random phase      values)
11        Error to irq_o, CTRL write to   Interrupt check in every      cg_simt_ctrl.cp_take
          the next request                test,
                                          test-simt-policy-change
========  ==============================  ============================  ==============================

10.5 Design Review Findings
---------------------------

Every finding of the SIMT review (design review, Section 3) is listed in the
following table with the runs that cover it.

=====  =====================================================  ==============================
ID     Tests                                                  Cover point
=====  =====================================================  ==============================
SR-01  test-simt-prog-warpsync-disjoint, test-simt-random     cg_simt_release.cp_kind
                                                              (sync_partial)
SR-02  test-simt-prog-spin-lock, test-simt-fairness           cg_simt_release.cp_kind (early)
SR-03  test-simt-path-faults, every program test              None (path checks)
SR-04  test-simt-fairness at limits 1 and 255 under both      cg_simt_fairness.x_limit_cause
       policies
SR-05  test-simt-errors (every error case under traffic)      cg_simt_error.x_error_traffic
=====  =====================================================  ==============================

10.6 Cover Points
-----------------

The covergroups of ``dv/simt/ttc_simt_cover.sv`` are bound into every
instance of ``ttc_simt_top`` and sample its internal events. A pass is
followed by its warp from the take to the push of its response, because a
warp has at most one pass in the unit. The covergroups are listed in the
following table.

===================  ============================  ==============================================
Covergroup           Sampled                       Coverpoints and crosses
===================  ============================  ==============================================
cg_simt_outcome      Every event response and      Operation by outcome (group, done, fault,
                     every discarded event         discarded)
cg_simt_launch       Every launch response and     Outcome (group, done, discarded)
                     every discarded launch
cg_simt_rule         Every group response of an    Rule (rotation, continuation, rule 3) by
                     event                         policy. Rule 3 is the minimum-PC rule under
                                                   the minimum-PC policy and round robin under
                                                   the other
cg_simt_release      Every release                 Convergence release in a BSYNC, BSSY, EXIT or
                                                   BREAK pass, sync release, sync release while
                                                   other threads still wait at the sync barrier,
                                                   early release
cg_simt_fairness     Every rotation                Limit (1, between, maximum) by cause (limit
                                                   reached, YIELD)
cg_simt_error        Every error                   Error by traffic (another pass or response in
                                                   the unit) and by IRQ_ENABLE, error in the
                                                   cycle of its clear, two errors in one cycle
cg_simt_resp         Every cycle with a valid      Queue level (1, between, RespDepth) by
                     response                      transfer or stall
cg_simt_held         Every request held because    Port
                     the queue is full
cg_simt_both         Every cycle with both         Launch taken, event taken, no room
                     request ports valid
cg_simt_boundary     Every request discarded in    Port
                     the cycle its warp's
                     response is queued
cg_simt_ctrl         Every take in the cycle of a  At the write, in the cycle after it
                     CTRL write or the next
cg_simt_reset        Every fall of rst_ni after    Idle, passes in flight, responses queued
                     the first reset
cg_simt_first_cycle  First cycle after a reset     Launch, event, APB access
===================  ============================  ==============================================

The counts of test-simt-random at the full size were compared with the
testbench's own case counts. The rules, releases, early releases, outcomes,
discarded requests, held cycles and cycles with both ports valid agree.

10.7 Line and Branch Coverage
-----------------------------

``make coverage`` also builds ``tb_simt`` in Verilator at the full size, at
the small size, and at the full size with ``dv/simt/simt_macros.f``, which
puts the ``fakeregfile_32x46`` model behind the RAM wrapper. Every build takes
``TTC_SIMT_EXEC``, so one build runs both the tests and the programs of its
size. The full and small builds run every test and every program case of
Sections 10.2 and 10.3 with seed 1. The macro build runs test-simt-random,
test-simt-stream and test-simt-reset-traffic. That is 96 runs, each checked
for its pass line as in the simulator's tests.

The unit is reported and checked apart from the operand collector, whose
figure of Section 8.1 it leaves unchanged. Its figure counts every RTL file
that ``rtl/ttc_simt_full.f`` builds, which includes ``ttc_fifo.sv`` and
``ttc_rst_sync.sv`` as the unit instantiates them. The run fails below 90% of
lines or of branches, and when one of the unit's files with procedural code
carries no line point. ``ttc_simt_pkg.sv`` and ``ttc_simt_resp.sv`` hold no
procedural code. Code in generate branches that no shipped size elaborates
carries no point and is not measured: the row register of the RAM wrapper's
macro body (more than 32 warps), the counters without a high half (proof
size), and the pointer range assertion of ``ttc_simt_select`` (a thread count
that is not a power of two).

The figures are listed in the following table.

===============================  =====================  =====================  ==========  =============
Configuration                    Lines                  Branches               Bins        Measured by
===============================  =====================  =====================  ==========  =============
Full size, tests and programs    561 of 562 (99.8%)     169 of 170 (99.4%)     111 of 123  make coverage
Small size, tests and programs   558 of 562 (99.3%)     167 of 170 (98.2%)     109 of 123  make coverage
Full size with macros            547 of 559 (97.9%)     162 of 166 (97.6%)     97 of 123   make coverage
All three, the checked figure    566 of 567 (99.8%)     170 of 171 (99.4%)     111 of 123  make coverage
===============================  =====================  =====================  ==========  =============

The checked figure was measured again after the error status, interrupt and
counter control registers moved into ``ttc_csr_status``. The three rows above
it were measured before that change and were not run again.

The one line and branch missed is the carry into the high half of a counter
in ``ttc_counter_bank.sv``. It needs 2 to the 32 increments of one counter, which
no test reaches, so the carry path is not exercised in simulation. It is left
among the misses and is not excluded.

The exclusions of the unit are listed in the following table. Each is a row of
``dv/coverage/exclusions.tsv`` with its reason.

==================  ================================  ==========================================
File                Line                              Reason
==================  ================================  ==========================================
ttc_simt_update.sv  failure arm of waits_legal        Feeds the a_row_in_legal and
                                                      a_rel_wait_legal assertions, and runs
                                                      only for a wait index past the sync
                                                      barrier, which they would report
ttc_simt_update.sv  failure arm of the applied row    Feeds the a_applied_wait_legal invariant,
                    check                             and runs only for a wait index past the
                                                      sync barrier, which it would report
ttc_simt_select.sv  failure arm of waits_legal        Feeds a_wait_legal, same case
ttc_simt_select.sv  failure arm of one_pc_of          Feeds a_group_one_pc, and runs only for a
                                                      group whose threads have more than one PC
ttc_ram_1r1w.sv     row select of the macro read mux  Every shipped size has at most 32 warps,
                                                      so each RAM is one row of macros and the
                                                      loop over further rows has no iteration
==================  ================================  ==========================================

10.8 Cover Points Not Reached
-----------------------------

The three builds together hit 111 of 123 bins. The 12 bins that are not hit
cannot occur, and are listed in the following table with the reason.

==========================================  ====================================================
Bins of cg_simt_outcome.x_op_outcome        Reason
==========================================  ====================================================
BRA, BRX, BSSY, BSYNC, BREAK, WARPSYNC and  Done needs every thread exited. An event other than
YIELD by done                               EXIT leaves every thread of its group ready or
                                            waiting
BRA, BRX, BSSY, BREAK and YIELD by fault    Fault needs no ready thread after the pass. These
                                            operations leave every thread of the group ready,
                                            and the group of an event is never empty
==========================================  ====================================================

Some bins are reached by a single test or only a few times. The BREAK that
removes the last missing member (cg_simt_release, by_break) is hit 3 times,
by test-simt-bssy-waiting at both sizes and test-simt-small-errors, and by no
program. The error in the cycle of its clear is hit once at each size, by
test-simt-apb. A rotation due to the limit at the largest limit is hit only by
test-simt-fairness and diverge32.

10.9 Planted Path Faults
------------------------

``make test-simt-path-faults`` applies each fault of the following table, a
deliberate test bug, to its own copy of the RTL under
``build/simt_path_faults`` and runs every case of ``make test-simt-programs``
on it with ``+no_model``. Only the executor's path checks, the RTL assertions
and the testbench's limits can then find the fault. The executor names the
form of each failed check in its error line, and after a wrong group it still
runs the group's threads from the response's PC, as the fetch side would, so
that the later checks see the consequences. A run that does not build, passes
300 s of wall clock or ends without a pass or fail line counts as no catch.
The target fails when the unmutated copy fails, when a fault is caught by no
form, or when a form catches no fault. Its 576 simulations take about 2.5
minutes three at a time, so it is not part of ``make test``.

The faults are listed in the following table. A form marked * was the first
error of some warp, and a form in parentheses failed only in runs that an
earlier error or a hang had cut short.

=====================  ===================================================  ============================================
Fault                  Purpose                                              Forms that fail
=====================  ===================================================  ============================================
group_drop_thread      The last thread is left out of every group of two    group* fault
                       or more
sync_release_early     The sync barrier releases with one thread of the     sync* memory
                       sync mask missing
barrier_release_early  A convergence barrier releases with one member       group* fault path registers memory
                       missing
rotation_skip          The rotation scan skips the thread after the         end* (collapsed) (memory) (entries)
                       pointer
done_while_waiting     A warp whose threads all wait ends with done         done* fault
waiting_thread_lost    The last thread is missing from the convergence      group* done* fault* path collapsed
                       wait decode, so it is never released                 registers memory
group_ignores_pc       The last thread joins every group while it is        group* path collapsed registers memory
                       ready, whatever its PC                               exclusion
=====================  ===================================================  ============================================

The end form fails only on rotation_skip, as a spin_lock run that never ends,
and the entries form only in those cut runs. The exclusion form fails only on
group_ignores_pc, where a spinning thread enters the critical section without
the lock. An early convergence release is found at once only while no rotation
is due, because a rotation may release such a barrier early.

10.10 Run Time
--------------

From an empty build folder, ``make coverage`` took 8 minutes 19 seconds of
wall time with three jobs, while other work shared the machine. That covers the
eleven builds and every run of both blocks. The unit's three builds and 96 runs
alone took 3 minutes 41 seconds with three jobs, with the operand collector's
coverage data up to date. Its longest run is test-simt-fairness at the full
size, which took 45 to 67 seconds in these runs. CI runs ``make coverage`` with one job per core.

10.11 Not Run
-------------

The following were not run for the unit.

- Functional coverage in the simulator. The simulator compiles the cover
  module and every SIMT test passes with it, but only Verilator's coverage
  files are read.
- Seeds other than 1 in the coverage runs.
- The macro body with any test other than the three of Section 10.7, and the
  macro body at the small size.
- test-simt-path-faults and the efficiency table in Verilator. They check the
  testbench's path checks, not the RTL.
- Expression and toggle coverage, and line coverage of continuous
  assignments.

11. Coalescing Load-Store Unit
==============================

This section is the test plan of the load-store unit. The datasheet named
here is the Titicaca-OC Coalescing Load-Store Unit Datasheet.

11.1 Environment
----------------

The testbench ``tb_lsu`` drives the request, writeback, AXI4 and APB ports of
``ttc_lsu_top``. Every accepted request is passed to the transaction-level
model of ``dv/lsu/ttc_lsu_model_pkg.sv``, which predicts its writeback, its
sector requests and the counters. The testbench compares every writeback, the
addresses on AR, the addresses, strobes and strobed data on AW and W, the
ordering rules of datasheet Section 6.3, the memory image after the traffic,
every register read and every exact counter with the model, and the latencies
and rates of datasheet Section 9 with their stated values. Its memory answers
after a fixed or random latency, in the order of the requests, at random or
newest first, stalls AR, AW and W at random and returns error responses on
chosen sectors. Hold assertions on every port run in every test.

Two units also have testbenches of their own. ``tb_lsu_smem`` checks the
shared-memory path against a byte-array reference and the pass schedule of
the datasheet, and ``tb_lsu_csr`` checks the register block against a
register map typed in from the datasheet. The three testbenches are listed
in the following table.

============  ======================================  ======================================
Testbench     Units                                   Reference
============  ======================================  ======================================
tb_lsu        ttc_lsu_top                             Transaction-level model and memory
                                                      model of the testbench
tb_lsu_smem   ttc_lsu_smem and its select and bank    Byte-array reference and pass
              units, ttc_ram_sp                       schedule
tb_lsu_csr    ttc_lsu_csr, ttc_apb_decode,            Register map and counter rules of
              ttc_counter_bank                        the datasheet
============  ======================================  ======================================

A run passes with the testbench's pass line and no error line. Each test
counts the cases it was written for and fails when one of them was never
reached, and a watchdog stops a run in which nothing is taken or returned for
5,000 cycles while a request is outstanding. The test is selected with
``+test=NAME``, so one build runs every test of its size.

11.2 Tests
----------

The tests are listed in the following table by make target. Every top-level
target runs at the full size and, as ``test-lsu-small-*``, at the small size,
except where the table says otherwise.

==============================  ====================================================================
Target                          Stimulus
==============================  ====================================================================
test-lsu-random-seedN           Six phases of mixed traffic with random memory latency, response
                                order and back-pressure on AR, AW, W and the writeback port, with
                                one read-error and one write-error sector. Seeds 1 to 3
test-lsu-latency                Each latency of datasheet Section 9 in an otherwise idle unit, with
                                a memory that answers in 24 cycles
test-lsu-stream                 Rates over windows of 1,000 cycles for shared loads and stores and
                                for coalesced global loads and stores. Full size only
test-lsu-efficiency             Counters per access pattern, from a clear at idle to the next idle
                                point
test-lsu-conflicts              Every conflict degree and a broadcast, for loads, word stores and
                                byte stores, each alone between two counter reads, then random
                                degrees back to back
test-lsu-subword                Byte and halfword stores merging into one word, within one store
                                and over several, and lanes writing one byte, in both spaces
test-lsu-global-patterns        Coalesced, strided and scattered loads and stores of each size
test-lsu-sector-order           Store then load, load then store and store then store on one
                                sector, from one warp and from two, with a reordering memory
test-lsu-reverse-b              A store's sectors answered newest first, with a fence behind it
test-lsu-full-table             More sector requests than entries while the memory holds its
                                answers
test-lsu-no-slot                More global loads than gather slots while the memory holds its
                                answers, then while the writeback port is held
test-lsu-fence-traffic          Fences behind stores in the queue and in flight, a second fence of
                                one warp, a fence of another warp, and a fenced warp that keeps
                                sending loads on both spaces
test-lsu-empty-mask             Empty masks and masks whose lanes all fail, on both spaces, each
                                followed by a fence, more of them than gather slots
test-lsu-errors                 Every error kind under traffic, stray responses while no global
                                request is in the unit, the status bits, their clear and the
                                interrupt
test-lsu-wb-backpressure        All three writeback sources waiting on a held port and their turns
                                after the release, then ten one-sector global loads completing
                                while shared loads arrive
test-lsu-reset-traffic          Resets in traffic with stores in every stage, a request in the
                                first cycle after each, then rewrites of part of the pool and reads
                                of all of it
test-lsu-first-cycle            A request, an APB read and stray R and B in the first cycle after
                                each of four resets
test-lsu-slot-fairness          A complete gather slot beside lower slots that a stream of fully
                                coalesced loads keeps refilling, with a memory that answers in 10
                                cycles and a writeback port ready one cycle in 30, first with three
                                loads in the slots and then with four. Every load must be written
                                back within the global-load bound of datasheet Section 9.1, which
                                the test computes from that section, and the cover module's count
                                of slots passed over twice by lower slots must be non-zero
test-lsu-slot-fairness-fault
                                The same test at both sizes against a copy of the RTL whose gather
                                unit offers the lowest-numbered complete slot, a deliberate test
                                bug. The target passes only if both runs fail by a check of the
                                test or by the watchdog
test-lsu-mutant                 The directed tests with fewer rounds, for the mutant runs
test-lsu-smem-full              Shared-memory path unit test. Also at the small size and with the
                                ``fakeram7_256x32`` model behind the RAM wrapper
                                (test-lsu-smem-macros)
test-lsu-csr-full               Register block unit test. Also at the small and proof sizes
==============================  ====================================================================

11.3 Features and Rules
-----------------------

The rules of the datasheet are listed in the following table by datasheet
section, with the tests that check them and the cover points that show that
they were hit. Cover points are named by covergroup and cross or coverpoint
of ``dv/lsu/ttc_lsu_cover.sv`` (Section 11.5). "None" means that the rule is
checked by a directed sequence or a compare and has no bin of its own.

========  ==============================  ============================  ==============================
Section   Rule                            Tests                         Cover point
========  ==============================  ============================  ==============================
2         Outputs low in reset, every     test-lsu-reset-traffic,       None (cases of the tests)
          port usable in the first        test-lsu-first-cycle
          cycle, words of stores in
          flight undefined
3.1       Valid and payload held until    Hold assertions in every      cg_lsu_stall.x_port_full
          the transfer                    test
4.1       Operations and sizes, ILLEGAL   test-lsu-random,              cg_lsu_access.x_op_space_size,
          taken and discarded             test-lsu-subword,             cg_lsu_error.cp_error
                                          test-lsu-global-patterns,     (illegal)
                                          test-lsu-errors
4.2, 4.3  Lane addresses, failed lanes,   test-lsu-errors,              cg_lsu_error.cp_error,
          writeback contents              test-lsu-empty-mask,          cg_lsu_degree.x_kind_degree
                                          test-lsu-random               (empty)
5.2       Passes, conflict degree,        test-lsu-conflicts,           cg_lsu_degree.x_kind_degree
          broadcast, one empty pass       test-lsu-latency,
                                          test-lsu-empty-mask,
                                          test-lsu-smem-full
5.3       Sub-word stores in two bank     test-lsu-subword,             cg_lsu_degree.x_kind_degree
          cycles, highest lane wins       test-lsu-conflicts            (subword_store)
5.4       Shared passes in acceptance     test-lsu-random,              None (model compare)
          order                           test-lsu-subword
6.1       One request per sector, W       test-lsu-global-patterns,     cg_lsu_sectors.x_kind_sectors
          merge, one empty coalescer      test-lsu-subword,
          cycle                           test-lsu-empty-mask
6.2       Lowest free entry, AW and W     test-lsu-full-table,          cg_lsu_stall.x_port_full
          in either order                 test-lsu-reset-traffic,       (ar, aw, w)
                                          test-lsu-random
6.3       Per-sector ordering             test-lsu-sector-order,        cg_lsu_hazard.cp_kind
                                          test-lsu-random
6.4       Gather slots, lowest free slot  test-lsu-no-slot,             cg_lsu_stall.x_port_full
          taken, complete slots offered   test-lsu-empty-mask,          (wb_x_full), slot_passed_over
          in round-robin order            test-lsu-slot-fairness        count of the cover module
7         Fence orders earlier accesses   test-lsu-fence-traffic,       cg_lsu_fence.x_waited_later,
          only, one fence pending per     test-lsu-reverse-b,           cg_lsu_fence_held.cp_held
          warp                            test-lsu-latency
8         Round-robin writeback, port     test-lsu-wb-backpressure,     cg_lsu_stall.x_port_full (wb)
          held without loss               test-lsu-no-slot
9         Latencies and rates             test-lsu-latency,             None (cycle compare)
                                          test-lsu-stream
9.1       Completion bound of loads and   Bound checker in every test,  None (age compare)
          fences                          test-lsu-slot-fairness
10        Error cases, warp field and     test-lsu-errors,              cg_lsu_error.cp_error
          interrupt                       test-lsu-random,
                                          test-lsu-first-cycle
11.1      Requests that meet on a         test-lsu-sector-order,        cg_lsu_hazard.cp_kind
          sector, entry or response       test-lsu-random
          cycle (cases 1 to 8)
11.1      Lanes on one byte, word or      test-lsu-subword,             cg_lsu_degree.x_kind_degree,
          sector (cases 9 to 13)          test-lsu-conflicts,           cg_lsu_sectors.x_kind_sectors
                                          test-lsu-global-patterns
11.1      Fences and requests of their    test-lsu-fence-traffic        cg_lsu_fence.x_waited_later,
          warp and of others (cases 14                                  cg_lsu_fence_held.cp_held
          to 16)
11.1      Results ready together (cases   test-lsu-wb-backpressure,     cg_lsu_stall.x_port_full (wb)
          17 to 19)                       test-lsu-no-slot
11.1      Error clear, two errors and     test-lsu-csr-full             None (unit test)
          counter clear in one cycle
          (cases 21 to 23)
12        Registers, APB errors and       test-lsu-csr-full, counter    None (register and counter
          counters                        checks of the top-level       values)
                                          tests
========  ==============================  ============================  ==============================

11.4 Design Review Findings
---------------------------

Every finding of the load-store unit's review (design review, section
Coalescing Load-Store Unit) is listed in the following table with the runs
that cover it.

=====  =====================================================  ==============================
ID     Tests                                                  Cover point
=====  =====================================================  ==============================
LR-01  test-lsu-fence-traffic (a fenced warp that keeps       cg_lsu_fence.x_waited_later
       sending loads, on both spaces)                         (waited_x_later)
LR-02  test-lsu-empty-mask (empty and all-failed loads and    cg_lsu_degree.x_kind_degree,
       stores on both spaces, each followed by a fence)       cg_lsu_sectors.x_kind_sectors
                                                              (empty bins)
LR-03  test-lsu-reset-traffic (stores in every stage at the   None (cases of the test)
       reset, then rewrites and reads)
LR-04  test-lsu-stream, test-lsu-latency,                     cg_lsu_stall.x_port_full (wb)
       test-lsu-wb-backpressure
LR-05  test-lsu-reverse-b                                     cg_lsu_fence.x_waited_later
                                                              (waited bins)
LR-06  make synth-lsu (full size, coalescer path)             None (timing)
LR-07  test-lsu-slot-fairness, test-lsu-slot-fairness-fault   slot_passed_over count of the
                                                              cover module
=====  =====================================================  ==============================

The Murphi checks that LR-01 and LR-05 also name and the proofs of LR-01 and
LR-02 are not part of this plan's runs (Section 11.9).

11.5 Cover Points
-----------------

The covergroups of ``dv/lsu/ttc_lsu_cover.sv`` are bound into every
instance of ``ttc_lsu_top`` and sample its internal events. The conflict
degree is counted as the passes of an instruction and the sectors as the
requests that its coalescer allocates, so that neither is computed again from
the lanes. The covergroups are listed in the following table. In the degree
and sector bins, most is the lane count of the size (32 full, 8 small).

=================  ============================  ==============================================
Covergroup         Sampled                       Coverpoints and crosses
=================  ============================  ==============================================
cg_lsu_access      Every load or store that      Operation (load, store) by space by size
                   leaves the intake             (byte, halfword, word)
cg_lsu_degree      Last pass of every shared     Kind (load, word store, sub-word store) by
                   instruction                   degree (empty, 1, 2, 3 to most - 1, most)
cg_lsu_sectors     Completion of every global    Kind (load, store) by sectors (empty, 1, 2,
                   instruction in the coalescer  3 to most - 1, most)
cg_lsu_hazard      First cycle of every wait on  Read after write, write after read, write
                   an ordering hazard            after write
cg_lsu_error       Every error event             The seven error kinds
cg_lsu_fence       Every fence completion taken  Waited for an earlier access or not, by later
                   by the writeback unit         accesses of its warp incomplete or not
cg_lsu_fence_held  First cycle of every second   Second fence held
                   fence held in the intake
cg_lsu_stall       Every cycle with a valid and  Port (request, writeback, AR, AW, W) by the
                   no ready on a port            queue in front of it full or not
=================  ============================  ==============================================

For the request port the queue is the shared or global queue that the
instruction in the intake waits for. For the writeback port it is the shared
result queue or the gather slots, all busy. For AR, AW and W it is the AXI
request queue of the channel.

11.6 Line and Branch Coverage
-----------------------------

``make coverage`` builds ``tb_lsu`` in Verilator at the small size and runs
every top-level test of the small size except test-lsu-mutant, which repeats
the directed tests with fewer rounds, and test-lsu-random with seeds 1 to 3.
That is 20 runs, each checked for its pass line as in the simulator's tests.
The unit is reported and checked apart from the operand collector and the
SIMT unit. Its figure counts every RTL file that ``rtl/ttc_lsu_full.f``
builds. The run fails below 90% of lines or of branches, when one of the
unit's files with procedural code carries no line point, and when a bin of
Section 11.5 is not hit and is not listed as unreachable in
``dv/coverage/coverage_lsu.mk``. ``ttc_lsu_pkg.sv`` and ``ttc_lsu_top.sv``
hold no procedural code.

``make coverage-lsu-full`` adds a build at the full size with test-lsu-stream,
test-lsu-conflicts, test-lsu-global-patterns, test-lsu-no-slot and
test-lsu-latency, outside CI. The full-size build takes more than twice as
long as the small one (Section 11.8), and these runs reach no line, branch or
bin that the small size leaves. ``make coverage-lsu`` runs the unit's share of
``make coverage`` alone.

The figures are listed in the following table.

===============================  =====================  =====================  ==========  ======================
Configuration                    Lines                  Branches               Bins        Measured by
===============================  =====================  =====================  ==========  ======================
Small size, 20 runs, checked     864 of 878 (98.4%)     234 of 251 (93.2%)     95 of 95    make coverage
Full size, five tests            807 of 828 (97.5%)     208 of 238 (87.4%)     73 of 95    make coverage-lsu-full
Both                             814 of 828 (98.3%)     221 of 238 (92.9%)     95 of 95    make coverage-lsu-full
===============================  =====================  =====================  ==========  ======================

The two full-size rows were measured before the protocol model cases were
added as a test and before the proofs' invariants added seven lines to the
RTL, and were not run again.

The misses are of three kinds, and none is excluded.

- Verilator 5.052 never counts a ``case`` item that holds only a ``return``
  statement. The functions ``bytes_of``, ``replicate``, ``spread`` and
  ``extend`` of the coalescer and the shared-memory units consist of such
  items, which gives 13 lines and 15 branches. Every one of their arms reads
  zero, the word arms included, which every word access takes. The byte and
  halfword arms run in the sub-word tests, whose stored and loaded bytes of
  each size are compared with the model.
- The carry into the high half of a counter in ``ttc_counter_bank.sv`` needs
  2 to the 32 increments of one counter.
- The unwritten-lane arm of the behavioural RAM in ``ttc_ram_sp.sv``. The
  banks are one lane wide and tie the lane write enable high, so that arm
  runs only in the operand collector's register file.

The exclusions of the unit are listed in the following table. Each is a row
of ``dv/coverage/exclusions.tsv`` with its reason.

======================  =================================  ==========================================
File                    Line                               Reason
======================  =================================  ==========================================
ttc_lsu_coalesce.sv     both failure arms of served_legal  Feed the a_served_sector assertion, and
                                                           run only when a request leaves out a lane
                                                           of its sector or serves a lane of another
ttc_lsu_smem_bank.sv    failure arm of one_row_per_bank    Feeds a_one_access_per_bank, and runs
                                                           only when a pass serves two rows of one
                                                           bank
ttc_lsu_smem_select.sv  failure arm of leaders_legal       Feeds a_leader_onehot, and runs only when
                                                           a bank with pending lanes has no leader
                                                           or two
ttc_lsu_track.sv        failure arm of table_ordered       Feeds the a_table_ordered invariant, and
                                                           runs only when a write is outstanding
                                                           beside another request to its sector
======================  =================================  ==========================================

11.7 Cover Points Not Reached
-----------------------------

The small-size runs of ``make coverage`` hit every one of the 95 bins, so
no bin is listed as unreachable. The full-size runs of ``make
coverage-lsu-full`` hit 73 of them. The 22 others are the error kinds, the
empty instructions, the fences with later accesses, the held second fence,
three shared byte and halfword accesses and a request held with room in
the queues, none of which the five full-size tests aim at.

11.8 Run Time
-------------

From an empty build folder, the unit's share of ``make coverage`` (``make
coverage-lsu``) took 1 minute 59 seconds of wall time with eight jobs, while
other work shared the machine. Its build took 97 seconds and its longest run,
test-lsu-random with seed 1, 16 seconds. With that data up to date, ``make
coverage-lsu-full`` took 4 minutes 17 seconds, of which 225 seconds for the
full-size build, and its longest run is test-lsu-conflicts with 31 seconds.
Nearly all of a build is the C++ compile of the testbench.

11.9 Not Run
------------

The following were not run for the unit.

- Functional coverage in the simulator. The simulator compiles the cover
  module and passes test-lsu-small-latency and test-lsu-small-fence-traffic
  with it, but only Verilator's coverage files are read.
- Seeds other than 1 in the coverage runs, except seeds 2 and 3 of the
  random test.
- The unit testbenches ``tb_lsu_smem`` and ``tb_lsu_csr`` in Verilator, and
  with them the macro body of the RAM wrapper and the proof size of the
  counters. Their lines are not measured.
- The Murphi checks named by LR-01 and LR-05, the proofs named by LR-01 and
  LR-02, and ``make synth-lsu`` for LR-06.
- Expression and toggle coverage, and line coverage of continuous
  assignments.

12. Shadow-Ray Traversal Unit
=============================

This section is the test plan of the traversal unit. The datasheet named here
is the Titicaca-OC Shadow-Ray Traversal Unit Datasheet.

12.1 Environment
----------------

The testbench ``tb_rt`` drives the request, response, AXI4 read and APB ports
of ``ttc_rt_top``. Its cases are folders of memory image, faults, settings,
rays and expected results, written by ``make rt-cases`` from the BVH builder
and the transaction-level model of ``dv/rt/model``, which traverses each BVH
with the datasheet's operation sequences. The testbench matches every
response by tag with the model's occluded flag, error and triangle address,
checks every fetch against the nodes and leaves that the case's roots reach,
and at the end of a case compares the registers, the error status, the
interrupt and every counter with the sums of the model's columns or with its
own counts at the ports. Its memory answers with random latency, interleaves
the beats of different IDs, holds AR back, answers with the faults that the
case names and can send beats of IDs that have no burst. The response port is
ready at random, held for long periods or always. ``ttc_rt_port_checker``
checks the handshakes and the reset values of the ports in every test.

The box and triangle pipelines and the reciprocal have testbenches of their
own in ``dv/rt/arith``, which compare them bit for bit with an exact model of
the datasheet's arithmetic. Their vectors, meshes and results are described
in ``dv/rt/arith/README.rst``. The testbenches are listed in the following
table.

===============  ======================================  ======================================
Testbench        Units                                   Reference
===============  ======================================  ======================================
tb_rt            ttc_rt_top                              Transaction-level model, BVH builder
                                                         and memory model of the testbench
tb_rt_rcp        ttc_fp_rcp                              Exact model (``rt_arith.py``)
tb_rt_box_core   ttc_rt_box_core                         Exact model
tb_rt_box        ttc_rt_box                              Exact model, one beat per cycle
tb_rt_tri_core   ttc_rt_tri_core                         Exact model, closed meshes
tb_rt_tri        ttc_rt_tri                              Exact model, one beat per cycle
===============  ======================================  ======================================

A run passes with the testbench's pass line and no error line. Each test
counts the cases it was written for and fails when one of them was never
reached, and a watchdog stops a run in which nothing is taken or returned for
20,000 cycles while work is outstanding. The test is selected with
``+test=NAME``, so one build runs every test of its size.

12.2 Tests
----------

The top-level tests are listed in the following table by make target. Every
target runs at the full size and, as ``test-rt-small-*``, at the small size,
except where the table says otherwise. A case name in the table is a folder
of ``make rt-cases``.

===============================  ================================================================
Target                           Stimulus
===============================  ================================================================
test-rt-closed-mesh              Rays from inside closed meshes, every one occluded
test-rt-open-random              Open scenes of random triangles
test-rt-thin-triangles           Slivers, with rays at their interiors and long edges
test-rt-axis-rays                Axis-aligned rectangles, and axis-parallel rays on box faces
test-rt-tmin-tmax                Hits exactly at tmin and tmax, and one value outside
test-rt-degenerate               Degenerate, non-finite, huge and tiny triangles
test-rt-root-kinds               Empty and leaf roots, and nodes with mixed children
test-rt-stack-limit              A BVH at the stack limit and one past it
test-rt-step-limit               BVHs with cycles and long chains under a written STEP_LIMIT.
                                 Also with STEP_LIMIT 0 (test-rt-step-limit-zero)
test-rt-errors                   Every error kind under traffic, with three beats of unknown IDs
test-rt-error-order              Steps that meet more than one check of datasheet Section 6.3
test-rt-repeated-tags            Five tags shared by rays of different outcomes
test-rt-rr01                     Second beats of several IDs in consecutive cycles
test-rt-rr03-back-to-back        An error beat before and after a hitting triangle of one burst,
                                 beats back to back. Also with the beats 30 to 40 cycles apart
                                 (test-rt-rr03-far-apart)
test-rt-long-leaf                A hit in the middle of the longest leaf, then the next ray in
                                 that slot
test-rt-random-seedN             The case of its seed twice, with memory, AR and response
                                 modes and stray beats drawn from the seed. Seeds 1 to 3
test-rt-reset-traffic            Four resets under traffic, a ray on the port through each,
                                 then the whole case again
test-rt-first-cycle              A ray and an APB read in the first cycle after four resets
test-rt-resp-backpressure-full   The response port held until every slot is allocated, and a
                                 STEP_LIMIT write refused while busy
test-rt-apb-refused              A read of every APB offset, where a refused read must return 0,
                                 then refused writes of every kind, and every register unchanged.
                                 Also at the full size with the macros' RAM models, without the
                                 proofs' checkers (test-rt-macros-apb-refused)
test-rt-latency-ar               The latency targets of datasheet Section 8, one ray at a time in
                                 an idle unit (also test-rt-latency-node and test-rt-latency-tri)
test-rt-setup-rate               One ray taken every 4 cycles while slots are free
test-rt-stream                   R channel use over a 10,000-cycle window with a 64-cycle
                                 memory. Full size only
test-rt-arith-rcp and others     The arithmetic unit tests of ``dv/rt/arith`` (Section 12.1), which
                                 have no small-size form of this name
===============================  ================================================================

12.3 Features and Rules
-----------------------

The rules of the datasheet are listed in the following table by datasheet
section, with the tests that check them and the cover points that show that
they were hit. Cover points are named by covergroup and cross or coverpoint
of ``dv/rt/ttc_rt_cover.sv`` (Section 12.5). "Every test" means every
top-level test. "None" means that the rule is checked by a directed sequence
or a compare and has no bin of its own.

========  ==============================  ============================  ==============================
Section   Rule                            Tests                         Cover point
========  ==============================  ============================  ==============================
2         Outputs low in reset, a ray     test-rt-reset-traffic,        None (cases of the tests)
          taken in the first cycle,       test-rt-first-cycle, port
          rays dropped by a reset         checker
3.1       Valid and payload held until    Hold assertions of            cg_rt_stall.x_port_full
          the transfer                    ttc_rt_top in every test
3.2       One response per ray, in        Every test,                   cg_rt_end.x_end_root
          completion order with its tag   test-rt-repeated-tags
3.3       ARLEN, ARSIZE and ARBURST, one  Memory model and assertions   cg_rt_interleave.cp_open
          burst per slot, ID is the slot  of ttc_rt_top in every test
4.1-4.3   Node and leaf layout,           test-rt-root-kinds,           cg_rt_end.x_end_root,
          reference kinds and rules       test-rt-errors, every case    cg_rt_leaf.x_last_position
5.1-5.5   Extended format, box and        test-rt-arith targets,        None (bit compare)
          triangle tests, box margin,     test-rt-closed-mesh,
          watertightness                  test-rt-axis-rays,
                                          test-rt-degenerate
5.2       Ray checks in their order,      test-rt-root-kinds,           cg_rt_end.x_end_root
          setup                           test-rt-tmin-tmax,            (invalid, clear)
                                          test-rt-errors
6.1       Depth-first visit order         Model compare of every        cg_rt_depth.cp_depth
                                          response and fetch count
6.2       Stack records, stack error      test-rt-stack-limit           cg_rt_depth.cp_depth (full,
                                                                        overflow)
6.3       Reference checks, step limit,   test-rt-step-limit,           cg_rt_end.x_end_root
          order of the checks             test-rt-step-limit-zero,      (reference, step_limit,
                                          test-rt-error-order           stack)
6.4       First hit of a leaf, burst      test-rt-long-leaf,            cg_rt_leaf.x_last_position,
          order between a hit and an      test-rt-rr03-back-to-back,    cg_rt_drop.x_place_content
          error beat, drops               test-rt-rr03-far-apart
6.5       RRESP errors, early and         test-rt-errors,               cg_rt_error.x_fault_position,
          missing RLAST, unknown IDs      test-rt-random-seedN          x_fault_burst, x_fault_fate,
                                                                        cg_rt_drop.x_place_content
6.5       Beats of IDs interleaved, a     Every test, test-rt-rr01      cg_rt_interleave
          slot released only when quiet                                 .x_kind_interleaved_previous
7         Error bits, first error tag,    test-rt-errors, register      cg_rt_end.x_end_root
          interrupt                       checks at the end of every
                                          case
8         Latency and throughput          test-rt-latency-ar,           None (cycle compare)
                                          test-rt-latency-node,
                                          test-rt-latency-tri,
                                          test-rt-setup-rate,
                                          test-rt-stream
10        Registers, STEP_LIMIT write     Register and counter checks   None (register and counter
          while busy, counters            of every case,                values)
                                          test-rt-resp-backpressure-
                                          full
10.1      Accesses refused at unlisted    test-rt-apb-refused,          None (directed)
          and misaligned offsets,         test-rt-macros-apb-refused
          read-only registers and
          partial strobes, with no
          change and a read of 0
========  ==============================  ============================  ==============================

CNT_CTRL is written only by the refused writes of test-rt-apb-refused, so
counting disabled and the counter clear are not checked for this unit
(Section 12.9).

12.4 Design Review Findings
---------------------------

Every finding of the traversal unit's review (design review, Section 5) is
listed in the following table with the runs that cover it.

=====  =====================================================  ==============================
ID     Tests                                                  Cover point
=====  =====================================================  ==============================
RR-01  test-rt-rr01 (second beats of several IDs in           cg_rt_interleave
       consecutive cycles), test-rt-stream,                   .x_kind_interleaved_previous
       test-rt-arith-tri-rate, test-rt-arith-tri              (leaf_second by interleaved
                                                              by other_id)
RR-02  test-rt-arith-box and test-rt-arith-box-touch          None (bit compare against the
       (subnormal, tiny and largest-finite values),           exact model)
       test-rt-arith-rcp, test-rt-arith-tri, test-rt-errors
       (invalid rays)
RR-03  test-rt-rr03-back-to-back, test-rt-rr03-far-apart      cg_rt_drop.x_place_content
                                                              (at_tri_x_hit, at_tri_x_error,
                                                              at_r_x_error)
=====  =====================================================  ==============================

The exactly-once proofs that RR-01 and RR-03 also name are not part of this
plan's runs (Section 12.10).

12.5 Cover Points
-----------------

The covergroups of ``dv/rt/ttc_rt_cover.sv`` are bound into every instance
of ``ttc_rt_top`` by ``dv/rt/cover_bind.f`` and sample its internal events.
A ray is followed by its slot from the take to its end, because a slot holds
one ray. The covergroups are listed in the following table.

================  ============================  ==============================================
Covergroup        Sampled                       Coverpoints and crosses
================  ============================  ==============================================
cg_rt_end         Every ray end, at the intake  End kind (clear, occluded and the five
                  or in traversal               errors) by the kind field of the root
cg_rt_depth       Every ray that traversal      Most records held at once (0, 1, 2 to the
                  ends                          records - 1, every record), or a push beyond
                                                them (overflow)
cg_rt_leaf        Every leaf result that ends   Index of the leaf's last triangle by the
                  a leaf for a live ray         index of the triangle hit, or a miss
cg_rt_error       Every beat of a burst with a  Fault (SLVERR, DECERR, early RLAST, missing
                  fault                         RLAST) by position in the burst (first,
                                                middle, last), by burst kind (node, leaf) and
                                                by fate (forwarded, dropped at R)
cg_rt_interleave  Every beat of a burst         Beat kind (node, first or second of a
                                                triangle) by another ID in the middle of its
                                                burst or not, by the beat of the cycle before
                                                (none, same ID, other ID), and the number of
                                                bursts outstanding
cg_rt_drop        Every beat or result dropped  Place (unknown ID at R, ended ray at R, box
                                                or triangle pipeline end) by content (plain,
                                                error mark, hit)
cg_rt_stall       Every cycle with a valid and  Port (request, response, AR) by every slot
                  no ready on a port            allocated or not
================  ============================  ==============================================

The leaf and hit bins are numbered from 0 (``last[3]`` is a leaf of four
triangles), because Verilator numbers array bins by their index. The R
channel has no stall bin, because RREADY is high outside reset.

12.6 Line and Branch Coverage
-----------------------------

``make coverage-rt`` builds ``tb_rt`` in Verilator at the small size with the
cover module and runs every top-level test of the small size with seed 1
except the three latency tests, and test-rt-random with seed 2. That is 24
runs, each checked for its pass line as in the simulator's tests. The
latency tests time single rays one after another, and test-rt-random with
seeds 1 and 3 repeats the error case that seed 2 and test-rt-errors also
run. Together they took about half of the run time and reached no line,
branch or bin that the other runs left, so they run in ``make
coverage-rt-full`` only. The arithmetic files are measured by these
top-level runs alone. The arithmetic unit tests are not among the coverage
runs.

The unit is reported and checked apart from the other blocks, and is not yet
part of ``make coverage``. Its figure counts every RTL file that
``rtl/ttc_rt_full.f`` builds and the top-level tests reach, the shared parts
included. The run fails below 90% of lines or of branches, when one of the
unit's files with procedural code carries no line point, and when a bin of
Section 12.5 is not hit and is not listed as unreachable in
``dv/coverage/coverage_rt.mk``. ``ttc_rt_pkg.sv`` holds no procedural code,
and ``ttc_rt_top.sv`` only wiring and assertions.

``make coverage-rt-full`` adds the five small-size runs left out above and a
build at the full size with every top-level test, test-rt-stream and
test-rt-random with seeds 1 to 3, outside CI.

The figures are listed in the following table.

===============================  =======================  =====================  ==========  =====================
Configuration                    Lines                    Branches               Bins        Measured by
===============================  =======================  =====================  ==========  =====================
Small size, 22 runs, checked     1,617 of 1,638 (98.7%)   811 of 822 (98.7%)     149 of 172  make coverage-rt
Full size, 28 runs               1,618 of 1,638 (98.8%)   812 of 822 (98.8%)     177 of 232  make coverage-rt-full
Both sizes, 55 runs              1,618 of 1,638 (98.8%)   812 of 822 (98.8%)     177 of 232  make coverage-rt-full
===============================  =======================  =====================  ==========  =====================

The figures were measured on commit 25274ab with 22 small-size runs, before
test-rt-resp-backpressure-errors and test-rt-apb-refused were added, and have
not been measured since (Section 12.9). The five small-size runs left out of
the checked figure reached no line, branch or bin that the 22 checked runs
left. The full size reaches one line and one branch more, the second
push into the response queue in one cycle, in test-rt-random with each of
its three seeds. The full size has 60 bins more than the small size,
because its leaves hold up to 8 triangles, and the bins of leaves of 7 and 8
triangles are not all hit (Section 12.7).
The misses of the checked figure are of five kinds, and none is excluded.

- No test makes an accepted write of CNT_CTRL, so the counter clear, the
  write of the enable and the arm of the event register that holds the
  counts while counting is off never run (9 lines and 2 branches in
  ``ttc_counter_bank.sv``, ``ttc_csr_status.sv`` and ``ttc_rt_csr.sv``).
- The carry into the high half of a counter in ``ttc_counter_bank.sv``
  needs 2 to the 32 increments of one counter.
- The product bypass of ``ttc_fp_mul.sv``, which the unit ties low, and the
  NaN and infinity arms of ``ttc_fp_rcp.sv``, which setup never takes because
  a ray with a NaN or infinite direction is invalid. The reciprocal's arms
  run in test-rt-arith-rcp, which is not among the coverage runs. The
  ``Complemented`` select of ``ttc_fp_lza.sv`` is a parameter that the unit's
  adders set one way.
- In ``ttc_rt_resp.sv``, an end in the cycle of its own slot's allocation,
  which the intake cannot give, because it ends a ray one cycle after the
  take at the earliest, and the second push into the response queue in one
  cycle. That needs an intake end and a traversal end together while the
  queue holds an entry, and no small-size test aims at it.
- The unwritten-lane arm of the behavioural RAM in ``ttc_ram_sp.sv``. The
  stack RAM writes whole records.

The exclusions of the unit are listed in the following table. Each is a row
of ``dv/coverage/exclusions.tsv`` with its reason.

=====================  ==================================  ==========================================
File                   Line                                Reason
=====================  ==================================  ==========================================
ttc_fp_rcp_table.sv    default of the coefficient table    Its 256 items cover every value of the
                                                           8-bit segment index
ttc_rt_trav.sv         high-bit rule of a stored           The address width is 32 bits at the
                       reference                           small and full sizes, so the condition is
                                                           constant false. Only the proof size uses
                                                           it, and it is not simulated
=====================  ==================================  ==========================================

12.7 Cover Points Not Reached
-----------------------------

The small-size runs hit 149 of the 172 bins. The 22 bins in the following
table cannot occur. They are listed as unreachable in
``dv/coverage/coverage_rt.mk``.

==================================  ==========================================================
Bins                                Reason
==================================  ==========================================================
cg_rt_end.x_end_root: occluded,     An empty root ends the ray at the intake with no fetch,
reference, memory, stack and        so only the clear and invalid ends remain
step_limit by empty
cg_rt_end.x_end_root: occluded,     A root of the reserved kind is broken, so the ray ends at
memory, stack and step_limit by     the intake (reference, invalid or clear) with no fetch
reserved
cg_rt_end.x_end_root: stack and     A leaf root has no node to push from, and after its only
step_limit by leaf                  fetch the ray ends
cg_rt_error.x_fault_position:       Early RLAST comes before the expected last beat and a
rlast_early by last, rlast_missing  missing one on it, and every burst has at least two beats
by first and middle
cg_rt_drop.x_place_content:         A hit is known only at the end of the triangle pipeline
unknown_id and at_r by hit
cg_rt_leaf.x_last_position:         A leaf has no triangle past its last one
last[k] by hit[i] for i > k (6
bins)
==================================  ==========================================================

The one other bin, cg_rt_drop.x_place_content unknown_id_x_error, can
occur, but no test reaches it, so ``make coverage-rt`` fails (Section
12.9). It needs a beat of an ID with no burst outstanding that memory
answers with SLVERR or DECERR. The stray beats of the tests are all OKAY.

At the full size, ``make coverage-rt-full`` also leaves six hit positions
of leaves of 7 triangles (hit[0] to hit[5]) and four of leaves of 8
triangles (hit[2], hit[3], hit[5] and hit[6]). These can occur, but the
full-size cases do not reach them.

Some bins are reached by one test only. A ray that holds every record
(cg_rt_depth, full) is reached 4 times, all in test-rt-stack-limit. Error
beats dropped at R after their ray ended are reached only by
test-rt-rr03-far-apart for SLVERR and DECERR and by test-rt-random with seed
2 for RLAST (8 beats).

12.8 Run Time
-------------

From an empty coverage folder, with the cases already written by ``make
rt-cases``, ``make coverage-rt`` took 5 minutes 4 seconds of wall time with
three jobs on commit dff66da, while other work kept the load average of the
machine's 8 cores near 20. Its build took 2 minutes 29 seconds and its
longest run, test-rt-random with seed 2, 125 seconds. Nearly all of a build
is the C++ compile of the testbench. On commit 25274ab, with the load
average near 40, the same run took 8 minutes 14 seconds of wall time and 8
minutes of CPU time. With that data up to date, ``make coverage-rt-full``
took 15 minutes at that load. Its longest runs are test-rt-latency-ar and
test-rt-latency-node at the full size, 156 to 169 seconds each.

12.9 Known Issues
-----------------

The following are known issues of the unit's coverage. None of them fails
CI, because ``make coverage-rt`` is not yet part of ``make coverage``.

- ``make coverage-rt`` stops at the run of test-rt-resp-backpressure-errors.
  ``dv/coverage/coverage_rt.mk`` gives no arguments for that test, so the run
  takes the default arguments, which name a case folder that does not exist,
  and fails at its start. The figures of Section 12.6 predate that test and
  test-rt-apb-refused.
- When it last reached its report, ``make coverage-rt`` failed on the
  reachable bin of Section 12.7 that no test reaches. Its line and branch
  figures passed.
- Every write of CNT_CTRL in the tests is refused, so the counter enable and
  clear of this unit are neither checked nor covered.
- The second push into the response queue in one cycle is reached only at
  the full size. At the small size test-rt-errors reached it once on commit
  dff66da, and no run on commit 25274ab, after a change of the traversal
  step's timing. Several bins are reached by one test only (Section 12.7),
  so a change of the cases or of the timing can lose them too.
- The cover module reads internal signals of ``ttc_rt_fetch`` (its R
  register stage and burst state) and ``ttc_rt_trav`` (the live result
  flags, the stack depth and the top records). A change of those names or
  types stops its build.
- The arguments of the coverage runs repeat those of the tests in
  ``dv/rt/rt.mk``, so a change there must be made in
  ``dv/coverage/coverage_rt.mk`` too.

12.10 Not Run
-------------

The following were not run for the unit.

- The arithmetic unit tests in Verilator. Their lines are not measured.
- Functional coverage in the simulator. The simulator compiles the cover
  module and passes test-rt-small-errors with it, but only Verilator's
  coverage files are read.
- Seeds other than 1 in the coverage runs, except for the random test,
  which runs with seed 2 for the checked figure and with seeds 1 and 3 in
  ``make coverage-rt-full``.
- The proofs named by RR-01 and RR-03.
- The proof size in simulation.
- Expression and toggle coverage, and line coverage of continuous
  assignments and package functions.

13. Not Run
===========

The following were not run for this plan.

- The kernel traces (test-top-kernels) and the other full-size top-level tests
  in Verilator. Their line and branch coverage is not measured, because the
  full-size build runs too slowly for CI.
- test-top-random-state in Verilator. It starts from the random flop state of
  the simulator, which Verilator sets up in another way.
- Expression and toggle coverage, and line coverage of continuous assignments
  and package functions, which Verilator does not measure with line coverage.
- The checkers of the proofs (``dv/top/formal_bind.f``) in the Verilator
  builds. With them bound in, the errors test at the small size stopped at
  the ``a_places`` assertion of ``ttc_uniform_inv`` in both simulators.
- Functional coverage in the simulator. The covergroups are compiled and
  sampled in every simulator run, but only Verilator's coverage files are
  read.
- Gate-level simulation of the tests of this plan.
