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
test-small-*              random, errors, reset, hazards and exit_slots at the small size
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
4.2       Credits, returned one cycle   test-frontend-full, and every   cg_port.x_port_outcome
          after issue                   top-level test, whose fetch     (slot bins)
                                        model fails a slot that holds
                                        a credit and is not taken
4.3       Slot outcomes and their       test-frontend-full,             cg_slot.x_slot_outcome
          order                         test-top-exit-slots,
                                        test-top-errors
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
                                  test-frontend-full                    (exit_with_slot)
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
launch_release, quad0, hazards and simd_ports, and the random, errors and reset
tests again with seeds 2 to 8. The rate and corner-case tests need the 32 warps
of the full size and run in Verilator only in the separate full-size run of
Section 8.5. The coverage builds leave out the checkers of the proofs, which
the simulator's top-level runs bind in.

Only the RTL is measured, because ``dv/coverage/scope.vlt`` turns coverage off
in the testbench files. A line counts as hit when a statement on it ran. A
branch is each arm of an ``if``, of a ``case`` and of a conditional operator,
the empty ``else`` of an ``if`` included. The run fails below 90% of lines or
of branches, on a missing or unparsed coverage file, on a failing test and on
an exclusion that no longer matches exactly one source line.

Verilator places line points on procedural code only. Continuous assignments
and the functions of ``ttc_pkg`` and ``ttc_fp_pkg`` carry no point, so the
figures cover the 1,503 lines of procedural code of the RTL and say nothing of
the rest. Verilator 5.052 also never counts an ``if`` arm that holds only a
``return`` statement. The two such arms of ``align_limit`` in
``ttc_spipe_fp.sv`` ran, since their ``else`` arms count fewer calls than the
function body does, but they stay among the misses and are not excluded.

The figures are listed in the following table.

===============================  ========================  ====================  ======================
Configuration                    Lines                     Branches              Measured by
===============================  ========================  ====================  ======================
Unit tests, full size            1,491 of 1,491 (100.0%)   575 of 577 (99.7%)    make coverage
Top-level tests, small size      1,487 of 1,498 (99.3%)    567 of 576 (98.4%)    make coverage
Both, the checked figure         1,503 of 1,503 (100.0%)   577 of 579 (99.7%)    make coverage
Corner-case and rate, full size  1,497 of 1,498 (99.9%)    572 of 576 (99.3%)    make coverage-top-full
===============================  ========================  ====================  ======================

From a fresh clone with an empty home folder, ``make coverage`` took 7 minutes
34 seconds of wall time with two jobs on this machine, most of it in the C++
compile of the eight Verilator builds. An earlier run of fewer tests, while
other work shared the machine, took 10 minutes 38 seconds.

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
of Section 8.5 hits 439 of 469 (the full size has 16 subarrays against 8), and
the two together hit 465 of 469. The bins that neither run reaches are listed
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
size with the seven tests of Section 8.5 build and pass in Verilator 5.052. No
change to the testbenches was needed for this beyond the one the corner-case
tests were written with. Verilator stops a run at its first ``$error``, where
the simulator counts on, so a failing run in Verilator shows its first error
only. At the full size the top-level testbench runs at about 70 to 150 cycles a
second in the unoptimized coverage build.

10. Not Run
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
