.. ===========================================================================
.. simt_architecture.rst
.. SIMT reconvergence unit pipeline and units
.. ===========================================================================

================================================
Titicaca-OC SIMT Reconvergence Unit Architecture
================================================

1. Pipeline
===========

Every launch and every event that passes its check is one pass through a
six-stage pipeline. The pass reads both state rows of its warp, applies the
event, makes the barrier releases, chooses the next group, writes both rows back
and queues the response. Nothing inside the pipeline stalls. The intake starts a
pass only while the passes in flight plus the queued responses leave room in
the response queue, so the pipeline never has to hold a pass.

The stages are listed in the following table. Stage S0 is the cycle in which the
request is taken.

=====  =============  ===============================================================
Stage  Unit           Work
=====  =============  ===============================================================
S0     Intake         Arbitration, warp state check, credit, RAM read address
S1     Update         Both rows arrive from the RAMs, the event is applied
S2     Update         Convergence and sync barrier releases, ready masks
S3     Select         Rotation leader, continuation check, first level of the
                      minimum-PC tournament
S4     Select         Second level of the tournament, leader PC by the three rules
S5     Select         Early release, group mask, row write, response push, warp
                      state, fairness counter and rotation pointer
=====  =============  ===============================================================

The response is valid in the cycle after S5, six cycles after the request was
taken. A warp has at most one pass in the pipeline, because its warp state is
busy from the take to the push and an event for a busy warp is discarded. A
later pass of a warp therefore always reads the rows that the earlier one wrote
in S5, and the RAMs need no bypass.

The minimum over N thread PCs is a two-level tournament. The first level
compares every pair inside each group of eight threads and selects the winner
of each group, and the second compares every pair of the group winners. Each
level is one stage.

2. Units
========

The units are listed in the following table.

======================  ==============================================================
Module                  Job
======================  ==============================================================
``ttc_simt_pkg``        Configuration struct, operation and response encodings, port,
                        row and pass structs, register map
``ttc_simt_intake``     Launch and event arbitration, warp states, checks, response
                        credits, stage 1 register
``ttc_simt_state``      Thread and barrier rows in two RAMs
``ttc_ram_1r1w``        Generic one-read one-write RAM wrapper with a behavioural
                        body and an ASAP7 ``fakeregfile_32x46`` body
``ttc_simt_update``     Event application, barrier releases, ready masks
``ttc_simt_min_tree``   Two-level minimum-PC tournament
``ttc_simt_select``     Rotation, continuation, leader PC, group mask, response,
                        fairness counters and rotation pointers
``ttc_simt_resp``       Response queue on the generic ``ttc_fifo``
``ttc_simt_csr``        APB4 registers, counters, error status, interrupt
``ttc_simt_top``        Reset synchronizer (``ttc_rst_sync``) and wiring
======================  ==============================================================

3. State RAMs
=============

A thread row holds, per thread, the PC without its three low bits and a state
field of two bits of kind and an index of the barrier waited at. A barrier row
holds the member masks of the convergence barriers and every thread's sync
mask. The row sizes are listed in the following table.

=============  ==========  ==========  ===========
Row            Full        Small       Proof
=============  ==========  ==========  ===========
Thread row     1,152 bits  144 bits    36 bits
Barrier row    1,536 bits  96 bits     24 bits
Rows           32          4           2
=============  ==========  ==========  ===========

With the define ``TTC_ASAP7_MACROS`` the wrapper builds each RAM from
``fakeregfile_32x46`` macros (32 words of 46 bits, one read and one write
port), 26 macros for the thread rows and 34 for the barrier rows at full size.
Without it the wrapper is a behavioural array, whose simulation flags a read
and a write of one row in one cycle. The RAM contents are never reset. A launch
writes both rows of its warp in full before any event of that warp reads them.
