.. ===========================================================================
.. rt_architecture.rst
.. Traversal unit pipeline and units
.. ===========================================================================

==================================================
Titicaca-OC Shadow-Ray Traversal Unit Architecture
==================================================

1. Pipeline
===========

A ray is taken into the intake stage, checked there, and either ends at once
or goes to setup, which computes its reciprocals and shear constants and
writes its data into two RAMs, one read by each test pipeline. Setup then
pushes the root fetch into the AR queue and starts the ray in traversal. From
then on the ray loops through four places until it ends: the AR queue, memory,
one of the two test pipelines, and the traversal step. Each place holds a ray
at most once, so every queue on the loop is bounded by the number of slots.

R beats are never held. The fetch unit registers each beat, finds its slot
and position from the ID and the slot's beat count, and sends it to the box
pipeline (node beats) or the triangle pipeline (leaf beats) in the next
cycle. Both pipelines take a beat in every cycle and have fixed latencies, so
the results of one burst leave in burst order. Traversal collects a node's
four results, or a leaf's triangles, per slot, and marks the slot ready for a
step when its burst is complete or a result ends the ray. Ready slots are
picked one per cycle in round-robin order, and the step either pushes the
next fetch into the AR queue or ends the ray into the response queue.

The latencies of the parts are listed in the following table, from their
localparams in ``ttc_fp_pkg`` and ``ttc_rt_pkg``.

=======================  =======  ==================================================
Part                     Cycles   Contents
=======================  =======  ==================================================
``ttc_fp_rcp``           5        Table, linear and quadratic terms, estimate,
                                  remainder check in two stages
``ttc_fp_ext_mul``       3        Product in two stages, rounding
``ttc_fp_ext_add``       4        Alignment, sum and anticipation, normalization,
                                  rounding
``ttc_fp_dot2``          5        Products in two stages with the alignment,
                                  sum and anticipation, normalization, rounding
``ttc_rt_box_core``      10       Differences, products, slab, interval, decision
``ttc_rt_box``           11       The core after the ray data read
``ttc_rt_tri_core``      26       Translate, shear, edge functions, det and T,
                                  bounds, compares
``ttc_rt_tri``           27       The core after the ray data read
=======================  =======  ==================================================

The end-to-end latencies and rates that these give are stated in the
datasheet (Section 8).

2. Units
========

The units are listed in the following table.

=====================  ==================================================================
Module                 Work
=====================  ==================================================================
``ttc_rt_intake``      Take, ray checks, root reference check, lowest free slot, the
                       two ray data RAMs (``ttc_ram_1r1w``)
``ttc_rt_setup``       Axis choice, three reciprocals on one ``ttc_fp_rcp``, Sx and Sy on
                       one ``ttc_fp_ext_mul``, ray data and root fetch
``ttc_rt_fetch``       AR queue with two pushes a cycle, AR issue, R register, per-slot
                       beat counts, RLAST and ID checks, error marks, drops, beats in the
                       pipelines per slot
``ttc_rt_box``         Ray data read, meta beside the core, one result per node beat
``ttc_rt_box_core``    Slab test of Section 5.3 of the datasheet
``ttc_rt_tri``         Ray data read, meta beside the core, one result per leaf beat
``ttc_rt_tri_core``    Watertight test, split by beat, with first-beat results per slot
``ttc_rt_trav``        Per-slot results, round-robin step pick, two step stages, stack
                       top records in flops and the records below in ``ttc_ram_sp``,
                       reference and step checks, ray ends
``ttc_rt_resp``        Slot tags, response queue, port register, slot release
``ttc_rt_csr``         APB4 registers on ``ttc_apb_decode``, ``ttc_counter_bank`` and
                       ``ttc_csr_status``, step limit, interrupt
``ttc_rt_top``         ``ttc_rst_sync`` and wiring
=====================  ==================================================================

3. Intake and Setup
===================

The intake stage holds one ray. The ray checks of the datasheet (Section 5.2)
are made on the binary32 words and the root reference there, and a ray that
ends at once goes to the response queue with its slot, which is released
like any other when its response is taken. ``req_ready_o`` is low while no
slot is free or the stage cannot move on.

Setup keeps the rays in a small buffer of entries, one per ray from its accept
to its RAM write. The reciprocal unit takes the kz, kx and ky components of a
ray in three cycles in a row, so setup accepts a ray every three cycles. Sz
leaves the reciprocal first, and Sx and Sy are formed on the multiplier in the
two cycles after it. The ray's data is written into both RAMs in one cycle,
and the root fetch and the start of the ray in traversal leave in that cycle.
The AR queue and memory each add at least one cycle, so no beat of the ray can
read its data before it is written.

4. Fetch and R Channel
======================

The AR queue holds one entry per slot, because a ray has at most one fetch
queued or outstanding. It takes the root fetch of setup and the next fetch of
traversal in the same cycle, root first, and issues in order. ARID is the
slot, and ARLEN follows the kind and the triangle count of the fetch.

Each R beat is registered with its ID, data, response and last flag. The
slot's beat count gives the child or the triangle and its beat. A beat of an
ended ray, or of a slot with no burst outstanding, is dropped there. A wrong
RLAST or an error response sets the beat's error mark, which travels with the
beat through its pipeline. The unit counts per slot the beats that are in the
pipelines, and reports a slot quiet when it has no fetch queued, no burst
outstanding and no beat in a pipeline.

5. Test Pipelines
=================

5.1 Box Pipeline
----------------

The box pipeline reads its ray's origin, reciprocals and interval in the
cycle the beat arrives and starts the core one cycle later. The core forms
the six differences in parallel ``ttc_fp_ext_add`` units and the six slab
distances in ``ttc_fp_ext_mul`` units, then the near and far distances per
axis, the entry and exit, and the decision with its margin. The margin test
compares the exact difference of entry and exit with 2^-21 of the larger
magnitude, which gives the same outcome as the rounded difference of the
datasheet, because the bound is representable and rounding is monotone.

5.2 Triangle Pipeline
---------------------

The triangle core is split by beat. A first beat translates v0, v1 and the x
and y of v2, shears A and B, forms Az, Bz and the edge function W, and writes
its results for its slot into three buffers (``ttc_ram_1r1w``, 352 bits per
slot in all). A second beat translates the z of v2, completes the shear of C,
forms Cz, U and V, and then det, T and the bounds. One beat arrives per
cycle, so the two parts share the translate adders, the shear units and the
edge units, selected by the kind of the beat in each stage. The core holds 10
``ttc_fp_ext_add``, 8 ``ttc_fp_dot2`` and 4 ``ttc_fp_ext_mul`` units. A
second beat that follows its own first beat in the next cycle reads its
buffer row while it is written, so that row is forwarded from the write
port.

6. Traversal
============

Each slot holds its node's four results (hit and reference), its top stack
record of three references, its stack depth, its step count and its state
(idle, waiting for its burst, ready, or in the step pipeline). A child whose
reference breaks a rule is marked with the reserved kind as it arrives, so
the step only tests the kind.

The step takes two stages. The first decides from the node's hit children
or the top record what comes next, and starts the stack RAM access: a write
of the top record when a push meets a used top record, or a read of the
record below when a pop meets an empty top record. The RAM holds one row per
slot and level below the top. The second stage takes the popped record from
the RAM, checks the reference and the step count, and pushes the fetch into
the AR queue or ends the ray. A slot has at most one step in flight, because
its next step needs a new burst or an end, so the stages never meet the same
slot twice.

7. Responses and Slot Release
=============================

The response queue holds the ends of the intake and of traversal in
completion order, both in one cycle side by side, the intake's first. Each
slot has at most one end in the queue or at the port, so the queue of one
entry per slot never overflows. The port register loads from the queue head,
or straight from an end while the queue is empty. The tag of each slot is
written at its allocation and read with its end.

A slot is released in the cycle after its response is taken, or later, when
the fetch unit reports it quiet. A stalled response port therefore never
stops the R channel, and stops the intake only through the slots that it
keeps busy.

8. Sizes and RAMs
=================

At the full size the two ray data RAMs are 32 rows of the box and triangle
ray data, the three first-beat buffers of the triangle core are 32 rows each,
and the stack RAM has 32 x 15 rows of three 32-bit references. Under the
define ``TTC_ASAP7_MACROS`` the wrappers map them to ``fakeregfile_32x46``
and ``fakeram7_256x32`` macros. The arithmetic is the same at every size.

9. Generic Parts
================

The unit reuses the reset synchronizer, the RAM wrappers, the APB decode, the
counter bank and the status registers of the other blocks, and the binary32
parts of the operand collector's scalar pipeline. The extended-format adder,
multiplier and sum of two products are built on the operand collector's
multiplier, alignment, leading-zero anticipation and rounding parts, which
take width parameters for this, so there is one copy of each circuit.
