.. ===========================================================================
.. rt_interface.rst
.. Traversal unit ports, arithmetic, rules and registers
.. ===========================================================================

===============================================
Titicaca-OC Shadow-Ray Traversal Unit Datasheet
===============================================

1. Function
===========

The traversal unit answers shadow-ray queries for a 32-warp compute unit. A
query gives a ray segment and the root of a bounding volume hierarchy (BVH) in
memory, and the answer is whether any triangle of the hierarchy meets the
segment. The unit fetches 4-wide BVH nodes and triangles over an AXI4 read
master, tests child boxes and triangles in a binary32-based arithmetic, and
stops a ray at its first hit, because a shadow ray needs no closest hit. Up to
32 rays are in flight, each in a slot of its own, so that memory latency is
hidden. Every triangle is opaque and double-sided. Instance transforms,
closest-hit queries, face culling and programmable any-hit shaders are not
supported.

All sizes come from the configuration struct ``ttc_rt_cfg_t`` in
``ttc_rt_pkg``. The configurations are listed in the following table. The
numbers in this document are those of the full configuration unless stated
otherwise.

==================================  ======  ======  ======
Parameter                           Full    Small   Proof
==================================  ======  ======  ======
Ray slots (AXI IDs)                 32      4       2
Stack records per ray               16      4       2
Triangles per leaf, at most         8       4       2
Tag width in bits                   16      16      2
Address width in bits               32      32      12
Step count width in bits            16      16      4
Counter width in bits               64      64      16
==================================  ======  ======  ======

The small configuration is selected with the define ``TTC_RT_CFG_SMALL`` and
the proof configuration with ``TTC_RT_CFG_PROOF``. The parameter ``Cfg`` of
``ttc_rt_top`` must equal the selected configuration, because the port widths
follow the package. The AXI data width is 256 bits and the arithmetic is the
same at every size.

2. Clock and Reset
==================

The unit has one clock (``clk_i``, 400 MHz) and one active-low asynchronous
reset (``rst_ni``). The release of the reset is synchronized inside the unit
by a two-flop synchronizer. The APB port runs on ``clk_i``, so a reset always
acts on the whole unit.

While ``rst_ni`` is low, and until the second rising edge of ``clk_i`` after
it rises, the unit is in reset. In reset no port takes a transfer.
``req_ready_o``, ``resp_valid_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``,
``pready_o`` and ``irq_o`` are low. The first cycle after reset is the first
cycle in which the unit is out of reset, and every port can be used in it.

A reset drops every ray and every outstanding burst. A ray taken before the
reset whose response was not taken gets no response. Registers and counters
return to their reset values. The AXI port and the memory behind it must be
reset with the unit, because a beat of a burst from before the reset could
not be told from a beat of a new one.

3. Ports
========

3.1 Port List
-------------

The top-level ports are listed in the following table. Widths are those of
the full configuration. All ports are sampled on the rising edge of ``clk_i``.

======================  =====  ==============  ==============================================
Port                    Dir    Width / type    Description
======================  =====  ==============  ==============================================
``clk_i``               in     1               Clock
``rst_ni``              in     1               Asynchronous reset, active low
``req_valid_i``         in     1               Ray valid
``req_ready_o``         out    1               Ray taken when both are high
``req_i``               in     ``req_t``       Ray query (Section 3.2)
``resp_valid_o``        out    1               Response valid
``resp_ready_i``        in     1               Response taken when both are high
``resp_o``              out    ``resp_t``      Answer of one ray (Section 3.2)
``m_axi_arvalid_o``     out    1               Read address valid
``m_axi_arready_i``     in     1               Read address ready
``m_axi_arid_o``        out    5               Read ID, the ray's slot
``m_axi_araddr_o``      out    32              Address of the node or leaf
``m_axi_arlen_o``       out    8               Beats minus one (Section 3.3)
``m_axi_arsize_o``      out    3               Constant 5, 32-byte beats
``m_axi_arburst_o``     out    2               Constant 1, INCR
``m_axi_rvalid_i``      in     1               Read data valid
``m_axi_rready_o``      out    1               High outside reset
``m_axi_rid_i``         in     5               Read ID
``m_axi_rdata_i``       in     256             Beat data
``m_axi_rresp_i``       in     2               Read response, bit 1 is an error
``m_axi_rlast_i``       in     1               Last beat of the burst (Section 6.5)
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
AXI ID (log2 of the slots)                      5         2         1
AXI address                                     32        32        12
``req_t``                                       304       304       290
``resp_t``                                      52        52        18
==============================================  ========  ========  ========

Rays and responses use valid/ready handshakes. A ray must stay valid and
unchanged until it is taken, and the unit holds ``resp_valid_o`` and
``resp_o`` until the response is taken. ``req_ready_o`` does not depend on
``req_valid_i`` or ``req_i``. The AXI4 master port has only the read address
and read data channels, with the signals listed.

3.2 Ray and Response
--------------------

The ray and response structs are type parameters of ``ttc_rt_top``
(``req_t`` and ``resp_t``). Their defaults are the package structs
``rt_req_t`` and ``rt_resp_t``, and a replacement must keep the field names.
The fields are listed in the following table, most significant first. Every
coordinate, direction component and interval end is a binary32 value.

============  ============  ======  ======  ======  ==================================================
Struct        Field         Full    Small   Proof   Meaning
============  ============  ======  ======  ======  ==================================================
``req_t``     ``tag``       16      16      2       Chosen by the requester, returned with the answer
``req_t``     ``origin_x``  32      32      32      Origin, x
``req_t``     ``origin_y``  32      32      32      Origin, y
``req_t``     ``origin_z``  32      32      32      Origin, z
``req_t``     ``dir_x``     32      32      32      Direction, x (need not be normalized)
``req_t``     ``dir_y``     32      32      32      Direction, y
``req_t``     ``dir_z``     32      32      32      Direction, z
``req_t``     ``tmin``      32      32      32      Start of the segment, in units of the direction
``req_t``     ``tmax``      32      32      32      End of the segment
``req_t``     ``root``      32      32      32      Reference of the BVH root (Section 4.3)
``resp_t``    ``tag``       16      16      2       Tag of the ray
``resp_t``    ``occluded``  1       1       1       Some triangle meets the segment
``resp_t``    ``error``     3       3       3       Error kind (Section 7), 0 for none
``resp_t``    ``triangle``  32      32      12      Address of the triangle found, 0 unless occluded
============  ============  ======  ======  ======  ==================================================

Every ray taken gets exactly one response. Responses come in completion
order, not request order, so the tag is returned with each. The tag is not
checked and may repeat.

A ray is occluded when the triangle test of Section 5.5 finds a hit on some
triangle reachable from the root. An occluded ray returns the address of the
first such triangle in the visit order of Section 6. A ray that is not
occluded returns address 0, and so does a ray that ends in an error.

3.3 AXI Fields
--------------

A node is read by one burst of 4 beats, and a leaf of n triangles by one
burst of 2n beats. ARLEN is 3 for a node and 2n - 1 for a leaf. ARSIZE is 5
and ARBURST is INCR on every burst. ARID is the slot of the ray, and a slot
has at most one burst outstanding, so the beats of one burst arrive in order
while beats of different IDs may interleave in any way.

4. Memory Format
================

4.1 Nodes
---------

Memory is little-endian. A beat holds 32 bytes, and 32-bit word i of a beat
is ``rdata[32 i + 31 : 32 i]``. A node holds four child entries, one per
beat, and is 128 bytes long and 128-byte aligned. Beat c of a node's burst is
child entry c, laid out as in the following table.

======  ==============================================
Word    Contents
======  ==============================================
0 - 2   Lower corner of the child's box, x, y, z
3 - 5   Upper corner of the child's box, x, y, z
6       Reference of the child (Section 4.3)
7       Reserved, ignored
======  ==============================================

4.2 Leaves and Triangles
------------------------

A leaf is 1 to 8 triangles stored one after another. A triangle is 64 bytes
long and 64-byte aligned, and triangle i of a leaf is at the leaf's address
plus 64 i. Its two beats are laid out as in the following table.

======  ==============================================  ==============================
Word    First beat                                      Second beat
======  ==============================================  ==============================
0 - 2   Vertex v0, x, y, z                              Word 0 is vertex v2, z
3 - 5   Vertex v1, x, y, z                              Reserved, ignored
6 - 7   Vertex v2, x, y                                 Reserved, ignored
======  ==============================================  ==============================

The unit only reads memory. The BVH must not be written while a ray that uses
it is in flight. If it is, the answers of those rays are undefined, but every
ray still gets its response.

4.3 References
--------------

A reference is a 32-bit word whose bits 1:0 give the kind of the child. Its
fields are listed in the following table.

=====  ========  ====================================================================
Kind   Name      Fields
=====  ========  ====================================================================
0      Empty     The other bits are ignored. An empty child is never entered
1      Node      Address in bits 31:7, bits 6:2 must be zero
2      Leaf      Address in bits 31:6, triangle count n in bits 5:2
3      Reserved  None
=====  ========  ====================================================================

A reference is broken when its kind is reserved, when a node reference has a
bit of 6:2 set, when a leaf's count is 0 or more than 8, when a leaf's burst
would cross a 4 KiB boundary ((address mod 4096) + 64 n > 4096), or when a
bit at or above the address width is set (proof configuration only). A broken
reference ends the ray with a reference error when the ray would fetch it,
and not before, so a broken reference in a child that is never visited has no
effect. A BVH builder must therefore align leaves. A root reference of kind
empty ends the ray not occluded, with no fetch.

5. Arithmetic
=============

5.1 Extended Format
-------------------

Ray, box and triangle values arrive as binary32. Inside the tests every value
is held in an extended format (``fp_ext_t`` in ``ttc_fp_pkg``) with a 24-bit
significand and a 12-bit two's-complement exponent. Its fields are listed in
the following table, most significant first.

==============  ======  ============================================================
Field           Bits    Meaning
==============  ======  ============================================================
``nan``         1       Not a number
``infinity``    1       Infinity of sign ``sign``
``zero``        1       Zero of sign ``sign``
``sign``        1       Sign
``exponent``    12      Unbiased exponent e, two's complement
``fraction``    23      Fraction f, the leading one is implied
==============  ======  ============================================================

A value with no flag set is (-1)^sign x 1.f x 2^e. A zero, infinity or NaN has
its exponent and fraction zero, and a NaN has sign 0. A binary32 value is
converted exactly, a subnormal included. An infinity stays an infinity and
every NaN becomes the one NaN.

Every operation of Sections 5.2 to 5.5 rounds its exact result once, to 24
significant bits, to nearest with ties to even. This is written rnd() below.
Because no operation of those sections can leave the exponent range for
finite inputs, no result is ever rounded to an infinity, a zero or a
subnormal. A zero result of an addition is +0. The sign of a zero never
changes an outcome, because zeros enter only comparisons, where -0 equals +0.
Infinities and NaNs follow the usual rules (infinity times zero and infinity
minus infinity are NaN).

The exponent width follows from the range of the values that the tests can
produce. Finite binary32 magnitudes lie in [2^-149, 2^128). Reciprocals lie
in [2^-128, 2^149], so box distances lie in [2^-277, 2^278]. The shear
constants Sx and Sy have magnitudes of at most 1 and at least 2^-277, the
translated vertices are multiples of 2^-149 below 2^129, and so the sheared
coordinates are multiples of 2^-449 below 2^131. Edge functions are then
multiples of 2^-898 below 2^263, det lies below 2^265, and the terms of T
are multiples of 2^-1221 below 2^543. Every exponent therefore lies in
[-1221, 543]. Eleven bits would hold this range with a bias, and the unit
uses twelve bits in two's complement (-2048 to 2047), which hold it with no
bias and with a margin at both ends.

5.2 Ray Checks and Setup
------------------------

A ray is checked when it is taken, in the order of the following table. The
first row that applies decides.

===  ===================================================================  ==========================================
No.  Condition                                                            Outcome
===  ===================================================================  ==========================================
1    A NaN in any component of the origin, the direction, tmin or tmax,   Invalid ray error, no fetch
     an infinite origin or direction component, or all three direction
     components zero (of either sign)
2    tmin greater than tmax (binary32 order, -0 equals +0)                Not occluded, no error, no fetch
3    Root of kind empty                                                   Not occluded, no error, no fetch
4    Broken root reference (Section 4.3)                                  Reference error, no fetch
5    Otherwise                                                            Setup, then the root fetch
===  ===================================================================  ==========================================

tmin and tmax may be infinite. Setup computes, once per ray:

- the reciprocal of each direction component, rcp[a] = rnd(1 / d[a]), with
  rcp(+0) = +infinity and rcp(-0) = -infinity;
- the axis kz of the largest direction magnitude, ties going to the lower
  axis (x before y before z), then kx = (kz + 1) mod 3 and
  ky = (kx + 1) mod 3, with kx and ky swapped when d[kz] is negative;
- the shear constants Sz = rcp[kz], Sx = rnd(d[kx] x Sz) and
  Sy = rnd(d[ky] x Sz).

Sx and Sy lie between -1 and 1. The ray's data never changes until its slot
is released.

5.3 Box Test
------------

A child entry's box is tested against the ray as follows, with o the origin,
L and H the lower and upper corners.

1. If any of the six box coordinates is a NaN, the box is missed.
2. For each axis a, dl = rnd(L[a] - o[a]), du = rnd(H[a] - o[a]),
   t0 = rnd(dl x rcp[a]) and t1 = rnd(du x rcp[a]).
3. If t0 or t1 is a NaN, the axis does not limit the interval, and near[a]
   is -infinity and far[a] is +infinity. This happens only when the
   direction component is zero and the origin lies on the slab's plane.
   Otherwise near[a] = min(t0, t1) and far[a] = max(t0, t1).
4. entry = max(tmin, near[x], near[y], near[z]) and
   exit = min(tmax, far[x], far[y], far[z]).
5. The box is hit when entry is not +infinity, exit is not -infinity, and
   either entry <= exit or rnd(entry - exit) <= max(\|entry\|, \|exit\|) x 2^-21.

In step 5, entry > exit implies that both are finite, and the right side is
exact because it only moves the exponent. Infinite box coordinates follow the
arithmetic of steps 2 to 4. The test does not look at the child's reference,
and an empty child is ignored by traversal whatever its result.

5.4 Box Margin
--------------

The box test is conservative: a box that the exact segment touches, faces,
edges and corners included, is never rejected, for every finite input. Each
computed distance comes from three rounded operations (the reciprocal, the
subtraction and the product), each with a relative error of at most
u = 2^-24, so it lies within a relative error gamma = (1 + u)^3 - 1 of the
exact distance. tmin and tmax carry no error. If the exact entry does not
exceed the exact exit, the computed ones satisfy
entry - exit <= (\|entry\| + \|exit\|) gamma / (1 - gamma)
<= max(\|entry\|, \|exit\|) x 2 gamma / (1 - gamma), and
2 gamma / (1 - gamma) < 8u = 2^-21. Rounding is monotone and the bound
max(\|entry\|, \|exit\|) x 2^-21 is representable, so rnd(entry - exit) does not
exceed it either. Because no operation overflows or underflows in the
extended format, the relative bound holds for subnormal, tiny and
largest-finite values alike. A NaN axis of step 3 is exact, because the ray
then lies in the slab's plane for every t.

5.5 Triangle Test
-----------------

The triangle test is the watertight test of Woop, Benthin and Wald
(Watertight Ray/Triangle Intersection, Journal of Computer Graphics
Techniques, 2013), with every division removed. With o the origin
and v0, v1, v2 the vertices, it runs as follows.

1. If any vertex coordinate is an infinity or a NaN, the triangle is missed.
2. A = rnd(v0 - o), B = rnd(v1 - o) and C = rnd(v2 - o), per component.
3. Ax = rnd(A[kx] - Sx x A[kz]) and Ay = rnd(A[ky] - Sy x A[kz]), each fused
   with one rounding, and the same for B and C. Az = rnd(Sz x A[kz]),
   Bz = rnd(Sz x B[kz]) and Cz = rnd(Sz x C[kz]).
4. U = rnd(Cx x By - Cy x Bx), V = rnd(Ax x Cy - Ay x Cx) and
   W = rnd(Bx x Ay - By x Ax), each a difference of two products rounded
   once, so that its sign is exact.
5. The triangle is missed when U, V or W is negative and U, V or W is
   positive.
6. det = rnd(rnd(U + V) + W). The triangle is missed when det is zero.
7. T = rnd(rnd(U x Az + V x Bz) + W x Cz). The inner sum of two products is
   rounded once, and the outer product and sum are fused with one rounding.
8. If det is negative, T and det are negated.
9. lo = rnd(tmin x det) and hi = rnd(tmax x det). The triangle is hit when
   lo <= T <= hi.

Because an edge function depends only on the two vertices of its edge and
its sign is exact, an edge shared by two triangles gives exactly opposite
values in them. A ray therefore never passes between two triangles that share
an edge, and a ray through a shared vertex or edge hits at least one of them.
A degenerate triangle (det zero) is never hit.

6. Traversal
============

6.1 Visit Order
---------------

Each ray takes a slot when it is taken, and the slot number is the AXI ID of
its fetches. Traversal is depth first and starts with the fetch of the root.
When a node's four boxes have been tested, the children that were hit and
are not empty are visited in child order. The first is fetched next, and the
others (one to three references) are pushed onto the ray's stack as one
record. A record holds three references, and its unused places hold empty
references.

When a node has no hit child that is not empty, or a leaf ends without a hit,
the next reference is taken from the first non-empty place of the top record,
which is then cleared. If the top record is empty, the record below it takes
its place. A ray whose stack holds no reference ends not occluded. The order
of fetches, and so the triangle reported, is fixed by these rules and the
test outcomes.

6.2 Stack
---------

A ray's stack holds at most 16 records. A push onto a stack that already
holds 16 records that are not empty ends the ray with a stack error, and no
fetch is made. The top record of every ray is kept in flops and the records
below it in a single-port RAM, and a step needs at most one access to the
RAM. A record emptied by pops does not count towards the limit.

6.3 Reference Checks and Step Limit
-----------------------------------

The reference of every fetch is checked as Section 4.3 states, when the ray
would fetch it. Each ray counts its fetches, the root fetch included. A step
that needs a fetch when the ray's count already equals the value of
STEP_LIMIT ends the ray with a step limit error, so a BVH with a cycle
cannot hang a slot. A STEP_LIMIT of 0 acts as 1. The root fetch is never
refused, and a step that ends the ray without a fetch is not affected by the
limit.

A step can meet more than one of these checks. A node step whose hit
children need a push checks the stack first (stack error), then the
reference of the child to fetch (reference error), then the step count (step
limit error). A pop checks the reference, then the step count. A reference of
the reserved kind is not empty, so a hit child of that kind is visited and
fails its check when it is fetched.

6.4 Leaves and the Order of a Burst
-----------------------------------

The triangles of a leaf are tested in order. The first triangle hit ends the
ray occluded, with the triangle's address, and the ray responds without
waiting for the rest of its burst. A beat that memory answers with an error
carries an error mark through its test pipeline at the beat's own latency,
so the results of earlier beats of the burst reach traversal first. The
first, in burst order, of a beat that completes a hitting triangle and a beat
with an error mark ends the ray. Every beat of an ended ray that arrives
later, at the R channel or at the end of a test pipeline, is dropped and
counted, and never gives a second response. A beat with an error mark that
completes a triangle ends the ray with a memory error, whatever the
triangle's data. The number of beats dropped for a ray is therefore the
number of beats of its last burst after the beat that ended it, whatever the
timing.

6.5 R Channel
-------------

``m_axi_rready_o`` is high outside reset, so the R channel never waits on the
unit. The unit counts the beats of each slot's burst. The rules for the
channel are listed in the following table.

===  ==============================================  ===========================================================
No.  Beat                                            Outcome
===  ==============================================  ===========================================================
1    RRESP bit 1 set (SLVERR or DECERR)              Error mark. The ray ends with a memory error there, unless
                                                     an earlier triangle of the burst hits
2    RLAST set on a beat before the expected last    Error mark, protocol error bit. The burst is complete at
                                                     this beat
3    RLAST clear on the expected last beat           Error mark, protocol error bit. The burst is complete at
                                                     this beat
4    RID of a slot with no burst outstanding         Ignored, protocol error bit
===  ==============================================  ===========================================================

A slot is released when its response has been taken, its burst is complete
and no beat of it is left in a test pipeline. Only then can a new ray take
it.

7. Errors
=========

Each error of a ray ends that ray with an error response, is counted, sets a
sticky bit in ERR_STATUS and can raise the interrupt. The protocol error
belongs to no ray and sets its bit only. No error holds a port or hangs a
slot. The error kinds are listed in the following table.

=====  ===============  ===========================================================
Code   Error            Cause
=====  ===============  ===========================================================
0      None
1      Invalid ray      Section 5.2, row 1
2      Reference        A broken reference fetched (Section 4.3)
3      Memory           An error mark reached traversal first (Sections 6.4, 6.5)
4      Stack            A push beyond the last record (Section 6.2)
5      Step limit       Section 6.3
=====  ===============  ===========================================================

The error bit of a ray's error is set when its response is taken, and the
ray's tag is captured in ERR_STATUS if no error bit was set before. The
protocol bit is set when the beat is seen, and it captures tag 0.

8. Latency and Throughput
=========================

The latencies and rates of the unit are listed in the following table. A
latency counts from the cycle of the named event (cycle 0) to the first cycle
in which the output is valid, in an otherwise idle unit with the response port
and ARREADY high. The limits are the specification's, and each figure is
checked by the named test at both sizes.

====================================================  ========  =======  ==============================
Path or rate                                          Figure    Limit    Test
====================================================  ========  =======  ==============================
Ray taken to its first ARVALID                        13        16       ``test-rt-latency-ar``
Last beat of the node that ends a ray to its          16        20       ``test-rt-latency-node``
response
Beat that completes a hitting triangle to the         30        32       ``test-rt-latency-tri``
response
Rays taken while a slot is free                       1 per 3   1 per 4  ``test-rt-setup-rate``
                                                      cycles    cycles
Node beats tested by the box pipeline                 1 per     1 per    ``test-rt-arith-box-rate``
                                                      cycle     cycle
Leaf beats taken by the triangle pipeline             1 per     1 per    ``test-rt-arith-tri-rate``
                                                      cycle     cycle
R beats in a 10,000-cycle window, memory answering    100%      90%      ``test-rt-stream``
64 cycles after AR and always ready, backlog of
rays, scene of 12,000 triangles
====================================================  ========  =======  ==============================

The box pipeline's result leaves 11 cycles after its beat and the triangle
pipeline's 27 cycles after its beat, whatever the traffic. A response that
waits for the port, a full AR queue or a ray that waits for its step pick
adds to the latencies above, but never to the pipelines' own.

9. Requests That Meet
=====================

The outcome wherever requests meet on one slot, queue, register or port in one
cycle is listed in the following table. In the table, c is the cycle in which
they meet.

===  ==============================================  ==============================================================
No.  Case                                            Outcome
===  ==============================================  ==============================================================
1    Root fetch of a new ray and next fetch of a     Both are queued. The root fetch is issued first
     traversal step
2    A ray that ends in the intake and a ray that    Both responses are queued. The intake's ray responds first
     ends in traversal
3    Results of two slots leave the box and the      Both are kept. Slots whose burst is complete are stepped one
     triangle pipelines                              per cycle, in round-robin order from the slot after the last
                                                     one stepped
4    An R beat of a ray that ends in c               The beat is dropped and counted in BEATS_DROPPED
5    A hitting triangle and an error beat of one     The one earlier in the burst ends the ray, whatever their
     burst                                           cycles (Section 6.4)
6    Response of a slot taken in c                   The slot is released in c + 1 at the earliest, when no beat
                                                     of it is left in the unit, and can take a new ray from c + 2
7    A ray valid while no slot is free               Not taken. NO_SLOT counts the cycle
8    STEP_LIMIT written in c and a ray taken in c    The write is accepted if no slot was taken before c, and
                                                     the new ray uses the new limit
9    Two errors set in one cycle while ERR_STATUS    Both bits are set. The tag of the lower-numbered bit is
     is clear                                        captured
10   An error and the write that clears its bit      The bit stays set
11   CNT_CTRL clear written in c and counted events  Every counter reads 0 after c. Events of cycles c - 1 and c
                                                     are not counted
12   Read of a counter's low half and an event of    The read returns the value before the event, and the high
     that counter                                    half latched with it matches that value
13   A node step that needs a push, a broken         The checks run in the order of Section 6.3, so the first
     reference and the step limit                    that fails decides the error
===  ==============================================  ==============================================================

10. Registers
=============

10.1 Register Map
-----------------

The registers are listed in the following table. Every register is 32 bits
wide and word-aligned. An access to an unlisted or misaligned offset, a write to
a read-only register and a write whose strobes are not all set are refused with
PSLVERR and change nothing. A refused read returns 0.

========  ==============  =======  ==============  ==================================================
Offset    Name            Access   Reset           Contents
========  ==============  =======  ==============  ==================================================
0x000     ID              RO       0x54545201      Identification
0x004     CONFIG          RO       per size        Sizes (Section 10.2)
0x008     STATUS          RO       0x00000001      Idle and rays in flight
0x00C     ERR_STATUS      RW1C     0x00000000      Sticky error bits and the tag of the first error
0x010     IRQ_ENABLE      RW       0x00000000      One enable per error bit
0x014     CNT_CTRL        RW       0x00000001      Counter enable and clear
0x018     STEP_LIMIT      RW       0x0000ffff      Fetches per ray, at most
0x100     CNT_LO(i)       RO       0x00000000      Counter i, bits 31:0, at 0x100 + 8 i
0x104     CNT_HI(i)       RO       0x00000000      Counter i, bits 63:32, at 0x104 + 8 i
========  ==============  =======  ==============  ==================================================

10.2 Fields
-----------

The fields are listed in the following table. Bits outside the listed fields
are reserved. They read as zero and ignore writes.

==============  ========  ================================================================
Register        Bits      Field
==============  ========  ================================================================
CONFIG          7:0       Ray slots
CONFIG          15:8      Stack records per ray
CONFIG          23:16     Triangles per leaf, at most
CONFIG          31:24     Tag width in bits
STATUS          0         Idle, no slot taken
STATUS          13:8      Rays in flight, the slots taken
ERR_STATUS      0         Invalid ray
ERR_STATUS      1         Reference
ERR_STATUS      2         Memory
ERR_STATUS      3         Stack
ERR_STATUS      4         Step limit
ERR_STATUS      5         Protocol
ERR_STATUS      31:16     Tag of an error (below), 0 while no bit is set
IRQ_ENABLE      5:0       Enables of the ERR_STATUS bits
CNT_CTRL        0         Counting enabled
CNT_CTRL        1         Write 1 to clear every counter, reads 0
STEP_LIMIT      15:0      Step limit (step count width of the configuration)
==============  ========  ================================================================

The tag is loaded in a cycle in which an error occurs while every error bit is
clear or is cleared by that cycle's write of ERR_STATUS, and holds the tag of
that error. ``irq_o`` is high while a bit of ERR_STATUS and its enable are both
set. A write of one to an ERR_STATUS bit clears it, and an error in the same
cycle wins over the clear. STEP_LIMIT can be written only while the unit is
idle. A write while a ray is in flight is refused with PSLVERR and leaves the
register unchanged. A read of a counter's low half latches its high half, so
the low half must be read first.

10.3 Counters
-------------

The counters are listed in the following table. A response is counted when it
is taken. A beat with an error mark for a ray that has not ended is counted as
neither tested nor dropped, and an empty child's box counts as tested.

=====  ==================  ===========================================================
Index  Name                Counts
=====  ==================  ===========================================================
0      RAYS                Rays taken
1      OCCLUDED            Occluded responses
2      ERR_INVALID         Responses with the invalid ray error
3      ERR_REFERENCE       Responses with the reference error
4      ERR_MEMORY          Responses with the memory error
5      ERR_STACK           Responses with the stack error
6      ERR_STEP_LIMIT      Responses with the step limit error
7      NODE_FETCHES        Node bursts (AR handshakes)
8      LEAF_FETCHES        Leaf bursts (AR handshakes)
9      BOXES_TESTED        Node beats tested for a ray that had not ended
10     BOXES_HIT           Of those, boxes hit whose reference is not empty
11     TRIS_TESTED         Triangles completed for a ray that had not ended
12     TRIS_HIT            Of those, triangles hit
13     BEATS               R beats taken
14     BEATS_DROPPED       Beats of ended rays dropped, at R or at a pipeline's end
15     NO_SLOT             Cycles with a ray valid and no slot free
16     RESP_STALL          Cycles with a response valid and not taken
17     AR_WAIT             Cycles with ARVALID high and ARREADY low
=====  ==================  ===========================================================
