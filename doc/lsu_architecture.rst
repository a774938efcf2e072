.. ===========================================================================
.. lsu_architecture.rst
.. Load-store unit pipeline and units
.. ===========================================================================

====================================================
Titicaca-OC Coalescing Load-Store Unit Architecture
====================================================

1. Pipeline
===========

A request is taken into the intake stage, where the lane addresses are added
and checked, and leaves it for one of three places: the shared path, the global
path or the fence logic. The shared and global paths run independently after
the intake and meet again at the writeback unit. The intake stage moves only
when the place it routes to has room, so requests leave it in order and a full
queue on one path stops the intake for both.

Each path has one replay loop, a stage that serves part of an instruction's
lanes per cycle and feeds the remaining lanes back to itself. The loop of the
shared path produces bank passes, and that of the global path produces sector
requests. Everything that the loops need and does not change between passes is
computed in the stage before and registered.

1.1 Shared Path
---------------

The stages of a shared instruction are listed in the following table. Cycle 0
is the cycle in which the request is taken, and the cycles are those of a
one-pass load in an otherwise idle unit.

=====  ==========  ========================  ===============================================
Cycle  Stage       Unit                      Work
=====  ==========  ========================  ===============================================
0      Take        ``ttc_lsu_intake``        Request handshake, request registered
1      Intake      ``ttc_lsu_intake``        Lane adders, alignment and range checks, live
                                             and fail masks, routing, count increment, push
                                             into the shared pass queue
2      Relations   ``ttc_lsu_smem``          Queue head, same-bank and same-word matrices
                                             registered
3      Pass        ``ttc_lsu_smem``          Replay loop: bank leaders, served mask, pass
                                             registered
4      Bank        ``ttc_lsu_smem``          Chip enable, write enable, row and write word of
                                             each bank
5      Crossbar    ``ttc_lsu_smem``          Read word of each lane, byte extraction and
                                             extension, result register
6      Result      ``ttc_lsu_smem``          Result offered to the writeback unit
7      Port        ``ttc_lsu_wb``            ``wb_valid_o`` high
=====  ==========  ========================  ===============================================

A shared instruction of D passes occupies the pass stage for D cycles in a row,
and the result of a load is offered once, after its last pass. A byte or
halfword store pass occupies the bank stage for two cycles (Section 3.3).

1.2 Global Path
---------------

The stages of a global instruction up to its first AXI request are listed in
the following table, with the same conventions.

=====  ==========  ========================  ===============================================
Cycle  Stage       Unit                      Work
=====  ==========  ========================  ===============================================
0      Take        ``ttc_lsu_intake``        Request handshake, request registered
1      Intake      ``ttc_lsu_intake``        As for shared, push into the global instruction
                                             queue
2      Head        ``ttc_lsu_coalesce``      Gather slot for a load, same-sector matrix
                                             registered as the instruction enters the loop
3      Pass        ``ttc_lsu_coalesce``      Replay loop: leader, served mask, leader sector
                                             registered
4      M           ``ttc_lsu_coalesce``,     Store merge, hazard check, entry allocation,
                   ``ttc_lsu_track``         push into the AR or AW queue, completion with
                                             the last sector
5      AXI         ``ttc_lsu_axi``           ``m_axi_arvalid_o`` or ``m_axi_awvalid_o`` and
                                             ``m_axi_wvalid_o`` high
=====  ==========  ========================  ===============================================

An instruction of K sectors occupies the pass stage for K cycles, or one cycle
when it has no live lane.

1.3 Responses
-------------

The stages of an R or B response are listed in the following table. Cycle r is
the cycle of the response handshake.

=====  ==========  ========================  ===============================================
Cycle  Stage       Unit                      Work
=====  ==========  ========================  ===============================================
r      Take        ``ttc_lsu_axi``,          R or B registered. The slot, lanes and warp of
                   ``ttc_lsu_track``         the entry that an R names are read and
                                             registered
r+1    Lookup      ``ttc_lsu_track``         Entry found by ID. An R gives a beat to its
                                             gather slot and a B a count event, errors are
                                             raised and the entry is freed at the end of
                                             the cycle
r+1    Beat        ``ttc_lsu_gather``        Lanes extracted and written into the slot, read
                                             count lowered
r+3    Offer       ``ttc_lsu_gather``        Complete slot offered to the writeback unit
r+4    Port        ``ttc_lsu_wb``            ``wb_valid_o`` high
=====  ==========  ========================  ===============================================

2. Units
========

The units are listed in the following table.

==========================  ==================================================================
Module                      Job
==========================  ==================================================================
``ttc_lsu_pkg``             Configuration struct, shared result queue depth, encodings, port
                            and internal structs, error kinds, counter indices, register map
``ttc_lsu_intake``          Intake stage, address adders, checks, routing, epoch counts,
                            pending fences and fence completions
``ttc_lsu_smem``            Shared pass queue, result queue and the two parts below
``ttc_lsu_smem_select``     Lane relations of the queue head and the pass loop
``ttc_lsu_smem_bank``       Bank cycle, read-modify-write, crossbar, extraction, collection
                            of multi-pass loads
``ttc_lsu_coalesce``        Global instruction queue, gather slot allocation, sector loop,
                            store merge
``ttc_lsu_track``           Outstanding entries, hazard check, allocation, response lookup
``ttc_lsu_axi``             AR and AW queues, R and B registers
``ttc_lsu_gather``          Gather slots, read data extraction, load completion
``ttc_lsu_wb``              Round-robin writeback of shared results, global loads and fences
``ttc_lsu_csr``             APB4 registers, error status, interrupt, counters
``ttc_lsu_top``             Reset synchronizer and wiring
``ttc_fifo``                Generic flop FIFO
``ttc_ram_sp``              Generic single-port RAM wrapper, one per bank
``ttc_rst_sync``            Generic reset release synchronizer
``ttc_apb_decode``          APB4 decode shared by the registers of the three blocks
``ttc_counter_bank``        Counters with latched high halves, shared with the SIMT unit
``ttc_csr_status``          Error status, interrupt and counter control of the three blocks
==========================  ==================================================================

3. Shared Memory Path
=====================

3.1 Pass Loop
-------------

When an instruction reaches the head of the shared pass queue, two matrices are
computed from its lane addresses and registered: same bank and same word, for
each pair of lanes (496 pairs at full size). They do not change while the
instruction is in the loop. The loop itself holds only the pending mask, which
starts as the live mask. In each cycle it computes the following:

- lane i is the leader of its bank if it is pending and no lower pending lane
  shares its bank
- lane i is served if it is pending and it is a leader or some lower leader
  shares its word
- the next pending mask is the pending mask without the served lanes

These are two N-input AND-OR reductions in series, about 12 gate levels, which
fits the 2.5 ns cycle. The pass register takes the served mask together with
the row of each bank, and the instruction leaves the loop when no lane is left
pending. An instruction with no live lane leaves after one empty pass, which
enables no bank.

3.2 Banks and Crossbars
-----------------------

Each bank is one instance of ``ttc_ram_sp`` with 256 words of 32 bits. The
bank stage drives each bank's chip enable, write enable, row and write word from
the registered pass. The write word takes each byte from the highest-numbered
served lane that writes it. Because a pass has at most one word per bank, no
bank is accessed twice in a cycle. The wrapper registers its read data, so the
read crossbar in the next stage gives each served lane the word of its bank,
extracts the byte or halfword and extends it. The lanes of each pass are merged
into the result register, which is offered after the last pass.

3.3 Read-Modify-Write
---------------------

The banks have no byte write enables. A byte or halfword store pass therefore
reads its words in the bank cycle and writes the merged words in the next
cycle, with each byte that no served lane writes taken from the read word. The
pass loop holds for that second cycle, so no other pass enters the banks
between the read and the write, and a later pass that reads the same word sees
the merged value. A word store pass writes in its bank cycle.

The store count event (``done_o``) of a shared store is given in the cycle of
the bank write of its last pass, or in the cycle of its empty pass. Shared loads
are counted down by the writeback unit when their writeback is taken.

4. Global Path
==============

4.1 Sector Loop
---------------

At the head of the global instruction queue, a load first takes a gather slot.
It waits there while none is free, and the cycles spent waiting are counted as
slot stalls. The same-sector matrix of all lane pairs is computed and
registered as the instruction enters the loop. The loop holds the pending mask,
which starts as the live mask, and in each cycle computes the following:

- the leader, the lowest-numbered pending lane
- the served mask, the pending lanes in the leader's sector
- the next pending mask, without the served lanes

This is a priority encoder followed by one N-input AND-OR, no deeper than the
shared loop. The served mask and the leader's sector are registered for stage
M. The store merge, which picks for each of the S bytes of the sector the
highest served lane that writes it, is about as deep as the loop itself, so it
is done in stage M, beside the hazard check, which needs only the sector. The
writers of each byte are reduced by a tree of pairs in which the higher lane
wins, log2(N) levels deep. A scan down from the highest lane, N levels deep,
missed the cycle at full size on its way into the AW queue.

4.2 Hazard Check and Allocation
-------------------------------

Stage M compares its sector with the sector of all E entries of the
outstanding table, E comparators of 27 bits at full size. A read is held while
an occupied write entry matches, and a write while any occupied entry matches.
The request is allocated the lowest free entry when there is no hazard, an
entry is free and the AR queue (read) or AW queue (write) has room. The check
and the allocation both use the table as it stands at the start of the cycle,
and the new entry is occupied from the next cycle. Because they share one
stage, the next request in stage M already sees the new entry and no bypass is
needed.

An entry holds the kind, the sector, the warp, the epoch, the gather slot and
the served lanes. An allocated read tells the gather unit that its slot has one
more read to wait for. An allocated write raises its warp's epoch count by one,
through the event register of the intake (Section 6).

A waiting request holds stage M and the loop behind it, so requests of later
instructions cannot pass it. Stage M gives the completion of an instruction
(``slot_fin_o`` for a load, ``store_fin_o`` for a store) in the cycle in which
its last sector is allocated, or in its empty cycle. A completion given any
earlier would let a slot be complete while one of its reads is still to be
allocated.

4.3 AXI Queues and Responses
----------------------------

``ttc_lsu_axi`` holds an AR queue and an AW queue. An AW queue entry drives AW
and W together. Each of the two channels has a taken bit, and the entry leaves
when both have been taken. R and B are registered on arrival, and
``m_axi_rready_o`` and ``m_axi_bready_o`` are high outside reset.

In the cycle after the handshake, ``ttc_lsu_track`` looks up the entry by ID.
An R for an occupied read entry becomes a beat for the entry's gather slot,
with the entry's lanes, the data and an error flag. The slot, lanes and warp of
the entry that an R names are read from the port's ID in the handshake cycle
and registered, so the slot select of the gather unit starts from a register.
The R then counts if its entry was an occupied read at the handshake and is
still occupied at the lookup. The entry cannot change between the two cycles,
because a busy entry is rewritten only after a response has freed it. A B for
an occupied write entry lowers its warp's epoch count. Either response frees its
entry at the end of that cycle. A response whose ID names a free entry, or an entry of the other
kind, is dropped and raises a stray error. The freed entry is not forwarded to
the hazard check, so a request waiting on it is allocated one cycle later, in
the second cycle after the handshake.

5. Gather Slots
===============

A slot holds the warp, destination register, epoch, size, sign, mask and fail
mask of its load, the sector offset of each lane, N words of data, an error
flag, a finished flag and a count of reads still to come. The data start at
zero and the error flag starts as the OR of the fail mask. A beat writes each
lane it carries, with the bytes at the lane's offset extracted and extended, or
zero if the beat has an error, sets the error flag on an error and lowers the
count by one. An allocated read raises the count by one.

A slot is complete when its finished flag is set and its count is zero. The
offer register holds one complete slot for the writeback unit and loads when it
is empty or taken. It takes the first complete slot after the one it held last,
in cyclic order, with that slot itself last. A rotating pick is used rather
than the lowest-numbered complete slot, because with three or more slots the
lowest-first pick can pass over one complete slot for as long as the lower
slots keep completing under a slow writeback port. A slot is freed when its
result is taken. The allocation of a new slot, an allocated
read, a beat and the finished flag can reach one slot in the same cycle, and
the count takes their net sum.

6. Epoch Counts and Fences
==========================

Each warp has a current epoch bit, two counts of ``EpochCountWidth`` bits (one
per epoch), a fence-pending bit and the epoch of its pending fence. A load or
store adds one to the count of its warp's current epoch as it leaves the
intake stage, and carries that epoch with it. The other events are listed in
the following table.

===========================================  ======  =====================
Event                                        Change  Source
===========================================  ======  =====================
Sector write allocated                       +1      ``ttc_lsu_track``
B response of a write entry                  -1      ``ttc_lsu_track``
Global store finished by the coalescer       -1      ``ttc_lsu_coalesce``
Last or empty pass of a shared store         -1      ``ttc_lsu_smem``
Load writeback taken on the port             -1      ``ttc_lsu_wb``
===========================================  ======  =====================

All of these and the increment by the intake can reach one count in one
cycle, and the count takes their net sum. A global store is counted once per
sector write and keeps one more unit until the coalescer finishes it. B
responses that arrive out of order therefore cannot complete a store early.

The two events of stage M (sector write allocated and store finished) pass
through one event register in the intake before they reach the counts, because
they follow the hazard check and the allocation, which leave no time for the
count adders in the same cycle. Both take the same register, so a store's own
unit never leaves before its last sector write arrives. The B of a sector
write is looked up at least three cycles after the write was allocated, by
which time the allocation has reached the count.

A fence leaving the intake stage sets its warp's pending bit, records the
current epoch as the fence epoch and flips the current epoch. The fence is
complete when the count of the fence epoch is zero, counting the events in the
event register as if they had landed. Each of the two is at most one, so the
test is that the count is zero and the two events cancel, or the count is one
and only a finish waits. A fence therefore completes in the cycle it would
without the register. Complete fences are offered
to the writeback unit in round-robin order over the warps, and the pending bit
clears when the writeback unit takes the fence. A fence of a warp whose pending
bit is set waits in the intake stage. Two counts suffice because of this rule,
since a count is reused only after the fence that closed its epoch has
completed. The counts are 8 bits wide, well above what the queues, stages,
slots and entries can hold for one warp at once.

7. Writeback Arbiter
====================

``ttc_lsu_wb`` has three sources: the shared result, the complete gather slots
and the complete fences. It grants one source per cycle in round-robin order,
starting with the source after the last winner in the order shared, global,
fence. The granted result is loaded into the output register, which loads when
it is empty or is being taken in the same cycle, so a source that is granted in
cycle c is valid on the port in cycle c+1. The output register holds until
``wb_ready_i`` is high. When a load writeback is taken on the port, the unit
gives a count event for the load's warp and epoch.

8. Stalls and Back-Pressure
===========================

The causes of a stall and how far each spreads are listed in the following
table. R and B are not stopped, because the beat and the lookup take one
response of each kind per cycle.

==================================  ====================  ====================================  ================
Cause                               Held at               Spreads to                            Counter
==================================  ====================  ====================================  ================
``wb_ready_i`` low                  Writeback register    Shared result and pass stages, then   WB_STALLS
                                                          the shared queue and the intake.
                                                          Complete slots stay occupied
Ordering hazard                     Stage M               Sector loop, global queue, intake     HAZARD_STALLS
No free entry                       Stage M               Sector loop, global queue, intake     FULL_STALLS
AR or AW queue full                 Stage M               Sector loop, global queue, intake     None
No free gather slot                 Global queue head     Global queue, intake                  SLOT_STALLS
Second fence of a pending warp      Intake stage          All requests                          None
Byte or halfword store pass         Pass stage, 1 cycle   Shared queue                          RMW_PASSES
==================================  ====================  ====================================  ================

Because the intake stage routes in order, an instruction for one path that
cannot leave also holds back the instructions behind it for the other path.

The completion bound of the datasheet (Section 9.1) follows from these
stalls, and its terms are these. A result holds the writeback register for at
most H cycles, and the round robin grants a source that keeps requesting at
least once in every three grants, so the shared result queue, the gather offer
and the fence offer each move within 3H cycles. The gather offer passes over
at most Ng - 1 other slots before a complete one, and the fence offer at most
W - 1 other warps. An outstanding entry leaves its AXI queue within
Qa (Ta + 1) cycles, is answered Tr cycles later and is free after the lookup,
which gives J. Stage M waits only on entries that are already outstanding and
on its own AXI queue, because nothing else allocates, so each sector request
is allocated within J cycles of reaching stage M. An instruction therefore
finishes within (N + 1) (J + 1) cycles of entering the loop, counting the last
request of the instruction ahead, and its reads are back J cycles later, which
gives M. A load at the queue head that finds no free slot waits until the
loads in the slots have all their reads back and one of them is written back,
at most M + 3H + 1 cycles. The pass loop holds an instruction for at most 2N
cycles of passes, and a load for 3H more while it waits for a result slot,
which gives C. A fence waits for the accesses of its warp taken before it,
each complete within its own bound, and a fence held in the intake stage also
waits for the writeback of the fence before it.

9. Sizes
========

The sizes and their reasons are listed in the following table.

=================================  =============  =================================================
Size                               Full           Reason
=================================  =============  =================================================
Banks x words                      32 x 256       One bank per lane, so a unit-stride word access
                                                  takes one pass. 32 KiB in ``fakeram7_256x32``
                                                  macros, one per bank
Sector bytes                       32             One 256-bit AXI beat
Outstanding entries                32             One request per cycle with a 24-cycle memory
Gather slots                       16             One AR per cycle for word loads with a 24-cycle
                                                  memory
Shared, global and AXI queues      4 each         Configuration value
Shared result queue                4              ``ResultDepth`` of the package at every size.
                                                  Covers the three cycles from a load's first
                                                  pass to its result
Epoch counts                       8 bits         Section 6
=================================  =============  =================================================

The entry count follows from the life of one entry with a memory that answers
each request 24 cycles after taking it and is always ready. An entry allocated
in cycle a gives its AR in cycle a+1, which is taken at once. The R comes in
cycle a+25, the entry is freed at the end of cycle a+26 and can be allocated
again in cycle a+27. One request per cycle therefore keeps 27 entries busy, and
32 is the next power of two, with a 5-bit ID. Writes have the same life, from
AW and W in a+1 to B in a+25.

The slot count follows from the target stream of fully coalesced word loads,
four sectors per load at full size, so one load enters the sector loop every
four cycles. In the cycles of Section 1.2 a load takes its slot in cycle 2, its
last sector is allocated in cycle 7 and its last AR is taken in cycle 8. The
last R comes in cycle 32, the result is offered in cycle 35 and taken in that
cycle, and the slot can be allocated again in cycle 36. A slot is thus busy for
34 cycles, so the stream keeps 34 / 4, rounded up to 9, slots busy, and 16 is
the next power of two. The same 16 slots also sustain one AR per cycle for fully
coalesced halfword loads, two sectors per load, which keep a slot for 32 cycles
and start a load every two cycles. Fully coalesced byte loads would need 31
slots for the same rate, so they are limited by the slots to about half of it.

10. Generic Parts
=================

The unit reuses the generic parts of the repository without copying them. The
shared pass queue, the global instruction queue and the AR and AW queues are
instances of ``ttc_fifo``. ``ttc_lsu_top`` releases the reset through
``ttc_rst_sync``, whose output resets the flops and drives ``pready_o``.

Each bank is a ``ttc_ram_sp`` with one address, a chip enable, a write enable
and a read output registered one cycle after the access. With the define
``TTC_ASAP7_MACROS`` the wrapper body is one ``fakeram7_256x32`` macro per bank
at full size, 32 macros in all. The default body is a behavioural model used in
simulation and proofs. The banks are not reset, so a load of a word that
no store has written returns an unknown value. The wrapper takes its word width
as a parameter, and its macro body refuses any width but 32 at elaboration. A
bank of one macro row drives its read data straight from the macro, with no
row-select flop.

``ttc_lsu_csr`` has the same structure as the SIMT unit's register block, with
its own register map and counters. The APB decode (``ttc_apb_decode``), the
counter bank (``ttc_counter_bank``) and the error status, interrupt and counter
control registers (``ttc_csr_status``) are shared with the other blocks.
``ttc_csr_status`` keeps the sticky error bits with write-one-to-clear, where a
new error wins over a clear in the same cycle, the warp of the first error,
the interrupt enable and the registered interrupt, and the enable and clear
bits of the counters.
