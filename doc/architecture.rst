.. ===========================================================================
.. architecture.rst
.. Titicaca-OC microarchitecture
.. ===========================================================================

==============================
Titicaca-OC Microarchitecture
==============================

1. Overview
===========

Titicaca-OC follows the scalar-vector organization of "Characterizing Scalar
Opportunities in GPGPU Applications" (Section IV): one vector register file
shared by the SIMD and scalar paths with no separate scalar file, one collector
unit per scalar pipeline position that holds the operands of one active lane,
an arbiter that is free to choose the lane component that avoids a bank
conflict, the three issue conditions (barrier, scoreboard, operand stage not
stalled), overflow of scalar work onto the SIMD pipelines, and no
transcendentals on the scalar path. The dynamic detection of uniform vectors
that the paper cites is the basis for the uniform tags.

The units are listed in the following table.

=========================  =============================  ==================================================
Unit                       Modules                        Function
=========================  =============================  ==================================================
Instruction buffer         ``ttc_ibuf``                   Two decode slots per cycle, 2-entry FIFO per warp
Warp scheduler             ``ttc_warp_sched``             Warp states, barrier, readiness, two picks
Scoreboard and U tags      ``ttc_scoreboard``             Pending writes, pending-read counts, U bits
Operand collectors         ``ttc_collect``, ``ttc_vcu``,  8 vector and 4 scalar collectors, dispatch
                           ``ttc_scu``
Bank arbiter               ``ttc_bank_arb``               Per-subarray grants, flexible scalar placement
Register file              ``ttc_vrf``, ``ttc_ram_sp``    16 subarrays, read crossbar
Scalar pipelines           ``ttc_spipe`` and submodules   Two 4-stage INT32 and binary32 pipelines
Writeback                  ``ttc_wb``                     Five write sources, uniform detector, expansion
Configuration              ``ttc_csr``, ``ttc_counters``  APB4 registers, modes, errors, counters
Reset                      ``ttc_rst_sync``               Reset release synchronizer
=========================  =============================  ==================================================

The flow of an instruction is as follows. The fetch side writes decoded
instructions into the per-warp buffers. Every cycle the scheduler evaluates the
head of every warp against the scoreboard and the free collectors and picks at
most one instruction for the vector slot and one for the scalar slot. The picked
instruction is written into a collector, which requests its source quads from
the bank arbiter. Captured operands leave on a dispatch port or enter a scalar
pipeline. Results come back through the writeback unit, which writes them to
the register file under the U-tag rules and clears the pending write.

1.1 Pipeline
------------

The stages of an instruction with no contention are listed in the following
table. t is the issue cycle.

=====  ==========================================================================
Cycle  Step
=====  ==========================================================================
t-1    Slot written into the warp's buffer
t      Readiness of every head, greedy-then-oldest pick, collector pre-selected,
       instruction written into the collector at the end of the cycle
t+1    Scoreboard arrays updated from the registered issue. Collector requests
       from flops, arbitration, subarray access at the end of the cycle
t+2    Read data through the crossbar, captured at the end of the cycle. Reads
       released to the scoreboard
t+3    Dispatch valid on a port, or scalar pipeline request from flops
t+4    Scalar pipeline stages 1 to 4 (multiply partial products, multiply tree
...    and addend alignment, wide add with leading-zero anticipation, normalize
t+6    and round)
t+7    Scalar result in the writeback queue, write request, grant, write
=====  ==========================================================================

Flow control is by valid and ready on every port, by credits between the fetch
side and the instruction buffer, and by credits between the scalar collectors
and the scalar result queues. The scalar pipelines never stall.

2. Register File
================

The register file contains 16 single-port subarrays of 512 rows x 256 bits, four
banks of four quads. Register r of warp w is placed in bank (r + w) mod 4 at row
{w, r[5:2]}, so register 0 of neighbouring warps falls in different banks. Quad
q holds lanes 8q to 8q+7.

Each subarray sits behind ``ttc_ram_sp``, which has one address, a chip enable,
a write enable per 32-bit lane and a read output registered one cycle after the
access. Lane write enables are needed because partial-mask writes must not
disturb inactive lanes. For ASAP7 the wrapper body (define
``TTC_ASAP7_MACROS``) is built from ``fakeram7_256x32`` macros, one per lane and
two deep, because these macros have no write mask. The default body is a
behavioural model used in simulation and proofs.

The read crossbar in ``ttc_vrf`` gives every collector source the four quads of
its bank in the cycle after the grant.

3. Instruction Intake
=====================

``ttc_ibuf`` takes up to two slots per cycle into a 2-entry FIFO per warp. Slot 0
is older when both slots name one warp. Slots are checked against the warp state
and the launch generation held by the scheduler. The fetch side works with
credits, one per buffer entry, returned on ``dec_credit_o`` one cycle after the
entry's instruction issues. A slot therefore never waits for room, and a warp
held at a barrier cannot block the decode port.

EXIT removes the warp's younger buffer entries, including a slot taken in the
same cycle. Slots of an ended program are recognized by their launch generation
and dropped without an error, so a fetch side that decodes past EXIT never
raises an error or feeds a relaunched warp with old instructions. A stale slot
dropped from an active or waiting warp still returns its credit: the buffer
counts such credits per warp as owed and pays one in the cycle after each cycle
in which the warp issues nothing, so an issue's credit goes first. An EXIT of
the warp cancels the credits still owed, those of slots dropped in its own
cycle included.

4. Issue
========

``ttc_warp_sched`` holds the state of every warp (free, active, waiting,
draining), an age matrix in launch order, and the greedy warp of each issue
slot. Every cycle it evaluates the head of each warp.

- A head retires at issue when it is a control instruction, a reserved opcode,
  or an ALU, SFU or memory instruction with an all-zero mask. It needs only an
  active warp and uses the vector slot.
- Any other head is ready when its warp is active, the scoreboard reports no
  RAW, WAW or WAR hazard, and a collector of the needed kind is free.
- A head is scalar-eligible when its opcode is in the scalar set, its mask is
  not zero, the mode is not off, and either its hint is set or the mode is
  hint-plus-U and every register source is U.

Each slot issues from its greedy warp while that warp's head is ready,
otherwise from the oldest ready warp, which becomes its greedy warp. With no
scalar collector free and overflow allowed, scalar-eligible heads join the
vector slot's candidates. The two slots never pick the same warp.

The issue loop of scoreboard lookup, pick and scoreboard update does not fit one
2.5 ns cycle. The scoreboard therefore registers each issue and updates its
arrays one cycle later. In that cycle the hazard check of the warp's next head
compares against the registered issue (same-warp bypass). Warps share no
registers, so no other bypass is needed.

5. Scoreboard and Uniform Tags
==============================

``ttc_scoreboard`` holds, per warp and register, a pending-write bit, a 4-bit
pending-read count and the U bit (2,048 of each). A 4-bit count covers every
collector, so no issue waits on a full count.

- Issue sets the destination's pending write and adds one to the count of each
  distinct register source.
- A collector releases its reads once all its sources are captured, over two
  release ports.
- The writeback unit clears the pending write from the registered grant of the
  last subarray write of the result, expansion writes included, and writes U at
  the same time.

No write to a register can land between the issue of an instruction and the
capture of its sources, because older writes have landed (RAW) and younger
writers cannot issue (WAR). The U bits of the sources are therefore read at
issue and carried in the collector. The destination's U bit is looked up at
writeback, where only this instruction can have changed it.

The U invariant is stated on the values that reads return: while U is set, every
lane of quad 0 holds the register's value, and every read returns that value in
every lane, while quads 1 to 3 may be stale. While U is clear, every quad is
current.

6. Operand Collectors and Dispatch
==================================

A vector collector holds one instruction and three 1,024-bit operands. A scalar
collector holds one instruction and three 32-bit operands, the value of one
active lane. SFU work and memory work may each hold at most three of the eight
vector collectors.

A vector source requests quad 0 alone when it is U, and otherwise every quad
holding an active lane. A scalar source requests quad 0 when it is U, and
otherwise any one quad holding an active lane, leaving the choice to the
arbiter. Immediates are broadcast without a read. Collector requests are driven
from flops, so the arbiter sees registered request vectors.

SIMD work is bound to SIMD port 0 or 1 when its valid first rises. Port 0 takes
the oldest ready unbound collector and port 1 the oldest one left. A memory
collector is offered to the LSU port only when no older memory instruction of
the same warp is still in a collector. Scalar collectors dispatch to either
scalar pipeline while that pipeline holds a credit for its result queue. A
scalar collector counts as free for issue in the cycle in which it is certain
to dispatch.

7. Bank Arbiter
===============

``ttc_bank_arb`` grants each subarray to at most one request per cycle. Writes
and expansion reads come first, round-robin among them. Fixed reads follow,
round-robin among collector sources. Flexible scalar reads are placed by one
allocator per bank with rotating priority, in parallel with the fixed requests.
A quad counts as free for them when no write or fixed read requests it, and
quads 1 to 3 are preferred to quad 0, which carries every U read and compressed
write. Starvation guards bound the wait of both reads and writes.

8. Scalar Pipelines
===================

Each ``ttc_spipe`` has four stages and accepts one instruction per cycle. The
24 x 24 significand multiply and the 32 x 32 integer multiply span two stages.
The FMA addend alignment runs beside the multiply, the wide add with
leading-zero anticipation follows, and normalize and round close the last
stage. Stage registers load only for a valid instruction.

9. Writeback and Uniform Detector
=================================

``ttc_wb`` takes the three writeback ports and the two scalar pipelines, each
through its own queue, and turns each result into subarray write requests in the
destination's bank. A 32-lane equality tree marks full-mask vector results whose
lanes are equal. A full-mask scalar result is uniform without it. A partial-mask
write to a U register first reads quad 0 with write priority, merges the new
active lanes with the old uniform value, and writes every quad.

9.1 Write Rules
---------------

The write rules and the U invariant are given in the interface specification
(Section 8.2). Detection is enabled when the scalarization mode is hint-plus-U
or compression is on. The equality tree runs when a result enters its port
queue, and the outcome is stored with the entry, which is safe because the mode
changes only while the block is idle. An expansion takes three cycles per
result: the quad-0 read, the merge, and the write of every quad.

10. Configuration and Counters
==============================

``ttc_csr`` holds the APB4 registers: mode, status, error status and enable,
and counter control. Its APB decode (``ttc_apb_decode``) and its error status,
interrupt and counter control registers (``ttc_csr_status``) are shared with
the register blocks of the other two units. ``ttc_counters`` holds eleven
64-bit activity counters.
Events are registered once before they are added, which keeps the counter
adders off the issue and arbitration paths. The instruction set, the error
outcomes and the register map are given in the interface specification
(Sections 5, 9 and 10).

The bank arbiter's starvation guards give the bounds of the interface
specification (Section 11). A read refused for 8 cycles is promoted ahead of
writes on its subarray. Writes that have lost one subarray to promoted reads for
8 cycles in a row block promotion there for one cycle. The write age is kept
per subarray, not per write request, because per-request ages would let
writers re-age while a promoted read waits, and the read bound would then hold
only while there are no more write sources than the write limit.

11. Power
=========

Reads and writes activate only the subarrays that they need. Idle collectors and
unused operand slots hold their flops still through flop enables. The scalar
pipeline stages load only for a valid instruction, and operands that the
selected operation does not use are isolated.
