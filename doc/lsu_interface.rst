.. ===========================================================================
.. lsu_interface.rst
.. Load-store unit ports, rules and registers
.. ===========================================================================

================================================
Titicaca-OC Coalescing Load-Store Unit Datasheet
================================================

1. Function
===========

The load-store unit executes the memory instructions of a 32-warp SIMT compute
unit. It takes one warp instruction per cycle, computes one address per lane and
serves the instruction either from an on-chip shared memory of 32 banks or from
global memory over an AXI4 master port. Shared accesses are split into passes
that are free of bank conflicts. Global accesses are coalesced into one request
per 32-byte sector and are kept in order per sector, because AXI4 keeps no order
between its read and write channels or between IDs. A fence waits until the
earlier accesses of its warp are complete. Load results and fence completions
return on one writeback port, a whole warp register at a time. The unit has no
data cache and holds no coherence state.

All sizes come from the configuration struct ``ttc_lsu_cfg_t`` in
``ttc_lsu_pkg``. The configurations are listed in the following table. The
numbers in this document are those of the full configuration unless stated
otherwise.

==================================  ======  ======  ======
Parameter                           Full    Small   Proof
==================================  ======  ======  ======
Warps (W)                           32      4       2
Lanes per warp (N)                  32      8       4
Registers per warp                  64      64      4
Shared-memory banks                 32      8       4
Words of 32 bits per bank           256     32      4
Shared-memory bytes                 32,768  1,024   64
Sector bytes (S)                    32      16      8
Outstanding entries (E)             32      8       4
Gather slots                        16      4       2
Address width in bits (A)           32      32      8
Shared pass queue depth             4       4       2
Global instruction queue depth      4       4       2
AR and AW queue depth               4       4       2
Epoch count width in bits           8       8       6
Counter width in bits               64      64      16
==================================  ======  ======  ======

The small configuration is selected with the define ``TTC_LSU_CFG_SMALL`` and
the proof configuration with ``TTC_LSU_CFG_PROOF``. The parameter ``Cfg`` of
``ttc_lsu_top`` must equal the selected configuration, because the port widths
follow the package.

2. Clock and Reset
==================

The unit has one clock (``clk_i``, 400 MHz) and one active-low asynchronous
reset (``rst_ni``). The release of the reset is synchronized inside the unit by
a two-flop synchronizer. The APB port runs on ``clk_i``, so there is no other
clock domain, and a reset always acts on the whole unit.

While ``rst_ni`` is low, and until the second rising edge of ``clk_i`` after it
rises, the unit is in reset. In reset no port takes a transfer.
``req_ready_o``, ``wb_valid_o``, ``m_axi_arvalid_o``, ``m_axi_awvalid_o``,
``m_axi_wvalid_o``, ``m_axi_rready_o``, ``m_axi_bready_o``, ``pready_o`` and
``irq_o`` are low. The first cycle after reset is the first cycle in which the
unit is out of reset, and all ports can be used in that cycle.

A reset drops all instructions in the unit and all outstanding AXI requests.
A load or fence that was taken before the reset and whose writeback was not
taken on the port gets no writeback. The registers, counters, epoch counts and
pending fences return to their reset values. The AXI port and the memory behind
it must be reset with the unit, because a response to a request from before
the reset could not be told from a new one.

The shared-memory banks are not reset. After power-up they hold unknown values,
and a reset leaves them as they were, with one exception. A word written by a
shared store that was in flight at the reset is undefined until it is written
again. In the same way, a global store that was in flight at the reset may or
may not reach memory, so the bytes that it writes are undefined until it is
written again. A store is in flight from its acceptance until it is complete
(Section 7). A testbench that cannot tell may treat any store that is not
known to be complete as in flight, for instance all stores of a warp taken
after the last fence completion of that warp. A later store defines only the
bytes it writes, and a lane that reads an undefined byte is not compared.

3. Ports
========

3.1 Port List
-------------

The top-level ports are listed in the following table. Widths are those of the
full configuration. All ports are sampled on the rising edge of ``clk_i``.

======================  =====  ==============  ==============================================
Port                    Dir    Width / type    Description
======================  =====  ==============  ==============================================
``clk_i``               in     1               Clock
``rst_ni``              in     1               Asynchronous reset, active low
``req_valid_i``         in     1               Request valid
``req_ready_o``         out    1               Request taken when both are high
``req_i``               in     ``req_t``       Memory instruction of one warp (Section 3.2)
``wb_valid_o``          out    1               Writeback valid
``wb_ready_i``          in     1               Writeback taken when both are high
``wb_o``                out    ``wb_t``        Load result or fence completion (Section 3.2)
``m_axi_arvalid_o``     out    1               Read address valid
``m_axi_arready_i``     in     1               Read address ready
``m_axi_arid_o``        out    5               Read ID, the entry number (log2 E)
``m_axi_araddr_o``      out    32              Sector address (A bits)
``m_axi_arlen_o``       out    8               Burst length, constant (Section 3.3)
``m_axi_arsize_o``      out    3               Burst size, constant
``m_axi_arburst_o``     out    2               Burst type, constant
``m_axi_rvalid_i``      in     1               Read data valid
``m_axi_rready_o``      out    1               High outside reset
``m_axi_rid_i``         in     5               Read ID
``m_axi_rdata_i``       in     256             Sector data (8 x S bits)
``m_axi_rresp_i``       in     2               Read response
``m_axi_rlast_i``       in     1               Ignored
``m_axi_awvalid_o``     out    1               Write address valid
``m_axi_awready_i``     in     1               Write address ready
``m_axi_awid_o``        out    5               Write ID, the entry number
``m_axi_awaddr_o``      out    32              Sector address
``m_axi_awlen_o``       out    8               Burst length, constant
``m_axi_awsize_o``      out    3               Burst size, constant
``m_axi_awburst_o``     out    2               Burst type, constant
``m_axi_wvalid_o``      out    1               Write data valid
``m_axi_wready_i``      in     1               Write data ready
``m_axi_wdata_o``       out    256             Merged sector data
``m_axi_wstrb_o``       out    32              Byte strobes (S bits)
``m_axi_wlast_o``       out    1               Constant 1
``m_axi_bvalid_i``      in     1               Write response valid
``m_axi_bready_o``      out    1               High outside reset
``m_axi_bid_i``         in     5               Write response ID
``m_axi_bresp_i``       in     2               Write response
``psel_i``              in     1               APB select
``penable_i``           in     1               APB enable
``pwrite_i``            in     1               APB write
``paddr_i``             in     12              APB byte address
``pwdata_i``            in     32              APB write data
``pstrb_i``             in     4               APB write strobes
``pprot_i``             in     3               APB protection, ignored
``prdata_o``            out    32              APB read data
``pready_o``            out    1               APB ready, low in reset
``pslverr_o``           out    1               APB error
``irq_o``               out    1               Interrupt, level, active high
======================  =====  ==============  ==============================================

The widths that change with the configuration are listed in the following
table.

==============================================  ========  ========  ========
Width                                           Full      Small     Proof
==============================================  ========  ========  ========
AXI ID (log2 E)                                 5         3         2
AXI address (A)                                 32        32        8
AXI data (8 x S)                                256       128       64
AXI write strobes (S)                           32        16        8
``req_t``                                       2,129     566       181
``wb_t``                                        1,069     274       137
==============================================  ========  ========  ========

Requests and writebacks use valid/ready handshakes. A request must stay valid
and unchanged until it is taken, and the unit holds ``wb_valid_o`` and ``wb_o``
until the writeback is taken. ``req_ready_o`` does not depend on ``req_valid_i``
or ``req_i``. The AXI4 master port has only the signals listed, and an
interconnect that needs the others ties them to their defaults.

3.2 Request and Writeback
-------------------------

The request and writeback structs are type parameters of ``ttc_lsu_top``
(``req_t`` and ``wb_t``). Their defaults are the package structs ``lsu_req_t``
and ``lsu_wb_t``, and a replacement must keep the field names. The fields are
listed in the following table, most significant first. Per-lane fields hold
lane i in element i, and element 0 is the least significant.

============  ==========  ===========  ===========  ==========  ==================================================
Struct        Field       Full         Small        Proof       Meaning
============  ==========  ===========  ===========  ==========  ==================================================
``req_t``     ``warp``    5            2            1           Warp of the instruction
``req_t``     ``op``      2            2            2           Operation (Section 4.1)
``req_t``     ``space``   1            1            1           0 shared, 1 global
``req_t``     ``size``    2            2            2           Access size (Section 4.1)
``req_t``     ``sign``    1            1            1           1 sign-extends a byte or halfword load
``req_t``     ``dst``     6            6            2           Destination register of a load
``req_t``     ``mask``    32           8            4           Active lanes
``req_t``     ``base``    32 x 32      8 x 32       4 x 8       Base address per lane
``req_t``     ``data``    32 x 32      8 x 32       4 x 32      Store data per lane
``req_t``     ``offset``  32           32           8           Offset added to each base
``wb_t``      ``warp``    5            2            1           Warp of the load or fence
``wb_t``      ``dst``     6            6            2           Destination register, 0 for a fence
``wb_t``      ``kind``    1            1            1           0 load data, 1 fence completion
``wb_t``      ``mask``    32           8            4           The load's request mask, 0 for a fence
``wb_t``      ``error``   1            1            1           Some lane failed (Section 4.3)
``wb_t``      ``data``    32 x 32      8 x 32       4 x 32      Loaded value per lane, 0 for a fence
============  ==========  ===========  ===========  ==========  ==================================================

3.3 AXI Fields
--------------

Each AXI transfer is one beat of one sector. The fields that do not depend on
the request are listed in the following table.

=============================  ========  ========  ========  ==========================================
Field                          Full      Small     Proof     Meaning
=============================  ========  ========  ========  ==========================================
ARLEN, AWLEN                   0         0         0         One beat
ARSIZE, AWSIZE                 5         4         3         log2 S, one sector per beat
ARBURST, AWBURST               1         1         1         INCR
WLAST                          1         1         1         Each W beat is the last
ARADDR, AWADDR bits below      5         4         3         Zero, addresses are sector-aligned
=============================  ========  ========  ========  ==========================================

4. Operations
=============

4.1 Operations and Sizes
------------------------

The operations are listed in the following table.

====  ==========  =====================================================================
Op    Name        Effect
====  ==========  =====================================================================
0     Load        Reads the live lanes and gives one writeback
1     Store       Writes the live lanes and gives no writeback
2     Fence       Gives one fence completion when the earlier accesses of its warp
                  are complete (Section 7)
3     Illegal     Taken and discarded with error ILLEGAL (Section 10)
====  ==========  =====================================================================

The access sizes of loads and stores are listed in the following table.

====  ==========  ============  ===============================================
Size  Access      Alignment     Note
====  ==========  ============  ===============================================
0     Byte        1             Bits 7:0 of the lane's store data are written
1     Halfword    2             Bits 15:0 of the lane's store data are written
2     Word        4             Sign is ignored on a load
3     Illegal                   A load or store of this size is taken and
                                discarded with error ILLEGAL
====  ==========  ============  ===============================================

A load reads ``warp``, ``space``, ``size``, ``sign``, ``dst``, ``mask``,
``base`` and ``offset``. A store reads the same fields except ``sign`` and
``dst``, and reads ``data`` as well. A fence reads only ``warp``, and orders the
accesses of both spaces. A lane whose mask bit is clear is not performed.

The issuing side must not send a load whose destination register still waits
for an earlier load of the same warp. The operand collector's scoreboard
ensures this.

4.2 Addresses and Data
----------------------

The address of lane i is ``base[i] + offset`` modulo 2^A, so an offset in two's
complement can be negative. Memory is little-endian in both spaces. A halfword
access must be 2-byte aligned and a word access 4-byte aligned, so no access
crosses a word. A shared access must also lie inside the shared memory, which
means that all address bits at and above bit 15 (bit 10 small, bit 6 proof) are
zero. A lane of the mask that breaks one of these rules fails. It is not
performed, and it raises an error (Section 10). A lane that is both misaligned
and outside the shared memory counts as misaligned only.

The lanes of the mask that do not fail are the live lanes. Only live lanes are
performed, and only they count towards passes, sectors and the counters.

A load returns the bytes at its address, zero-extended to 32 bits, or
sign-extended when ``sign`` is set. A store writes the low bytes of its lane's
``data``.

4.3 Writeback Contents
----------------------

A load writeback carries the request's ``warp``, ``dst`` and ``mask``, and kind
0. Lane i of ``data`` holds the loaded value if lane i is live and its data
arrived without an error response (Section 10), and is zero otherwise. The
``error`` flag is set if any lane of the mask failed a check, or if any sector
read of a global load had an error response.

A fence writeback carries the fence's ``warp`` and kind 1. Its ``dst``,
``mask``, ``error`` and ``data`` are zero.

A load with an empty mask gives a writeback with zero data and ``error``
clear. A load whose lanes all failed gives a writeback with zero data and
``error`` set.

5. Shared Memory
================

5.1 Address Map
---------------

Shared memory holds 32 KiB in 32 banks of 256 words of 32 bits. The address map
is listed in the following table. The word of a lane is its address without
the two low bits.

=============  ==========  ==========  ==========
Field          Full        Small       Proof
=============  ==========  ==========  ==========
Byte in word   [1:0]       [1:0]       [1:0]
Bank           [6:2]       [4:2]       [3:2]
Row            [14:7]      [9:5]       [5:4]
=============  ==========  ==========  ==========

5.2 Passes
----------

A shared instruction is executed as one or more passes. At the start all live
lanes are pending. In each pass, the leader of each bank is the lowest-numbered
pending lane in that bank, and each pending lane whose word equals the word of
its bank's leader is served. Served lanes stop pending, and the next pass
follows in the next cycle until no lane is pending.

The conflict degree D of an instruction is the largest number of distinct words
that its live lanes touch in one bank. The instruction takes exactly
max(1, D) passes. Lanes that read one word get it in the same pass
(broadcast), and lanes of one word are not split over passes. An instruction
with no live lane takes one empty pass, which touches no bank and only carries
the instruction's completion.

A shared load gives its writeback once, after its last pass, with the lanes of
all its passes.

5.3 Stores
----------

A word store pass writes its words in one bank cycle. A byte or halfword store
pass takes two bank cycles, a read and then a write of the merged word, because
the banks have no byte write enables. No other pass enters the banks between
the two. Bytes of the word that no lane of the pass writes keep their value.
Where several lanes of one instruction write the same byte, the
highest-numbered lane wins. Such lanes share a word and so always share a pass.

5.4 Order
---------

Shared passes are performed in the order in which their instructions were
taken, over all warps. A shared load therefore sees all shared stores taken
before it, and no shared store taken after it. Shared load writebacks leave in
the order in which the loads were taken, relative to each other.

6. Global Memory
================

6.1 Coalescing
--------------

The sector of a lane is its address divided by S (bits 31:5 at full size, 31:4
small, 7:3 proof). A global instruction is coalesced one sector per cycle. In
each cycle the leader is the lowest-numbered pending lane, and each pending
lane in the leader's sector is served by one sector request. An instruction
with live lanes in K distinct sectors gives K sector requests, in the
order of the lowest lane of each sector. That is one request for a fully
coalesced byte access, four for a fully coalesced word access and at most 32.
An instruction with no live lane takes one coalescer cycle that issues nothing
and only carries its completion.

A load sector request is one AR. The R beat fills the lanes that the request
served, each from its bytes of the sector.

A store sector request is one AW and one W. The W beat carries, for each byte
of the sector that a served lane writes, the byte of the highest-numbered such
lane, and its strobe bit is set. Bytes of ``m_axi_wdata_o`` whose strobe is
clear have no specified value. A W beat always has at least one strobe bit set.

6.2 Transfers and IDs
---------------------

Each sector request takes an entry of the outstanding table, and the entry
number is its AXI ID. The lowest entry that is free at the start of the cycle
is taken. An entry is freed by the response to its request and cannot be
reused before then, so no ID is used twice while outstanding. The AR channel
carries the read requests and the AW and W channels the write requests, each
in the order in which they were allocated. AW and W of one request are offered
together and may be taken in different cycles, in either order.

The memory may return responses in any order across IDs and may stall AR, AW
and W as long as it likes. ``m_axi_rready_o`` and ``m_axi_bready_o`` are high
outside reset, so the unit takes each R and B in the cycle it is offered.
``m_axi_rlast_i`` is ignored.

6.3 Ordering
------------

Global accesses are ordered per sector, in the order in which their
instructions were taken. Before a sector request takes an entry, its sector is
compared with those of all outstanding requests. A read waits while a write to
its sector is outstanding. A write waits while a read or a write to its sector
is outstanding. Reads of one sector can be outstanding together. A request is
outstanding from the cycle after its allocation until the end of the cycle
after its response handshake. A waiting request stops all later sector
requests, of any warp, to keep them in order.

The memory system must be coherent per address. A read issued after the
response to a write of the same bytes returns the written bytes, and a write
issued after the response to an earlier write of the same bytes replaces them.
Given that, a global load returns, for each byte, the value of the last store
to that byte taken before the load, from any warp. After the traffic, each byte
of memory holds the value of the last store to it. Stores with a write error
are excepted (Section 10).

6.4 Load Completion
-------------------

A global load takes the lowest-numbered free gather slot when it reaches the
head of the global instruction queue, and waits there while no slot is free. Its
writeback is ready once the load has been coalesced and all of its sector reads
have returned, and its slot is then complete. Global loads complete in any
order, and each is matched to its writeback by warp and destination register.
The slot is freed when the writeback is taken by the writeback unit.

One complete slot at a time is offered to the writeback unit. The offer is
registered and stays unchanged until it is taken. When it is taken, or while no
slot is offered, the next offer is the first complete slot in round-robin order
that starts at the slot after the one offered last. A complete slot therefore
waits for at most ``NumSlots - 1`` other global loads to be written back
before its own offer, whatever the order in which slots complete. At the port,
at most ``NumSlots + 1`` other global load writebacks are taken after the cycle
of a load's last R beat and before its own. The count is the ``NumSlots - 1``
above, plus the one in the writeback register when the slot completes, plus
one taken in the cycle between the beat and the completion, which comes two
cycles after the beat.

7. Fences
=========

A fence of a warp completes once all accesses of that warp taken before it are
complete, and its completion is one fence writeback. Accesses taken after the
fence neither wait for it nor delay it, and the accesses of other warps do not
concern it. An access is complete at the point listed in the following table.

=======================  =================================================================
Access                   Complete when
=======================  =================================================================
Shared store             Its last pass, or its empty pass, is performed
Shared load              Its writeback is taken on the writeback port
Global load              Its writeback is taken on the writeback port
Global store             It has been coalesced and each sector write it caused has its
                         B response
=======================  =================================================================

The writeback of a fence therefore follows the writebacks of all loads of its
warp taken before it.

A warp can have one fence pending. A fence that arrives while its warp has a
fence pending is held in the intake stage until the completion of the earlier
fence has been taken by the writeback unit. While it is held,
``req_ready_o`` is low, so no request of any warp is taken. Fence writebacks of
one warp leave in the order of their fences.

The unit keeps two counts of incomplete accesses per warp, one per epoch. A
fence closes the current epoch and completes when the count of the closed epoch
reaches zero. This is why a warp can have only one fence pending.

8. Writeback Port
=================

The writeback port carries one result per cycle. Its three sources are the
shared loads, the completed global loads and the fence completions, and they
share the port in round-robin order, in the order shared, global, fence. The
source after the last winner has the first claim, and after a reset the shared
loads have it. Under mixed traffic each source gets its turn, and the latency
of each grows accordingly. Within the global source, complete gather slots are
offered one at a time in round-robin order (Section 6.4), so no complete load
waits behind more than ``NumSlots - 1`` others.

When ``wb_ready_i`` is low the held writeback waits and no result is lost. The
shared path stops once its result cannot leave, completed global loads keep
their gather slots, and the intake stops once the queue in front of it is full.
R and B responses are still taken in each cycle.

9. Timing
=========

The latencies are listed in the following table. Cycle 0 is the cycle of the
request handshake, and a response is taken in the cycle of its handshake. Each
figure holds in an otherwise idle unit with ``wb_ready_i`` high, and the k-th
request also needs AR or AW to take the earlier requests when offered.

==================================================================  ========
Path                                                                Cycles
==================================================================  ========
Shared load of one pass, request taken to ``wb_valid_o``            7
Shared load of D > 1 passes, request taken to ``wb_valid_o``        6 + D
Global load or store, request taken to its first AR or AW valid     5
Global load or store, request taken to its k-th AR or AW valid      4 + k
Last R beat of a global load taken to ``wb_valid_o``                4
Response taken to AR or AW valid of the request it released         3
Fence of a warp with nothing incomplete, taken to ``wb_valid_o``    3
Last earlier load's writeback taken to the fence's ``wb_valid_o``    2
Last earlier B response taken to the fence's ``wb_valid_o``          3
==================================================================  ========

The throughput figures are these:

- The intake takes one request per cycle while the queue in front of it has
  room.
- The shared path performs one pass per cycle for loads and word stores, and
  one pass every two cycles for byte and halfword stores, while it has the
  writeback port to itself.
- The global path issues one sector request per cycle on AR or AW while an
  entry is free, no hazard waits and the channel takes the requests.
- With a memory that answers each request 24 cycles after taking it and is
  always ready, a stream of fully coalesced word loads sustains one AR per
  cycle at full size, and a stream of such stores one AW per cycle.

9.1 Completion Bound
--------------------

Every load and every fence is written back within a bound of cycles, counted
from the take of its request to the take of its writeback, whatever requests
come before and after it. The bound depends on the three waits listed in the
following table. ``m_axi_rready_o`` and ``m_axi_bready_o`` are high outside
reset, so the unit adds no wait of its own to a response.

====  ==========================================================================
Wait  Meaning
====  ==========================================================================
Tr    Most cycles from an AR handshake, or from the later of the AW and W
      handshakes, to its R or B handshake
Ta    Most consecutive cycles that ``m_axi_arvalid_o``, ``m_axi_awvalid_o`` or
      ``m_axi_wvalid_o`` is high with its ready low
Tw    Most consecutive cycles that ``wb_valid_o`` is high with ``wb_ready_i``
      low
====  ==========================================================================

The bound is built from the terms in the following table. Qs, Qg and Qa are
the shared pass queue, global instruction queue and AR and AW queue depths of
Section 1, Ng is the number of gather slots, and Qr = 4 is the depth of the
shared result queue. An instruction takes at most N passes or N sector
requests.

====  ========================  ===============================================
Term  Value                     Meaning
====  ========================  ===============================================
H     Tw + 1                    Cycles that a result can hold the writeback
                                register
J     Qa (Ta + 1) + Tr + 1      Cycles after which every entry that is
                                outstanding in a cycle is free again
C     2N + 3H                   Cycles that an instruction can hold the shared
                                pass loop
M     (N + 1) (J + 1) + J       Cycles from the entry of a global instruction
                                into the sector loop until its last read has
                                returned
====  ========================  ===============================================

The bounds are listed in the following table.

============  =====================================================
Request       Bound in cycles
============  =====================================================
Shared load   Bs = (Qs + 2) C + 3 Qr H + Tw + 4
Global load   Bg = (Qg + 1) (M + 3H + 2) + M + 3 Ng H + Tw + 4
Fence         Bf = max(Bs, Bg) + 2 (Tw + 3 W H) + 2
============  =====================================================

The bounds hold for every request sequence that this datasheet allows,
including sub-word store passes, hazard waits, a full outstanding table, a
load waiting for a gather slot, a fence held in the intake stage, the
writeback round robin of Section 8 and error responses. They rest on the
round-robin offers of gather slots (Section 6.4) and of fences. They are
loose, because every wait is taken at its worst for every instruction ahead
at once. The number of outstanding entries does not appear, because a
waiting sector request needs only the entries that are already outstanding
to be answered. A stray response changes no bound.

The values for Tr = 24, Ta = 2 and Tw = 2 are listed in the following table.

============  ========  ========  ========
Request       Full      Small     Proof
============  ========  ========  ========
Shared load   480       192       110
Global load   7,951     2,371     821
Fence         8,533     2,449     863
============  ========  ========  ========

10. Errors
==========

The error cases are listed in the following table. Each sets its sticky bit in
ERR_STATUS and is counted once per event. An error neither holds the request
port nor hangs an instruction.

===  ==============  ====================================================  ==============================================
Bit  Name            Case                                                  Outcome
===  ==============  ====================================================  ==============================================
0    MISALIGNED      A lane of the mask whose address is not a multiple    The lane fails. A load returns 0 there and
                     of the access size                                    sets ``error``
1    SHARED_RANGE    A shared lane of the mask outside the shared memory   As MISALIGNED
2    READ_RESP       RRESP SLVERR or DECERR for an outstanding read        The sector's lanes return 0 and the load
                                                                           sets ``error``
3    WRITE_RESP      BRESP SLVERR or DECERR for an outstanding write       Error bit only. The unit makes no claim on
                                                                           what memory then holds at those bytes
4    STRAY_READ      R whose ID names no outstanding read                  Ignored
5    STRAY_WRITE     B whose ID names no outstanding write                 Ignored
6    ILLEGAL         Op 3, or a load or store of size 3                    Taken and discarded. No writeback, and no
                                                                           count other than its error counter
===  ==============  ====================================================  ==============================================

MISALIGNED and SHARED_RANGE are raised once per instruction that has at least
one lane of that kind, with the instruction's warp. READ_RESP and WRITE_RESP
carry the warp of the request that the response answers. STRAY_READ and
STRAY_WRITE carry warp 0. Only bit 1 of RRESP and BRESP is looked at, so
EXOKAY counts as OKAY. An R counts only if its ID names an outstanding read
both in the cycle of its handshake and in the next, and a B only if its ID
names an outstanding write in the cycle after its handshake, so a testbench
sends a stray response only while no global request is in the unit.

A load or store with an empty mask, or whose lanes all failed, is not an error
in itself. It takes one empty pass or coalescer cycle. A load gets its
writeback (Section 4.3), and a store completes.

11. Requests That Meet
======================

11.1 Outcomes
-------------

The outcome wherever requests meet on one sector, bank, word, entry, slot or
warp is listed in the following table. In the table, r is the cycle of a
response handshake.

===  ==============================================  ==============================================================
No.  Case                                            Outcome
===  ==============================================  ==============================================================
1    Global load and store of one sector from two    Acceptance order decides. If the load was taken first it
     warps, taken in consecutive cycles              returns the old bytes, and if the store was taken first the
                                                     load sees it
2    Global store, then a load of the same sector,   The load's AR waits for the store's B, and the load sees the
     by one warp in consecutive instructions         store
3    Global load, then a store to the same sector,   The store's AW waits for the load's R, and the load returns
     by one warp in consecutive instructions         the old bytes
4    Two global stores to one sector                 The second AW waits for the first B. The later store wins
5    Two global loads of one sector                  Both reads can be outstanding together
6    R or B in the cycle of a hazard check on its    The entry is freed at the end of r + 1, and a check in r or
     entry                                           r + 1 still sees it. A waiting request is allocated in r + 2
                                                     at the earliest
7    R or B in the cycle of an allocation            The allocation takes the lowest entry free at the start of its
                                                     cycle. The entry of the response is free from r + 2
8    R and B in one cycle                            Both are handled, independently
9    Two lanes of one instruction writing one byte   The highest-numbered lane wins, in both spaces
10   Lanes of one shared load reading one word       Served in one pass (broadcast)
11   Lanes of one global instruction in one sector   Served by one sector request
12   Shared store pass, then a shared load of the    The load sees the store, whatever the warps
     same word
13   Byte or halfword store, then another shared     The second merges into the word that the first wrote
     store to the same word
14   Fence and a request of its warp in              A request taken before the fence is ordered by it. One taken
     consecutive cycles                              after it is not, and does not delay it
15   Second fence of a warp while one is pending     Held in the intake. ``req_ready_o`` stays low until the first
                                                     fence's completion has been taken by the writeback unit
16   Fence of one warp and accesses of another       Not ordered
     warp
17   Global loads completing out of order            Free. Each load has its writeback, matched by warp and    
                                                     ``dst``
18   Two loads of one warp to one ``dst``, the       Not allowed (Section 4.1). If sent, both writebacks arrive
     first still pending                             in either order
19   Shared, global and fence results ready          Round robin. The order is free except as Section 9 states
     together
20   Shared and global access to one address value   Unrelated, because the spaces are separate memories
21   Clear of ERR_STATUS and a new error in one      The new error's bit is set. WARP takes its warp if the clear
     cycle                                           leaves no bit set that was set before (Section 12.3)
22   Errors of two kinds in one cycle                Both bits are set and both are counted. WARP, if loaded,
                                                     takes the warp of the lower-numbered kind
23   CNT_CTRL.CLEAR and a counted event in one       Free. A test clears the counters only while the unit is idle
     cycle
===  ==============================================  ==============================================================

11.2 What a Test Compares
-------------------------

A test can compare the following exactly:

- the number and contents of the writebacks, one per load and one per fence,
  except lanes that read undefined bytes (Section 2)
- the order of the shared load writebacks among themselves, the order of the
  fence writebacks of one warp, and that a fence writeback follows each
  writeback of a load of its warp taken before the fence
- the sequence of addresses on AR, and of addresses, strobes and strobed data
  on AW and W, each channel by itself
- the ordering rules of Section 6.3 on the AXI port and the memory image
  after the traffic
- the AXI fields of Section 3.3
- the counters of Section 12.4 marked as exact
- the latencies and rates of Section 9, under their conditions

A test must accept in any order the global load writebacks, relative to each
other and to shared and fence writebacks, the fence writebacks of different
warps, and the interleaving of AR with AW. It must not depend on the values of
the AXI IDs, other than that no ID is reused while outstanding.

12. Configuration Registers
===========================

12.1 APB Port
-------------

The APB4 port has zero wait states. An access takes effect in its access phase
(``psel_i`` and ``penable_i`` high). ``pprot_i`` is ignored. ``pslverr_o`` is
raised, and the access changes nothing, for an offset that names no register
(including one that is not a multiple of 4), a write to a read-only register
and a write whose strobes are not all set. Reads of mapped registers do not
fail.

12.2 Register Map
-----------------

The registers are listed in the following table. The C header
``ttc_lsu_regs.h`` in ``sw/`` gives the same offsets and fields. Bits outside
the listed fields are reserved. They read as zero and ignore writes.

======  ===========  ======  ============  ======================================================
Offset  Name         Access  Reset         Fields
======  ===========  ======  ============  ======================================================
0x000   ID           RO      0x54544C01    Block identifier
0x008   STATUS       RO      0x00000001    [0] IDLE
0x00c   ERR_STATUS   RW1C    0x00000000    [6:0] sticky error bits (Section 10),
                                           [20:16] WARP, read-only
0x010   IRQ_ENABLE   RW      0x00000000    [6:0] interrupt enable per error
0x014   CNT_CTRL     RW      0x00000001    [0] ENABLE, [1] CLEAR (write 1, reads 0)
0x018   CONFIG0      RO      per config    [7:0] warps, [15:8] lanes, [23:16] banks,
                                           [31:24] sector bytes
0x01c   CONFIG1      RO      per config    [15:0] words per bank, [23:16] entries,
                                           [31:24] gather slots
0x100   CNT_n_LO     RO      0             Counter n, bits 31:0, at 0x100 + 8n
0x104   CNT_n_HI     RO      0             Counter n, bits 63:32, at 0x104 + 8n
======  ===========  ======  ============  ======================================================

The values of CONFIG0 and CONFIG1 are listed in the following table.

===========  ============  ============  ============
Register     Full          Small         Proof
===========  ============  ============  ============
CONFIG0      0x20202020    0x10080804    0x08040402
CONFIG1      0x10200100    0x04080020    0x02040004
===========  ============  ============  ============

STATUS.IDLE is high when no request, instruction, pass, sector request,
outstanding entry, gather slot, pending fence, held writeback, or R or B
response being looked up (in the cycle after its handshake) remains in the
unit, and all epoch counts are zero. A read in cycle t shows the state at the
start of cycle t. A request taken in cycle t is not yet counted, and an entry
that leaves in cycle t still is.

12.3 Error Status and Interrupt
-------------------------------

A write of 1 clears an error bit, and a bit set in the same cycle as a write of
1 to clear it stays set. ERR_STATUS.WARP is loaded in a cycle in which an
error occurs while every error bit is clear or is cleared by that cycle's write
of ERR_STATUS, and holds the warp of that error. Bits of WARP above the warp
width read zero, and WARP reads zero while no error bit is set. ``irq_o`` is the
registered OR of ERR_STATUS and IRQ_ENABLE bit by bit, so it follows them one
cycle later.

12.4 Counters
-------------

The counters are listed in the following table. Exact counters can be
predicted per instruction from the request alone, and the column Adds gives
the amount for one instruction, with D its conflict degree, K its number of
sectors and L its number of live lanes. The stall counters depend on timing.

===  ================  ======  =========================================================  ==========
n    Name              Exact   Counts                                                     Adds
===  ================  ======  =========================================================  ==========
0    SHARED_LOADS      yes     Shared loads                                               1
1    SHARED_STORES     yes     Shared stores                                              1
2    GLOBAL_LOADS      yes     Global loads                                               1
3    GLOBAL_STORES     yes     Global stores                                              1
4    FENCES            yes     Fences                                                     1
5    SHARED_PASSES     yes     Shared passes, empty passes included                       max(1, D)
6    CONFLICT_PASSES   yes     Shared passes beyond the first of each instruction         max(1, D) - 1
7    RMW_PASSES        yes     Byte and halfword store passes that write                  D
8    SECTOR_READS      yes     Sector reads allocated                                     K
9    SECTOR_WRITES     yes     Sector writes allocated                                    K
10   GLOBAL_LANES      yes     Lanes served, added per sector request                     L
11   HAZARD_STALLS     no      Cycles in which a sector request waits on an
                               ordering hazard
12   FULL_STALLS       no      Cycles in which a sector request with no hazard
                               waits for a free entry
13   SLOT_STALLS       no      Cycles in which a load at the queue head waits for a
                               gather slot
14   WB_STALLS         no      Cycles with ``wb_valid_o`` high and ``wb_ready_i`` low
15   ERR_MISALIGNED    yes     MISALIGNED errors
16   ERR_SHARED_RANGE  yes     SHARED_RANGE errors
17   ERR_READ_RESP     yes     READ_RESP errors
18   ERR_WRITE_RESP    yes     WRITE_RESP errors
19   ERR_STRAY_READ    yes     STRAY_READ errors
20   ERR_STRAY_WRITE   yes     STRAY_WRITE errors
21   ERR_ILLEGAL       yes     ILLEGAL errors
===  ================  ======  =========================================================  ==========

The instruction counters count legal instructions, empty masks included, as
they leave the intake stage. An illegal request is counted only by
ERR_ILLEGAL. A sector request that waits only for room in the AR or AW queue
is counted by no stall counter. The coalescing efficiency of a run is
GLOBAL_LANES over the sum of SECTOR_READS and SECTOR_WRITES.

The counters count while CNT_CTRL.ENABLE is set. Writing 1 to CNT_CTRL.CLEAR
clears all counters and latched high halves. Reading a counter's low half
latches its high half, and a read of the high half returns the latched value.
In the proof configuration the counters are 16 bits wide and the bits above
read zero. Counters read while STATUS.IDLE is high are complete.

13. Protocol Models
===================

The global ordering rules of Section 6.3 and the fence rule of Section 7 are
model-checked by the two Murphi models in ``protocol/``, run by ``make model``.
Their findings and the choices made in writing them are listed in this section.
``protocol/README.rst`` gives the models, their properties and results, the
planted faults and the counterexample cases in full.

13.1 Models
-----------

The message model takes global loads, stores and fences as atomic steps
through the check and allocation, the outstanding table, the five AXI
channels, a memory, the gather slots and the epoch counts. Responses are
delivered in any order across IDs, and a response that its receiver does not
expect is an error. The pipeline model advances the whole global path by one
clock edge per rule, from the coalescer loop through stage M, the AXI queues,
the memory, the registered R and B, the gather slot and the writeback round
robin to the epoch counts and the held fence, and adds the byte store pass of
the shared path followed by a load of the same word. Both run at 2 warps,
2 lanes, 2 sectors, 2 entries and 1 gather slot, with values 0 to 2. Both
check that an ID and a slot have one owner and are freed once, that every
load returns per byte the last store accepted before it, per-sector order,
that a fence completes only after its earlier accesses and is ready as soon
as they are done (LR-01), and deadlock.

13.2 Choices
------------

The models reduce the plan as follows. Each sector holds one byte of global
data, so the merge of several lanes into one sector is not modelled, and the
shared word has two bytes. A store writes a value that its location does not
hold, so a load that returns the previous value is always seen. The reference
is a golden image updated when a store is accepted. The intake stage and the
instruction queue are folded into the step that takes a request, because they
keep order and come before every ordering decision. The message model's memory
takes AR in order and AW with W in order, the two channels in any order. The
pipeline model's memory answers any request it holds, at most one R or B per
cycle, and its writeback port is always ready. Among ready fences the pipeline
model offers the lowest warp first. The pipeline model takes requests in rounds
of three, at most two of them loads or stores, and starts a round when the unit
is idle. The models leave out error
responses, misaligned and out-of-range lanes, reset, halfword sizes, bank
conflicts, AXI and writeback backpressure and more than one gather slot, which
the testbench and the proofs cover. The message model took 132 s and the
pipeline model 96 s, and every planted fault (a read past an outstanding
write, a store counted down on its last-issued sector's B, the check and the
allocation in different stages without a compare, a fence that counts later
requests, and five more) gave a counterexample.

13.3 Findings
-------------

The models confirmed the ordering and fence rules of this datasheet at these
sizes and found no missing rule. They fixed the following points, which the
rules above state:

- A pending fence is offered in the cycle after the count event of the last
  earlier access of its warp, whatever later accesses of the warp are in
  flight.
- A second fence of a warp leaves the intake stage in the cycle after the
  first fence is taken by the writeback unit. A fence that arrives in the
  cycle the first one is taken is held as well.
- A store with no live lane removes its own count in its empty cycle.
  Counting a store down on B responses only would never complete a later fence
  of that warp.
- An entry stays occupied to the end of the cycle after its response
  handshake, so a request in that cycle takes another entry and its hazard
  check still sees the answered one.
- The hazard check sees the request allocated in the cycle before, because the
  check and the allocation are in one cycle and an entry is occupied from the
  next.
- No pass enters the banks in the write cycle of a byte or halfword store
  pass, so a load of the same word right behind it returns the merged word.
- A load's gather slot is marked finished with the allocation of its last
  sector and never earlier, or the slot could complete before its last read.
- Lowest-warp-first fence arbitration was not checked for starvation. A warp
  that sends fences back to back could then delay another warp's ready fence
  without bound. The unit offers ready fences in round-robin order over the
  warps, which avoids this.

Each counterexample and finding is a directed case of ``make
test-lsu-model-cases`` and ``make test-lsu-small-model-cases``.
