.. ===========================================================================
.. simt_interface.rst
.. SIMT reconvergence unit ports, rules and registers
.. ===========================================================================

=============================================
Titicaca-OC SIMT Reconvergence Unit Datasheet
=============================================

1. Function
===========

The SIMT reconvergence unit owns the control flow of every thread of a 32-warp
compute unit and schedules divergent threads independently. Every thread has
its own program counter (PC), so the threads of one warp can run on different
paths and can wait for each other at convergence barriers. Whenever a control
instruction of a warp resolves, the unit decides which group of that warp's
threads runs next and returns the group's PC and active mask to the fetch side.
That mask is the active mask that the operand collector takes with every
decoded instruction.

Sequential execution never involves the unit. The fetch side advances the PC of
the running group itself and sends one event per control instruction. After it
sends an event for a warp it fetches nothing for that warp until the unit's
response for it arrives, so a warp has at most one event in the unit.

Every size comes from the configuration struct
``ttc_simt_cfg_t`` in ``ttc_simt_pkg``. The configurations are listed in the
following table. The numbers in this document are those of the full
configuration unless stated otherwise.

=========================  ======  ======  ======
Parameter                  Full    Small   Proof
=========================  ======  ======  ======
Warps (W)                  32      4       2
Threads per warp (N)       32      8       4
Convergence barriers (B)   16      4       2
PC width in bits           32      16      8
Fairness limit width       8       8       2
Counter width              64      64      16
Response queue depth       8       8       8
=========================  ======  ======  ======

The small configuration is selected with the define ``TTC_SIMT_CFG_SMALL`` and
the proof configuration with ``TTC_SIMT_CFG_PROOF``. Instructions are 8 bytes
long, so the three low bits of every PC are ignored on input and are zero on
output. PC arithmetic wraps at the PC width.

2. Clock and Reset
==================

The unit has one clock (``clk_i``, 400 MHz) and one active-low asynchronous
reset (``rst_ni``). The release of the reset is synchronized inside the unit by
a two-flop synchronizer. The APB port runs on ``clk_i``, so there is no other
clock domain, and a reset always clears the whole unit.

While ``rst_ni`` is low, and until the second rising edge of ``clk_i`` after it
rises, the unit is in reset. In reset ``launch_ready_o``, ``event_ready_o``,
``resp_valid_o``, ``pready_o`` and ``irq_o`` are low. The first cycle after
reset is the first cycle in which the unit is out of reset, and every port can
be used in that cycle.

A reset frees every warp, drops every pass in the pipeline and every queued
response, and returns every register and counter to its reset value. The
thread and barrier state RAMs are not reset. Their contents are never read
before a launch has written them. The fetch side must be reset with the unit,
because a response from before the reset cannot be told from a new one.

3. Ports
========

The top-level ports are listed in the following table. Every port is sampled on
the rising edge of ``clk_i``.

=====================  =====  ================  ==========================================
Port                   Dir    Width / type      Description
=====================  =====  ================  ==========================================
``clk_i``              in     1                 Clock
``rst_ni``             in     1                 Asynchronous reset, active low
``launch_valid_i``     in     1                 Launch request valid
``launch_ready_o``     out    1                 Launch request taken when both are high
``launch_i``           in     ``launch_t``      Warp, start PC, thread mask
``event_valid_i``      in     1                 Event valid
``event_ready_o``      out    1                 Event taken when both are high
``event_i``            in     ``event_t``       Control instruction of a running group
``resp_valid_o``       out    1                 Response valid
``resp_ready_i``       in     1                 Response taken when both are high
``resp_o``             out    ``resp_t``        Warp, kind, PC, active mask
``psel_i``             in     1                 APB select
``penable_i``          in     1                 APB enable
``pwrite_i``           in     1                 APB write
``paddr_i``            in     12                APB byte address
``pwdata_i``           in     32                APB write data
``pstrb_i``            in     4                 APB write strobes
``pprot_i``            in     3                 APB protection, ignored
``prdata_o``           out    32                APB read data
``pready_o``           out    1                 APB ready
``pslverr_o``          out    1                 APB error
``irq_o``              out    1                 Interrupt, level, active high
=====================  =====  ================  ==========================================

The request and response structs are type parameters of ``ttc_simt_top``
(``launch_t``, ``event_t``, ``resp_t``). Their defaults are the package structs
below, and a replacement must keep the field names. The fields are listed in the
following table.

================  ===========  ==============  =====================================================
Struct            Field        Width           Meaning
================  ===========  ==============  =====================================================
``launch_t``      ``warp``     log2 W          Warp to launch
                  ``pc``       PC width        Start PC of every launched thread
                  ``mask``     N               Threads to launch. The others are exited
``event_t``       ``warp``     log2 W          Warp of the running group
                  ``op``       3               Operation (Section 5)
                  ``barrier``  log2 B          Convergence barrier of BSSY, BSYNC and BREAK
                  ``pc``       PC width        PC of the control instruction
                  ``target``   PC width        Branch target of BRA
                  ``pred``     N               Predicate mask. Bits outside the group are ignored
                  ``sync``     N               Sync mask of WARPSYNC
                  ``targets``  N x PC width    Per-thread targets of BRX, thread t in element t
``resp_t``        ``warp``     log2 W          Warp of the request
                  ``kind``     2               0 group, 1 done, 2 fault
                  ``pc``       PC width        PC of the group, 0 for done and fault
                  ``mask``     N               Threads of the group, 0 for done and fault
================  ===========  ==============  =====================================================

Fields that an operation does not name are ignored.

4. Transactions
===============

4.1 Launch, Event and Response
------------------------------

Every launch and every event is a request. A request that passes the checks of
Section 8 starts one pass through the unit's pipeline, and every pass gives
exactly one response. Responses leave in the order in which their requests were
taken, over both request ports together. A request that fails a check is taken
and discarded, and gives no response.

Both ready outputs are low while the passes in the pipeline plus the responses
in the queue fill the response queue (8 entries), so a stalled response port
stops intake and no response is ever lost. Ready never depends on the checks of
Section 8.

When both request ports are valid in a cycle in which there is room, the port
that was not taken most recently is taken and the ready of the other is low.
``launch_ready_o`` therefore depends on ``event_valid_i`` and
``event_ready_o`` on ``launch_valid_i``. After reset the event port counts as
the most recently taken. A request must stay valid and unchanged until it is
taken.

4.2 Latency and Throughput
--------------------------

A request taken in cycle t gives its response on the port in cycle t + 6 when
the response port has taken every earlier response by then. Otherwise it
follows the earlier responses, one per cycle in which ``resp_ready_i`` is high.
While ``resp_ready_i`` is high in every cycle the unit takes a request in every
cycle in which one is valid, so a stream of one request per cycle sees a
response in every cycle, each exactly 6 cycles after its request.

5. Operations
=============

An event acts on the warp's running group, which the unit holds. Its predicate
mask says for which threads of the group the instruction takes effect. A thread
of the group whose predicate bit is clear, or for which the operation has no
effect, continues at the fall-through PC, which is the instruction's PC plus 8.
The operations are listed in the following table, where P is the set of group
threads with the predicate set.

====  ============  ===========================================================================
Op    Name          Effect
====  ============  ===========================================================================
0     BRA           Threads of P go to ``target``. Other group threads fall through.
1     BRX           Each thread t of P goes to ``targets[t]``. Other group threads fall
                    through.
2     BSSY b        The member mask of barrier b becomes P. Every group thread falls through.
3     BSYNC b       Threads of P that are members of b wait at b, with their PC at the
                    fall-through. Other group threads fall through.
4     BREAK b       Threads of P leave the member mask of b. Every group thread falls
                    through.
5     WARPSYNC      Threads of P that are also in ``sync`` wait at the sync barrier, each
                    keeping ``sync`` as its own sync mask, with their PC at the
                    fall-through. Other group threads fall through.
6     YIELD         Every group thread falls through, and the pass rotates (Section 7).
                    The predicate is ignored.
7     EXIT          Threads of P exit. Other group threads fall through.
====  ============  ===========================================================================

6. Thread and Barrier State
===========================

6.1 State
---------

Every thread has a PC and a state, which is exactly one of exited, ready,
running, or waiting at a barrier. A thread waits either at one of the B
convergence barriers or at the warp's sync barrier. The running threads of a
warp are its group. Every convergence barrier has a member mask of N bits, and
every thread has a sync mask of N bits, which is the sync mask of the last
WARPSYNC at which it waited.

A launch gives every thread of the mask the start PC and makes it running, and
makes every other thread exited. It clears every member mask and sync mask.

6.2 Barrier Releases
--------------------

The releases of a pass are made after its event has been applied, so an EXIT or
BREAK that removes the last missing member of a barrier releases it in the same
pass. Let waiting(b) be the threads waiting at barrier b and exited the exited
threads.

Convergence barrier b releases when waiting(b) is not empty and every member of
b is waiting at b or exited. A release makes every thread of waiting(b) ready
at the PC it stored when it arrived. A release does not change the member mask.
A thread that waits at b without being a member (because a BSSY replaced the
mask after it arrived) is released with the others.

A thread waiting at the sync barrier is released, and becomes ready, when every
thread of its own sync mask is waiting at the sync barrier or exited. Two
disjoint sync sets of one warp are therefore released independently. A thread
that waits at the sync barrier is released only by this rule.

BSSY on a barrier at which threads wait replaces the member mask. The waiting
threads stay waiting and are released by the rule above, in the same pass if
the new mask allows it.

7. Group Selection
==================

7.1 Rules
---------

After the releases, every thread of the old group that has not exited or begun
to wait is ready. The pass then chooses a leader PC, and the new group is every
ready thread whose PC equals it. These threads become running. The other ready
threads stay ready. The leader PC is chosen by the first rule that applies.

1. Rotation, when the pass is an event, a rotation is due, and some thread is
   ready or waits at a convergence barrier. A rotation is due when the event is
   YIELD, or when the fairness counter plus one is at least the fairness limit.
   The leader is the first thread after the rotation pointer, in the cyclic
   order p + 1, p + 2, ..., N - 1, 0, ..., p, that is ready or waits at a
   convergence barrier. The pointer moves to the leader and the counter
   clears. When the leader waits at convergence barrier b, every thread of
   waiting(b) becomes ready and leaves the member mask of b (an early
   release), and the leader PC is the leader's stored PC.
2. Continuation, when at least one thread of the old group is ready after the
   releases and all such threads have one PC. That PC is the leader PC.
3. Otherwise, under the minimum-PC policy, the lowest PC among the ready
   threads, and under the round-robin policy, the PC of the first ready thread
   after the rotation pointer in the same cyclic order. Rule 3 does not move
   the pointer.

A pass that does not rotate adds one to the fairness counter. Rules 2 and 3
never clear it. A launch is not an event. Its pass adds nothing and clears the
counter, so the counter is zero after a launch. It also sets the pointer to
thread N - 1, and its group is every launched thread.

The policy and the fairness limit are those in the CTRL register in the cycle
in which the request was taken.

7.2 End of a Warp
-----------------

When no thread is ready after the rules, the response is done if every thread
has exited, and fault if some thread waits. Both free the warp. A fault sets
ERR_STATUS.FAULT with the warp number. A launch with an empty mask gives done.

7.3 Forward Progress
--------------------

Let L be the fairness limit, held constant. A thread that is ready, or waits at
a convergence barrier, after a pass of its warp is in the group of one of the
next N x L passes of that warp (32 x L at full size, 4 x L in the proof
configuration). A rotation is due at least once in every L events, every
rotation that does not choose the thread moves the pointer strictly closer to
it in cyclic order, and the rotation that finds the pointer just before it
chooses it. A thread that spins on a lock therefore cannot starve the holder of
that lock in its own warp. Threads waiting at the sync barrier have no such
bound.

8. Errors
=========

The error cases are listed in the following table. Each is counted, sets its
sticky bit in ERR_STATUS, and raises ``irq_o`` while its bit in IRQ_ENABLE is
set. EVENT_DROP and LAUNCH_DROP are set in the cycle in which the request is
taken, and FAULT in the cycle in which the fault response enters the queue.
A check looks at the warp's state in the cycle in which the request is
taken. A warp is free after reset and after its done or fault response has
entered the queue, is busy from the cycle after a request for it is taken until
its response has entered the queue, and is running otherwise.

===  ==============  ===========================================================  =====================================
Bit  Name            Case                                                         Outcome
===  ==============  ===========================================================  =====================================
0    EVENT_DROP      Event for a warp that is free or busy                        Taken and discarded, no response
1    LAUNCH_DROP     Launch of a warp that is not free                            Taken and discarded, no response
2    FAULT           No ready thread after a pass and some thread waiting         Response fault, warp freed
===  ==============  ===========================================================  =====================================

A launch with an empty mask is not an error. It is taken, counted as a launch,
and gives done.

9. Requests That Meet
=====================

The outcome wherever requests meet on one warp, thread or barrier is listed in
the following table.

==============================================  ==============================================================
Case                                            Outcome
==============================================  ==============================================================
Launch and event valid in one cycle             One is taken, by the alternation of Section 4.1
Event for a warp in the cycle its response      The warp is still busy, so the event is discarded
enters the queue
Rotation and a release in one pass              Releases first, then the rules. A thread released by its
                                                barrier is ready and can be the rotation's leader
Rotation leader at a barrier that also          Cannot happen. A barrier released by its rule has no
releases by its rule                            waiting threads when the rules run
BSSY on a barrier with waiting threads          Member mask replaced. Waiting threads stay and are
                                                released by the rule, in this pass if the new mask allows
EXIT or BREAK removing the last missing member   Released in the same pass
BSYNC by the last missing members               Released in the same pass. The released threads are old
                                                group threads, so rule 2 applies to them
WARPSYNC completing a sync set                  Released in the same pass
Policy or limit write during traffic            A pass uses the values in force in the cycle its request
                                                was taken
Error status write and a new error in one       The new error's bit is set
cycle
Two errors in one cycle                         Both bits set. The warp field takes the lowest-numbered
                                                error's warp, if the field is loaded in that cycle
==============================================  ==============================================================

10. Configuration Registers
===========================

10.1 APB Port
-------------

The APB4 port has zero wait states. An access takes effect in its access phase
(``psel_i`` and ``penable_i`` high). ``pprot_i`` is ignored. ``pslverr_o`` is
raised, and the access changes nothing, for an unmapped or misaligned address,
a write to a read-only register, a write whose strobes are not all set, and a
write of CTRL whose fairness limit field is zero. Reads of mapped registers
never fail.

10.2 Register Map
-----------------

The registers are listed in the following table. Bits outside the listed
fields are reserved. They read as zero and ignore writes. ``Lmax`` is the
largest fairness limit, 2 to the limit width minus one (255 at full size, 3 in
the proof configuration).

======  ===========  ======  ============  ======================================================
Offset  Name         Access  Reset         Fields
======  ===========  ======  ============  ======================================================
0x000   ID           RO      0x54545301    Block identifier
0x004   CTRL         RW      Lmax << 8     [0] POLICY (0 minimum PC, 1 round robin),
                                           [15:8] LIMIT, fairness limit. Bits of LIMIT above
                                           the limit width are ignored and read as zero
0x008   STATUS       RO      0x00000001    [0] IDLE, no pass in the pipeline and no queued
                                           response
0x00c   ERR_STATUS   RW1C    0x00000000    [2:0] sticky error bits (Section 8),
                                           [20:16] WARP, read-only
0x010   IRQ_ENABLE   RW      0x00000000    [2:0] interrupt enable per error
0x014   CNT_CTRL     RW      0x00000001    [0] ENABLE, [1] CLEAR (write 1, reads 0)
0x018   CONFIG       RO      per config    [7:0] W, [15:8] N, [23:16] B, [31:24] PC width
0x100   CNT_n_LO     RO      0             Counter n, bits 31:0, at 0x100 + 8n
0x104   CNT_n_HI     RO      0             Counter n, bits 63:32, at 0x104 + 8n
======  ===========  ======  ============  ======================================================

STATUS.IDLE read in cycle t shows the state at the start of cycle t. A request
taken in cycle t is not yet counted, and a response that leaves in cycle t
still is.

ERR_STATUS.WARP is loaded in a cycle in which an error occurs while every error
bit is clear or is cleared by that cycle's write of ERR_STATUS, and holds the
warp of that error. It reads zero while all three bits are clear. A write of 1
clears an error bit, and a bit set in the same cycle as a write of 1 to clear
it stays set. ``irq_o`` is high while any bit of ERR_STATUS is set whose
IRQ_ENABLE bit is set, from the cycle after the bit is set (Section 8).

10.3 Counters
-------------

The counters are listed in the following table. In the proof configuration
they are 16 bits wide and their high halves read zero.

=====  ===============  =====================================================================
n      Name             Counts
=====  ===============  =====================================================================
0      LAUNCHES         Launches that passed the checks, empty masks included
1-8    EVENTS_op        Events that passed the checks, by operation, at n = 1 + op
9      DIVERGENT        BRA and BRX passes after which the old group's ready threads have
                        more than one PC
10     RELEASES         Releases by rule: one per convergence barrier that releases in a
                        pass, and one per pass that releases any thread of the sync barrier
11     ROTATIONS        Passes in which rule 1 chose the leader
12     EARLY            Rotations whose leader waited at a convergence barrier
13     GROUPS           Group responses, launches included
14     ACTIVE           Threads summed over the masks of group responses
15     FAULTS           Fault responses
16     DROPS            Requests taken and discarded
=====  ===============  =====================================================================

The SIMD efficiency of a run is ACTIVE over GROUPS. The counters count while
CNT_CTRL.ENABLE is set. Writing 1 to CNT_CTRL.CLEAR clears every counter and
every latched high half. A read returns every event of passes whose responses
were queued at least two cycles earlier, so counters read while STATUS.IDLE is
high are complete. Reading a counter's low half latches its high half, and a
read of the high half returns the latched value.

11. Timing
==========

The latencies are listed in the following table.

==============================================================  ========
Path                                                            Cycles
==============================================================  ========
Request taken to its response valid, queue empty                6
Request taken to the next request for the same warp possible    6
Response queued to warp state updated for the checks            1
Error to ``irq_o``                                              1
APB write of CTRL to the first request that uses it             1
==============================================================  ========
