.. ===========================================================================
.. design_review.rst
.. Review findings and the runs that cover them
.. ===========================================================================

=============
Design Review
=============

1. Findings
===========

The plan was reviewed against the requirements before the RTL was written, by
working concrete cases through it. Every finding below changed the plan. The
test or run named in the last column covers it. Top-level tests are named by
their make target (``make test`` runs all of them), and proofs by their make
target under ``make formal``.

The findings are listed in the following table.

=====  =================================================  ========  ==========================================  ==========================================
ID     Failing case                                       Severity  Fix                                         Test or run
=====  =================================================  ========  ==========================================  ==========================================
DR-01  Two SIMD collectors ready and both SIMD ports      Serious   A SIMD collector is bound to one port when  test-top-simd-ports, test-collect-full
       ready: both ports pick the oldest, and one                   its valid first rises. Port 0 takes the     and -small (both ports ready, each one
       instruction is dispatched twice. With port 0                 oldest unbound collector and port 1 the     stalled), formal-dispatch (proved)
       stalled, port 1 takes it and port 0 has to drop              oldest one left. Valid never depends on
       valid                                                        ready
DR-02  ADD r5,r1,r2 with an all-zero mask marks r5        Serious   Zero-mask and control instructions mark     test-top-zero-mask, test-frontend-full
       pending and counts reads of r1 and r2 that                   nothing and take no collector
       nothing clears, so the warp hangs and the block
       is never idle
DR-03  EXIT in slot 0 and another instruction of the      Serious   EXIT removes the warp's younger entries,    test-top-exit-slots, test-frontend-full
       same warp in slot 1: the second stays in the                 including a slot taken in the same cycle.
       buffer of a draining warp, which never ends, or              Slots of a draining warp are dropped
       issues after a relaunch                                      without error
DR-04  ST then LD of one warp: the store waits on a       Serious   Memory collectors dispatch in program       test-top-mem-order, test-collect-full
       bank conflict and the load reaches the LSU                   order per warp. The barrier arrive waits
       first. A store before BAR is overtaken by                    until the warp has no undispatched memory
       another warp's load after the barrier                        instruction
DR-05  A compressed write to bank 0 quad 0 while          Serious   A write refused for 8 cycles blocks read    formal-arb (read and write bounds),
       collectors keep reading U registers there:                   promotion on its subarray. Read bound 48    test-arb-full, test-top-quad0,
       promoted reads win in turn and the write is                  and write bound 44 cycles                   test-top-scalar-busy
       never granted
DR-06  Arbitration with round-robin over about 17         Serious   Flop-driven request vectors, one flexible   make synth (full size, arbiter paths),
       requesters and a serial placement of 12                      allocator per bank in parallel, pending     make pnr-arb (full size) and pnr-arb_vrf
       flexible reads is 28 to 30 logic levels                      write cleared from the registered grant     (small size, with the macros)
DR-07  The issue loop (lookups, pick, scoreboard          Serious   Scoreboard update one cycle after the       test-top-hazards, test-frontend-full,
       update) is 20 to 23 levels and cannot simply be              pick, with a same-warp bypass against the   formal-hazard (proved), make synth
       pipelined                                                    instruction issued in the previous cycle
DR-08  Four scalar collectors each busy four cycles       Serious   A scalar collector counts as free in the    test-top-scalar-rate, target (b) in
       cap scalar issue at 1.0 per cycle, and conflicts             cycle it is certain to dispatch. Flexible   test-top-kernels, test-top-peak-rate
       put target (b) at risk with overflow forbidden               reads prefer quads 1 to 3
DR-09  Proofs at the small size with full collectors,     Serious   Arbiter proved alone with free requests.    formal-arb and formal-grant, and the
       32-bit data and the FMA in one cone do not                   Top-level proofs with tags and free         top-level formal-hazard, formal-dispatch,
       finish                                                       datapath values, U property on one tracked  formal-uniform and formal-credit, all
                                                                    register, invariants between units          proved by k-induction
DR-10  "All lanes hold one value" is false on the         Minor     The invariant is stated on quad 0 and on    test-top-compress, formal-uniform (proved),
       array under compression, where quads 1 to 3 are              the values that reads return                test-top-expand-reader
       stale
DR-11  A 2-bit pending-read count makes the fourth        Minor     4-bit counts, enough for every collector    test-top-readers, test-frontend-full
       reader of one register wait
DR-12  A scalar result queue smaller than the credit      Minor     Eight entries per scalar pipeline           test-top-scalar-rate, test-top-peak-rate
       round trip throttles the scalar pipelines
DR-13  A launch and the warp's first slot in one          Minor     Registered arrive and warp-done, no space   test-top-launch-release,
       cycle, or a release in the cycle BAR issues,                 for a warp that is not active, a launched   test-frontend-full
       meet a warp state that is not yet updated                    warp takes slots from the next cycle
DR-14  An execution neighbour that is not reset           Minor     Neighbours are reset with the block         test-top-reset, test-top-reset-traffic
       returns a pre-reset result for a register that               (interface specification, Section 2)
       is pending again after relaunch
DR-15  SoftFloat defines no min or max, and its NaN       Minor     minimumNumber and maximumNumber with -0     test-spipe (signed zeros and NaNs in both
       depends on the build, so a reference built from              below +0, and the canonical NaN of          operand orders)
       compares depends on operand order                            softfloatpy
=====  =================================================  ========  ==========================================  ==========================================

2. Second Review
================

A second reading of the plan found three more cases. They are listed in the
following table.

=====  =================================================  ========  ==========================================  ==========================================
ID     Failing case                                       Severity  Fix                                         Test or run
=====  =================================================  ========  ==========================================  ==========================================
DR-16  Warps 0 and 1 each hold BAR and one more           Serious   The fetch side reserves a buffer entry      test-top-launch-release and every
       instruction, and a further slot of each waits                with a credit before it presents a slot,    top-level test (the fetch model obeys the
       on the decode port. Warp 2's BAR is behind them,             and gets the credit back when the entry's   credit rule, and the reference model fails
       so the barrier is never released and the block               instruction issues. A valid slot then       a slot that holds a credit and is not
       hangs                                                        never waits                                 taken)
DR-17  Instructions decoded past EXIT reach a free        Serious   Each launch carries a generation, and       test-top-exit-slots, test-frontend-full
       warp (a sticky error on a correct program) or                slots of an ended generation are dropped
       a relaunched warp (old instructions run as the               silently
       new program)
DR-18  The hint is undefined. r3 = r1 - r2 with r1 =      Serious   The hint is defined as a promise that       Reference model check in every
       100 + lane and r2 = lane is uniform in its                   every register source holds one value in    top-level test, test-top-kernels
       result, but a scalar read of the two sources may             its active lanes (interface                 (hints truthful by construction),
       use two lanes and write 92                                   specification, Section 6.2)                 test-top-expand-reader
=====  =================================================  ========  ==========================================  ==========================================

3. SIMT Reconvergence Unit
==========================

The plan of the SIMT reconvergence unit was reviewed in the same way before its
RTL was written. Every finding below changed the plan. The findings are listed
in the following table.

=====  =================================================  ========  ==========================================  ==========================================
ID     Failing case                                       Severity  Fix                                         Test or run
=====  =================================================  ========  ==========================================  ==========================================
SR-01  BRX splits threads 0 to 3, and threads 0 and 2     Serious   Every thread waiting at the sync barrier    test-simt-prog-warpsync-disjoint
       reach WARPSYNC with masks 0x3 and 0xC. With one              keeps its own sync mask, and is released    (two disjoint sets arrive interleaved
       OR-ed member mask of 0xF, thread 1's arrival                 when every thread of that mask waits there  with a flag between them),
       releases nobody, while thread 3 spins on a flag              or has exited                               formal-simt-threads (sync release
       that thread 1 sets after its WARPSYNC. The warp                                                          proved per thread)
       hangs with a thread ready, so no fault is raised
SR-02  Spin lock inside a BSSY/BSYNC region: the          Serious   A rotation may choose a thread waiting at   test-simt-prog-spin-lock (finishes only
       winner waits at the BSYNC for the spinners,                  a convergence barrier, which releases that  through early releases, counted),
       which spin on the lock that the winner would                 barrier's waiting threads and removes them  test-simt-fairness, formal-simt-threads
       release after the BSYNC. A rotation over ready               from its member mask. The sync barrier      (progress over ready and
       threads only lets them spin forever                          stays strict                                convergence-waiting threads, proved)
SR-03  The check that every thread's path equals its      Serious   Path equality only for programs whose       test-simt-path-faults (planted faults,
       path run alone fails on every correct run of the             threads do not communicate. Lock and        each form of path check fails on at least
       spin-lock program, because the spin iterations               WARPSYNC programs check mutual exclusion,   one)
       depend on the interleaving                                   one entry per thread, final memory and
                                                                    paths with spin iterations collapsed
SR-04  The progress bound at 4 threads and a limit of     Minor     The limit width is a configuration field,   formal-simt-threads (bound of N x L
       255 is about 1,000 events of at least 9 cycles               2 bits in the proof configuration. The      passes proved by k-induction with the
       each, far past any bounded proof                             bound is N x L passes of the warp           pointer-distance lemma),
                                                                                                                test-simt-fairness (limit 1 and 255)
SR-05  An event for a free warp is taken and dropped      Minor     Ready never depends on the checks. A        test-simt-errors (every error case under
       with no response, which breaks "every accepted               failing request is taken, discarded,        traffic), formal-simt-order (one
       request gets exactly one response". Holding                  counted and flagged. The response rule      response per accepted request, proved)
       ready low instead would block every warp behind              covers requests that pass the checks
       it
=====  =================================================  ========  ==========================================  ==========================================

4. Coalescing Load-Store Unit
=============================

The plan of the load-store unit was reviewed in the same way before its RTL was
written. The reviewer also recomputed the entry and slot counts, the latency of
the first AR or AW and the depth of the two replay loops and of the hazard
check, and found them sound. Every finding below changed the plan, except
LR-07, which a review of the finished RTL found and which changed the gather
unit. The findings are listed in the following table.

=====  =================================================  ========  ==========================================  ==========================================
ID     Failing case                                       Severity  Fix                                         Test or run
=====  =================================================  ========  ==========================================  ==========================================
LR-01  Warp 0 sends store S, fence F and load L1. S is    Serious   A fence orders only earlier accesses. Each  test-lsu-fence-traffic (a fenced warp
       acknowledged, but before L1 writes back the warp             warp counts its incomplete accesses in two  keeps sending later loads), make model
       sends L2, L3 and so on. One count per warp never             counters by epoch, the fence closes the     (fence progress under later requests,
       reaches zero, so F never completes although the              current epoch and completes when that       and the planted one-counter fault),
       only access it orders finished long ago                      epoch's count is zero. One fence pending    formal-lsu-hazard (fence order, proved).
                                                                    per warp, a second one held in the intake   The completion bound is not proved
LR-02  A global load with an empty mask, or with every    Serious   An instruction with no lane left after the  test-lsu-empty-mask (empty-mask and
       lane misaligned, takes a gather slot and issues              checks takes one empty pass or coalescer    all-lanes-failed loads and stores on
       no sector, so it never completes and its slot is             cycle that touches no bank and no AXI       both spaces, then a fence),
       never freed. A shared store with an empty mask               channel and carries its completion          formal-lsu-order (at most one writeback
       has zero passes and never lowers its warp's                                                              per load, proved), formal-lsu-smem
       count, so later fences hang                                                                              (passes equal the conflict degree or
                                                                                                                one, proved)
LR-03  A shared store is in the bank stage when reset     Serious   A word written by a store in flight at a    test-lsu-reset-traffic (stores in every
       is asserted. Whether the bank holds the new word             reset is undefined until written again.     stage, then reads of those words after
       depends on the edge, so a model that applied the             The model marks it unknown and skips        rewriting some of them),
       store reports a false mismatch. Likewise a                   lanes that read it. Error responses come    test-lsu-first-cycle
       global write in flight at the reset                          at addresses that the model knows
LR-04  Ten one-sector global loads complete one per       Serious   Latencies are stated for an otherwise idle  test-lsu-stream and test-lsu-latency (the
       cycle while a shared load arrives every cycle.               unit with the port ready. The writeback     stated rates and latencies),
       Round robin gives each every other cycle, so the             port carries one result per cycle, shared   test-lsu-wb-backpressure (all three
       tenth load writes back 10 cycles after its last              among its sources. Shared rate one pass     sources waiting, every result arrives)
       R beat, not 4. Sub-word store passes take two                per cycle for loads and word stores, one
       cycles, not one                                              per two cycles for sub-word stores
LR-05  A store writes sectors s0 and s1 and B(s1)         Minor     The count rises by one per sector write     test-lsu-reverse-b (a memory that answers
       arrives before B(s0). Lowering the warp's count              allocated and falls by one per B. The       a store's sectors in reverse order before
       on the instruction's last-issued sector's B                  instruction's own unit is removed when the  a fence), make model (data and fence
       would release a fence early                                  coalescer finishes it                       checks, and the planted fault),
                                                                                                                test-lsu-model-cases
LR-06  The per-byte highest-lane store merge inside the   Minor     The loop registers the served mask. The     make synth-lsu (merge stage into the AXI
       coalescer's one-cycle loop adds about 12 levels              merge is done in the next stage, beside     queue +119.8 ps before repair),
       to its 12, about 2.6 to 3 ns                                 the hazard check                            make pnr-lsu_coalesce
LR-07  Slot 2 is complete while slots 0 and 1 hold a      Serious   Complete slots are offered in round-robin   test-lsu-slot-fairness (both sizes, every
       stream of fully coalesced global loads, the                  order from the slot after the last offer.   load written back within the completion
       memory answers in 10 cycles and the writeback                The offer stays registered and still while  bound), test-lsu-slot-fairness-fault (the
       port is ready one cycle in 30. The lowest-                   it waits, so a complete slot waits for at   lowest-first rule on a copy fails it),
       numbered complete slot is offered each time, and             most NumSlots - 1 other offers              formal-lsu-progress
       slots 0 and 1 complete again before each offer
       is taken, so slot 2 is never offered while the
       stream lasts
=====  =================================================  ========  ==========================================  ==========================================

5. Shadow-Ray Traversal Unit
============================

The plan of the traversal unit was reviewed in the same way before its RTL was
written. The reviewer also recomputed the R channel use at a 64-cycle memory,
the setup rate, the three latency limits, the ports of the stack and ray data
RAMs and the queue bounds, found them feasible, and found the watertightness
argument sound. Every finding below changed the plan. The findings are listed
in the following table.

=====  =================================================  ========  ==========================================  ==========================================
ID     Failing case                                       Severity  Fix                                         Test or run
=====  =================================================  ========  ==========================================  ==========================================
RR-01  Slots 0 and 1 each fetch a one-triangle leaf and   Serious   The triangle pipeline takes a beat in       test-rt-rr01 and test-rt-small-rr01
       memory interleaves their beats, first beats in               every cycle. The first beat's part leaves   (second beats of several IDs in
       cycles 100 and 101, second beats in 102 and 103.             its results per slot and the second         consecutive cycles), test-rt-stream,
       A triangle pipeline that takes one triangle                  beat's part completes the test. The two     test-rt-arith-tri-rate and
       every two cycles is busy in 103, RREADY is always            parts share operators, because one beat     test-rt-arith-tri (interleaved slots)
       high and nothing queues the beat, so slot 1's                arrives per cycle
       triangle is lost and the slot hangs
RR-02  d = (2^-140, 0, 0) is a valid ray, but its         Serious   Inside the tests every value has a 24-bit   test-rt-arith-box-touch (touched boxes
       reciprocal overflows binary32, so the x entry of             significand and a 12-bit exponent, so       with subnormal, tiny and largest-finite
       a box at x = 2^-14 is +inf and the touched box is            nothing overflows or underflows for finite  values, none rejected), test-rt-arith-box,
       rejected. A lower bound of 2^127 with the origin             inputs and the relative margin of 2^-21     test-rt-arith-rcp, test-rt-arith-tri
       at -2^127 overflows the subtraction, slab                    holds. An infinite direction component is   (largest finite vertices), test-rt-errors
       distances near 2^-150 round to 0, and an                     an invalid ray                              (invalid rays)
       infinite direction component gives NaN shear
       constants
RR-03  Slot 3's 8-beat leaf: triangle 0 hits and beat 5   Minor     The order of the burst decides. An error    test-rt-rr03-back-to-back and
       carries SLVERR 3 cycles after beat 2, before the             travels as a mark with its beat's latency,  test-rt-rr03-far-apart at both sizes
       hit leaves the pipeline, and the ray ends as a               the first of a hitting triangle and an      (error beat before, on and after the
       memory error. With the beats 30 cycles apart the             error beat in the burst ends the ray, and   hitting triangle), test-rt-errors
       hit responds first and the error beat then gives             anything of an ended ray is dropped and
       a second response                                            counted, never a second response
=====  =================================================  ========  ==========================================  ==========================================

6. Findings on the Finished Design
==================================

The findings below were found on the finished RTL and its layout constraints,
by working cases through the specification and the constraint file. Each
changed the design or the constraints of every block named. The findings are
listed in the following table.

=====  =================================================  ========  ==========================================  ==========================================
ID     Failing case                                       Severity  Fix                                         Test or run
=====  =================================================  ========  ==========================================  ==========================================
DR-19  Warp 4 runs to its EXIT and is launched again      Serious   A slot dropped because its gen is stale     test-top-relaunch-stale and
       with gen 1. The fetch side presents two slots of             while its warp is active or waiting         test-small-relaunch-stale (fail on the
       the first program with the new credits. Both are             returns its credit, one per cycle in        old design, warp never ends),
       dropped and no credit returns, so the fetch side             cycles without an issue of the warp. An     test-frontend-full and -small
       holds none and warp 4 never ends                             EXIT cancels the credits still owed
DR-20  Every output has a minimum delay of 50 ps, so no   Serious   Outputs get a minimum of -30 ps, so every   make pnr, pnr-simt, pnr-lsu and pnr-rt
       output hold check can fail, while every input                output must hold until 50 ps after the      (no negative hold slack at WC and BC in
       assumes that its driver holds until 50 ps after              edge. The hold repair may add as many       any run)
       the edge. Hold between units at full size is                 cells as the ports need
       checked by no run
DR-21  The false path from ``rst_ni`` holds in every      Serious   The exception reaches only the reset        make pnr, pnr-simt, pnr-lsu and pnr-rt
       unit run, where ``rst_ni`` is the synchronized               synchronizer's flops, and a unit run        (recovery and removal on ``rst_ni`` in
       reset of every flop, so recovery and removal of              times ``rst_ni`` like any other input       every unit run)
       the reset tree are checked by no run
=====  =================================================  ========  ==========================================  ==========================================
