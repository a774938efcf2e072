.. ===========================================================================
.. interface.rst
.. Titicaca-OC ports, protocols and registers
.. ===========================================================================

===================================
Titicaca-OC Interface Specification
===================================

1. Function
===========

Titicaca-OC is the operand collector and scalar issue stage of a 32-warp SIMT
compute unit. It buffers decoded instructions per warp, checks their hazards,
reads their operands from a 256 KiB banked vector register file and dispatches
them to two SIMD pipelines, a special function unit (SFU) and a load-store unit
(LSU). Instructions whose sources are uniform across the active lanes run on
two scalar pipelines inside the block. Results return on three writeback ports
and from the scalar pipelines, and are written under per-register uniform tags
(U bits) so that a uniform value is stored in and read from one quad of the
register file.

Every size comes from the configuration struct ``ttc_cfg_t`` in ``ttc_pkg``.
Two configurations are built. The numbers in this document are those of the
full configuration unless stated otherwise.

The configurations are listed in the following table.

==========================  ======  ======
Parameter                   Full    Small
==========================  ======  ======
Warps                       32      2
Registers per warp          64      8
Lanes                       32      8
Quads (lane groups)         4       4
Lanes per quad              8       2
Register banks              4       2
Vector collectors           8       8
Scalar collectors           4       4
SFU and LSU collector caps  3, 3    3, 3
Instruction buffer depth    2       2
Writeback port queue depth  2       2
Scalar result queue depth   8       8
Launch generation width     2 bits  2 bits
==========================  ======  ======

The small configuration is selected at compile time with the define
``TTC_CFG_SMALL``. It is used for the formal proofs and for a second run of the
top-level tests.

2. Clock and Reset
==================

The block has one clock (``clk_i``, 400 MHz) and one active-low asynchronous
reset (``rst_ni``). The release of the reset is synchronized inside the block by
a two-flop synchronizer. The APB port runs on ``clk_i``, so there is no other
clock domain, and a reset always clears the whole block.

While ``rst_ni`` is low, and until the second rising edge of ``clk_i`` after it
rises, the block is in reset. In reset every ready output is low
(``dec_ready_o``, ``wb_ready_o``, ``pready_o``), every valid output is low, and
``dec_space_o``, ``dec_credit_o``, ``bar_arrive_o``, ``warp_done_o`` and
``irq_o`` are low. The first cycle after reset is the first cycle in which the
block is out of reset. Any port can be used in that cycle.

A reset frees every warp, clears every pending write, pending read and U bit,
empties every buffer, collector, pipeline and queue, and returns every register
to its reset value. The contents of the register file are unknown after reset.
The execution neighbours (SIMD pipelines, SFU, LSU) and the fetch side must be
reset with the block, because a result that was dispatched before a reset cannot
be told from a new one.

3. Ports
========

The top-level ports are listed in the following table. Every port is sampled on
the rising edge of ``clk_i``. W is the number of warps.

=====================  =====  ================  ==========================================
Port                   Dir    Width / type      Description
=====================  =====  ================  ==========================================
clk_i                  in     1                 Clock
rst_ni                 in     1                 Asynchronous reset, active low
dec_valid_i            in     2                 Decode slot valid, one bit per slot
dec_slot_i             in     2 x decode        Decode slots (Section 4.1)
dec_ready_o            out    2                 Decode slot taken
dec_space_o            out    W                 Warp accepts slots and has room (registered)
dec_credit_o           out    W                 One credit returned (registered)
launch_valid_i         in     1                 Warp launch
launch_warp_i          in     warp              Warp to launch
launch_gen_i           in     2                 Launch generation of the new program
bar_release_i          in     W                 Barrier release, one bit per warp
bar_arrive_o           out    W                 Warp waits at a barrier (registered level)
warp_done_o            out    W                 Warp has ended and is free (registered pulse)
simd0_valid_o          out    1                 SIMD pipeline 0 dispatch valid
simd0_o                out    dispatch          SIMD pipeline 0 payload (Section 6)
simd0_ready_i          in     1                 SIMD pipeline 0 ready
simd1_valid_o          out    1                 SIMD pipeline 1 dispatch valid
simd1_o                out    dispatch          SIMD pipeline 1 payload
simd1_ready_i          in     1                 SIMD pipeline 1 ready
sfu_valid_o            out    1                 SFU dispatch valid
sfu_o                  out    dispatch          SFU payload
sfu_ready_i            in     1                 SFU ready
lsu_valid_o            out    1                 LSU dispatch valid
lsu_o                  out    dispatch          LSU payload
lsu_ready_i            in     1                 LSU ready
wb_valid_i             in     3                 Writeback valid, one bit per port
wb_i                   in     3 x writeback     Writeback results (Section 7)
wb_ready_o             out    3                 Writeback taken
psel_i                 in     1                 APB select
penable_i              in     1                 APB enable
pwrite_i               in     1                 APB write
paddr_i                in     32                APB address
pwdata_i               in     32                APB write data
pstrb_i                in     4                 APB write strobes
pprot_i                in     3                 APB protection (ignored)
prdata_o               out    32                APB read data
pready_o               out    1                 APB ready
pslverr_o              out    1                 APB error
irq_o                  out    1                 Error interrupt, level
=====================  =====  ================  ==========================================

Every valid/ready pair follows the usual rule. A transfer takes place in a cycle
in which both are high. A valid output of the block never depends on the
matching ready input, and once raised it is held, with its payload unchanged,
until the transfer. The block's ready outputs may depend on its valid inputs.

4. Instruction Intake
=====================

4.1 Decode Slots
----------------

The decode port carries up to two instructions per cycle. The fields of a slot
(``ttc_decode_t``) are listed in the following table.

=========  =====  ================================================================
Field      Width  Meaning
=========  =====  ================================================================
gen        2      Launch generation of the program the instruction belongs to
warp       5      Warp
op         7      Opcode (Section 5)
rm         1      Rounding mode: 0 round to nearest even, 1 round toward zero
dst        6      Destination register
src        3 x 6  Source registers, operand 0 to 2
imm_valid  1      The last source operand is the immediate
imm        32     Immediate
mask       32     Active mask, bit i for lane i
hint       1      Compiler uniform hint (Section 8.2)
=========  =====  ================================================================

When both slots name the same warp, slot 0 holds the older instruction.

4.2 Credits
-----------

Each warp has an instruction buffer of two entries. The fetch side keeps a
credit count per warp. It sets the count to two in the cycle after it launches
the warp, takes one credit for every slot that it presents for that warp, and
gets one credit back for every cycle in which ``dec_credit_o[w]`` is high. A
credit returns in the cycle after the instruction that held the entry issues.
The fetch side must present a slot only when it holds a credit for its warp.
Because of this rule a valid slot of an active warp never waits, and a warp that
waits at a barrier never blocks the slots of another warp. Entries that are
removed by an EXIT (Section 4.4) return no credit, and the fetch side starts
again with two credits at the next launch of the warp.

A slot that is dropped because its gen differs from the current generation of
an active or waiting warp also returns its credit, unless an EXIT of that warp
issues in the same cycle. The block owes such credits and pays them one per
cycle, in the cycle after a cycle in which no instruction of the warp issues
and a credit is owed, counting the drops of that cycle. A slot dropped in
cycle t with nothing else pending for the warp therefore returns its credit in
t+1. ``dec_credit_o[w]`` carries one credit per cycle, so an issue in the same
cycle delays an owed credit by one cycle. Credits still owed when an EXIT of
the warp issues are not paid.

``dec_space_o[w]`` is a registered copy of "warp w accepts slots and has a free
entry". It is advisory and carries no guarantee beyond the credit rule.

4.3 Slot Outcomes
-----------------

The outcome of a slot for warp w is given in the following table, in order of
precedence. A dropped slot is taken (``dec_ready_o`` high) and changes nothing
else, apart from the credit that a stale slot returns.

========================================================  ==============================
Condition in the cycle of the slot                        Outcome
========================================================  ==============================
Warp w has never been launched since reset                Dropped, error ERR_DECODE
Warp w is free or draining                                Dropped silently
Warp w active or waiting, gen differs from the warp's     Dropped silently, its credit
current generation                                        returns (Section 4.2)
EXIT of warp w issues in the same cycle                   Dropped silently
Warp w active or waiting, gen matches, entry free         Accepted
Otherwise                                                 Not taken (ready low)
========================================================  ==============================

Slot 1 is never accepted ahead of slot 0 for the same warp. When slot 0 is not
taken, slot 1 of the same warp is not accepted either. A slot 1 that is dropped
by the table above is taken in any case, because dropping it cannot reorder the
warp's instructions. The entry check for slot 1 counts an entry taken by slot 0
in the same cycle.

Decoding ahead of an EXIT is normal. The launch generation lets the block drop
every slot of a program that has ended, whether its warp is still draining, is
free, or has been launched again with a new program. The fetch side must give
each launch of a warp a generation different from the previous three launches
of that warp (a 2-bit counter per warp is enough when no slot stays in the fetch
pipeline across three launches).

4.4 Warp States
---------------

Each warp is free, active, waiting at a barrier, or draining. The transitions
and their timing are given in the following table. t is the cycle of the event.

==============================================  ==========================================================
Event in cycle t                                Effect
==============================================  ==========================================================
Launch of a free warp                           Active from t+1, generation stored, U bits of the warp
                                                cleared, youngest in the age order. Slots accepted from t+1
Launch of a warp that is not free               Ignored, error ERR_LAUNCH
BAR issues                                      Waiting from t+1
Warp waiting, no undispatched memory            ``bar_arrive_o[w]`` high from t+1 until the cycle after
instruction of the warp in the block            the release
``bar_release_i[w]`` for a waiting warp         Active from t+1, ``bar_arrive_o[w]`` low from t+1
``bar_release_i[w]`` for a warp not waiting     Ignored for that warp, error ERR_RELEASE
EXIT issues                                     Younger buffer entries of the warp and a slot of the warp
                                                taken in t are removed. Draining from t+1
Draining warp with no buffer entry, no          Free from t+1, ``warp_done_o[w]`` high in t+1 for one
instruction in a collector, no pending write    cycle. A launch in t+1 is accepted
and no pending read
==============================================  ==========================================================

``bar_arrive_o`` is raised only once the warp has no memory instruction that has
issued but not yet been handed to the LSU port, so that memory work before a
barrier reaches the LSU before any work after it. BAR does not wait for the
warp's ALU, SFU or scalar work. The barrier unit may release a warp in the first
cycle in which its ``bar_arrive_o`` bit is high. A release of a waiting warp
whose arrive bit is still low is accepted, but it gives up the memory ordering
above.

5. Instruction Set
==================

5.1 Encoding
------------

The opcode classes are listed in the following table. Every encoding that is
not listed in Section 5.2 is reserved.

===========  ===========  =========================================
Opcodes      Class        Executed by
===========  ===========  =========================================
0x00-0x0f    Control      The block, at issue
0x10-0x1f    INT32 ALU    Scalar pipeline or SIMD pipeline
0x20-0x3f    FP32 ALU     Scalar pipeline or SIMD pipeline
0x40-0x4f    Vector ALU   SIMD pipeline
0x50-0x5f    SFU          SFU
0x60-0x6f    Memory       LSU
===========  ===========  =========================================

5.2 Operations
--------------

The operations are listed in the following table. a, b and c are operands 0, 1
and 2. "Sources" is the number of operands. When ``imm_valid`` is set, the
immediate replaces the last operand and the register named in that source field
is not read. Instructions with no destination ignore ``dst``. Operations with no
source (LANE and the control instructions) ignore ``imm_valid`` and ``imm``.

======  ===========  =======  ===  ================================================
Code    Name         Sources  Dst  Result
======  ===========  =======  ===  ================================================
0x00    NOP          0        no   Nothing
0x01    BAR          0        no   Waits for barrier release (Section 4.4)
0x02    EXIT         0        no   Ends the warp
0x10    IADD         2        yes  a + b
0x11    ISUB         2        yes  a - b
0x12    IMUL         2        yes  Low 32 bits of a * b
0x13    IMAD         3        yes  Low 32 bits of a * b + c
0x14    IMIN         2        yes  Signed minimum
0x15    IMAX         2        yes  Signed maximum
0x16    UMIN         2        yes  Unsigned minimum
0x17    UMAX         2        yes  Unsigned maximum
0x18    ICMP_EQ      2        yes  1 if a = b, else 0
0x19    ICMP_NE      2        yes  1 if a != b
0x1a    ICMP_LT      2        yes  1 if a < b, signed
0x1b    ICMP_LE      2        yes  1 if a <= b, signed
0x1c    ICMP_ULT     2        yes  1 if a < b, unsigned
0x1d    ICMP_ULE     2        yes  1 if a <= b, unsigned
0x20    FADD         2        yes  a + b
0x21    FSUB         2        yes  a - b
0x22    FMUL         2        yes  a * b
0x23    FFMA         3        yes  a * b + c with one rounding
0x24    FMIN         2        yes  minimumNumber(a, b)
0x25    FMAX         2        yes  maximumNumber(a, b)
0x26    F2I          1        yes  a to signed INT32
0x27    F2U          1        yes  a to unsigned INT32
0x28    I2F          1        yes  Signed INT32 a to binary32
0x29    U2F          1        yes  Unsigned INT32 a to binary32
0x30    FCMP_EQ      2        yes  1 if a = b (ordered)
0x31    FCMP_LT      2        yes  1 if a < b (ordered)
0x32    FCMP_LE      2        yes  1 if a <= b (ordered)
0x33    FCMP_NE      2        yes  1 if a or b is NaN or a != b
0x34    FCMP_UNO     2        yes  1 if a or b is NaN
0x35    FCMP_ULT     2        yes  1 if a or b is NaN or a < b
0x36    FCMP_ULE     2        yes  1 if a or b is NaN or a <= b
0x40    AND          2        yes  a & b
0x41    OR           2        yes  a | b
0x42    XOR          2        yes  a ^ b
0x43    SHL          2        yes  a << b[4:0]
0x44    SHR          2        yes  a >> b[4:0], logical
0x45    SRA          2        yes  a >> b[4:0], arithmetic
0x46    LANE         0        yes  Lane index
0x47    MOV          1        yes  a
0x50    RCP          1        yes  SFU function
0x51    RSQ          1        yes  SFU function
0x52    SIN          1        yes  SFU function
0x53    COS          1        yes  SFU function
0x54    EX2          1        yes  SFU function
0x55    LG2          1        yes  SFU function
0x60    LD           2        yes  mem[a + b]
0x61    ST           3        no   mem[a + b] = c
0x62    ATOM_ADD     3        yes  Old mem[a + b], then mem[a + b] += c
======  ===========  =======  ===  ================================================

Opcodes 0x10 to 0x36 form the scalar set. The SFU and memory operations are
carried out by the neighbours. The block only reads their operands and writes
their results. The testbench models of the neighbours define them (word
addresses, lanes of one memory instruction carried out in ascending lane order).

5.3 Arithmetic Rules
--------------------

Integer operations wrap modulo 2^32. Every binary32 operation that rounds uses
the instruction's rounding mode, round to nearest even or round toward zero.
Results are those of Berkeley SoftFloat as built in softfloatpy, bit for bit,
NaN results included. The rules that SoftFloat leaves open, or that the block
adds, are as follows.

- Every NaN result is the canonical NaN 0x7fc00000. NaN payloads of the
  operands are not propagated, which is how softfloatpy's SoftFloat is built.
- FMIN and FMAX are IEEE 754-2019 minimumNumber and maximumNumber, with -0
  below +0. When exactly one operand is a NaN (quiet or signalling), the result
  is the other operand. When both are NaN, the result is the canonical NaN.
- F2I and F2U round with the instruction's rounding mode. A NaN or an
  out-of-range value converts to the value that softfloatpy's f32_to_i32 and
  f32_to_ui32 give (Section 5.4).
- Compares give 1 or 0 and never a NaN.
- In flush mode (MODE.FTZ), a subnormal operand reads as a zero of the same
  sign in every FP operation, compare and conversion, and a result that IEEE
  rounding leaves subnormal is written as a zero of the same sign. A result that
  rounds up to the smallest normal stays normal.

These rules hold for the scalar pipelines. A SIMD pipeline that executes the
scalar set must give the same bits, so that an instruction gives the same
result on either path.

5.4 Conversion Limits
---------------------

The conversion results for NaN and out-of-range operands are given in the
following table.

==========  =============  =============  =============
Operation   NaN            Above range    Below range
==========  =============  =============  =============
F2I         0x7fffffff     0x7fffffff     0x80000000
F2U         0xffffffff     0xffffffff     0x00000000
==========  =============  =============  =============

6. Issue and Dispatch
=====================

6.1 Issue
---------

Per warp, instructions issue in program order. In each cycle the block issues
at most one instruction on its vector slot and one on its scalar slot, from two
different warps. Which warp issues is free within the rules of this section.

An instruction retires at issue when it is a control instruction, a reserved
opcode, or an ALU, SFU or memory instruction with an all-zero active mask. Such
an instruction issues on the vector slot, takes no collector, reads no register,
is not dispatched, writes nothing and changes no scoreboard state. A reserved
opcode also sets ERR_STATUS bit ERR_OPCODE. Control instructions ignore the
active mask.

Every other instruction issues once its warp is active, no source has a pending
write (RAW), its destination has no pending write (WAW) and no pending read
(WAR), and a collector of the needed kind is free. An instruction counts as
reading a register from its issue until its operands are captured, and as
writing its destination from its issue until the last subarray write of its
result.

Because of these rules no source is read before an older write to it lands, no
write lands before every older instruction has read that register, and writes
to one register land in program order.

6.2 Scalarization
-----------------

An instruction is scalar-eligible when its opcode is in the scalar set, its mask
is not zero, the scalarization mode (MODE.SCAL) is not off, and either its hint
is set, or the mode is hint-plus-U and every register source has its U bit set.
An immediate counts as uniform.

The hint is the compiler's promise that every register source of the
instruction holds one value in all active lanes. It says nothing about the
result. A scalar pipeline reads each source from one active lane, and the lane
may differ between sources. The result of a hinted instruction whose sources are
not uniform is therefore undefined, and the reference model treats it as a test
error.

A scalar-eligible instruction issues on the scalar slot when a scalar collector
is free. When none is free and overflow is allowed (MODE.OVF), it may issue on
the vector slot instead and runs on a SIMD pipeline as an ordinary vector
instruction (an overflow issue). When overflow is forbidden it waits. Which path
an instruction takes is therefore fixed by the mode when overflow is forbidden,
and depends on timing when overflow is allowed.

6.3 Dispatch Payload
--------------------

The fields of a dispatch payload (``ttc_dispatch_t``) are listed in the
following table.

=========  ===========  ==========================================================
Field      Width        Meaning
=========  ===========  ==========================================================
warp       5            Warp
op         7            Opcode
rm         1            Rounding mode of the instruction
ftz        1            MODE.FTZ when the instruction was dispatched
dst        6            Destination register
mask       32           Active mask
operand    3 x 32 x 32  Operand 0 to 2, lane by lane
=========  ===========  ==========================================================

For every active lane, operand k holds the value of the source register in that
lane as of the instruction's place in program order, or the immediate. Operand
lanes of inactive lanes and operands beyond the instruction's source count are
unspecified.

6.4 Dispatch Rules
------------------

Vector ALU work and overflow issues of the scalar set go to SIMD port 0 or 1.
Either port may carry any SIMD instruction. A SIMD instruction is offered on one
port only, and stays on that port until it is taken. SFU work goes to the SFU
port and memory work to the LSU port.

Each warp's memory instructions are handed to the LSU port in program order.
Across warps, and on the other ports, the dispatch order is free. A memory
instruction that issued before a BAR of its warp is handed to the LSU before the
warp's ``bar_arrive_o`` bit rises.

At most three vector collectors hold SFU work and at most three hold memory
work, so a stalled SFU or LSU never blocks SIMD work.

Every instruction that issues and does not retire at issue is dispatched exactly
once, on a dispatch port or to a scalar pipeline. An instruction on a scalar
pipeline is not seen at any port. Its result is written inside the block.

7. Writeback
============

A neighbour returns the result of every dispatched instruction that has a
destination exactly once, on any of the three writeback ports, in any order.
The fields of a result (``ttc_wb_t``) are warp, dst, mask (the dispatched
mask) and data (32 lanes of 32 bits). Data of inactive lanes is ignored. A
writeback port is ready while its queue has room, so ``wb_ready_o`` may stay
low for some cycles after a burst.

A result is written to active lanes only. A result for a register that has no
pending write is dropped, with error ERR_WB, and changes no register and no
tag. Stores have no result.

8. Register File and Uniform Tags
=================================

8.1 Organization
----------------

The register file holds 32 warps x 64 registers x 32 lanes x 32 bits in 16
single-port subarrays of 512 rows x 256 bits, four banks of four quads. Quad q
holds lanes 8q to 8q+7 of a register. Register r of warp w lives in bank
(r + w) mod 4 at row {w, r[5:2]}. An activation is one access of one subarray in
one cycle.

8.2 Uniform Tags
----------------

Each register of each warp has a U bit. Reset and launch clear the warp's U bits.
While U is set, every lane of quad 0 holds the register's value and every read
returns that value in every lane. Quads 1 to 3 may then hold stale data. While U
is clear, every quad is current.

Detection is enabled when MODE.SCAL is hint-plus-U or MODE.COMP is set. A result
is uniform when its mask is all ones and all 32 lanes hold one value. A result
from a scalar pipeline with a full mask is uniform by construction.

The write rules are given in the following table.

=======================================  =====  =========================================  =====
Result                                   Old U  Subarrays written                          New U
=======================================  =====  =========================================  =====
Uniform, detection on, MODE.COMP set     any    Quad 0, every lane                         1
Uniform, detection on, MODE.COMP clear   any    Every quad                                 1
Full mask, otherwise                     any    Every quad                                 0
Partial mask                             0      Quads with an active lane, active lanes    0
Partial mask                             1      Expansion: read quad 0, then every quad,   0
                                                every lane (inactive lanes take the old
                                                uniform value)
=======================================  =====  =========================================  =====

Reads follow the U bit that the source has at issue, whatever the mode. A vector
source with U set reads quad 0 alone and broadcasts it. A vector source with U
clear reads every quad that holds an active lane. A scalar source reads one
quad. Immediates are not read. Each register source is read separately, even
when two sources name one register. Because reads of a U register always use
quad 0 and partial writes to it always expand, a change of mode never exposes a
stale quad.

8.3 Activation Counts
---------------------

The activation counters (Section 9.3) count as follows, per instruction.

==========================================  ==========================================
Access                                      Activations
==========================================  ==========================================
Vector source, U set                        1 read
Vector source, U clear                      1 read per quad with an active lane
Scalar source                               1 read
Immediate, retire-at-issue instruction      0
Uniform result written to quad 0 only       1 write
Result written to every quad                4 writes
Partial-mask result, U clear                1 write per quad with an active lane
Partial-mask result, U set                  1 expansion read and 4 writes
Dropped result, store                       0
==========================================  ==========================================

Overflow issues count as vector instructions. With overflow forbidden, every
count in this table follows from the program, the masks, the register values
and the mode.

9. Configuration Registers
==========================

9.1 APB Port
------------

The APB4 port has zero wait states. An access takes effect in its access phase
(``psel_i`` and ``penable_i`` high). The block decodes ``paddr_i[11:0]`` and
ignores the bits above. ``pprot_i`` is ignored. ``pslverr_o`` is raised, and the
access changes nothing, for an unmapped or misaligned address, a write to a
read-only register, a write whose strobes are not all set, a write to MODE while
STATUS.IDLE is low, and a write of the reserved value 3 to MODE.SCAL. Reads of
mapped registers never fail.

9.2 Register Map
----------------

The registers are listed in the following table. Bits outside the listed fields
are reserved. They read as zero and ignore writes.

======  ===========  ======  ===========  ===================================================
Offset  Name         Access  Reset        Fields
======  ===========  ======  ===========  ===================================================
0x000   ID           RO      0x54544301   Block identifier
0x004   MODE         RW      0x00000000   [1:0] SCAL, [2] OVF, [3] COMP, [4] FTZ
0x008   STATUS       RO      0x00000001   [0] IDLE
0x00c   ERR_STATUS   RW1C    0x00000000   [4:0] one sticky bit per error (Section 10)
0x010   ERR_ENABLE   RW      0x00000000   [4:0] interrupt enable per error
0x014   CNT_CTRL     RW      0x00000001   [0] ENABLE, [1] CLEAR (write 1, reads 0)
0x100   CNT_n_LO     RO      0            Counter n, bits 31:0, at 0x100 + 8n
0x104   CNT_n_HI     RO      0            Counter n, bits 63:32, at 0x104 + 8n
======  ===========  ======  ===========  ===================================================

MODE.SCAL is 0 for scalarization off, 1 for hint only and 2 for hint plus U
tags. MODE.OVF allows overflow of scalar work to the SIMD pipelines. MODE.COMP
turns uniform compression on. MODE.FTZ flushes binary32 subnormals. A mode
written in cycle t applies to every instruction that issues after t. STATUS.IDLE
is high when no buffer entry, collector, pipeline stage, writeback queue entry,
pending write or pending read remains. A read in cycle t shows the state at the
start of cycle t. A slot or result taken in cycle t is not yet counted, and an
entry that leaves in cycle t still is.

9.3 Counters
------------

The counters are 64 bits wide and are listed in the following table. Each
instruction that issues is counted in exactly one of the first five.

===  ==============  ===================================================================
n    Name            Counts
===  ==============  ===================================================================
0    ISSUE_VEC       Other issues on the vector slot that are not overflow issues
1    ISSUE_SCA       Issues on the scalar slot
2    ISSUE_OVF       Overflow issues
3    ISSUE_ZERO      ALU, SFU and memory instructions with an all-zero mask
4    ISSUE_CTRL      Control instructions and reserved opcodes
5    ACT_RD          Subarray reads for collectors
6    ACT_WR          Subarray writes
7    ACT_EXP         Expansion reads
8    STALL_VCU       Cycles in which the vector slot issued nothing while a ready
                     instruction lacked only a vector collector of its kind
9    STALL_SCU       Cycles in which the scalar slot issued nothing while a
                     scalar-eligible instruction lacked only a scalar collector
10   RETIRED         Retired instructions: at issue for retire-at-issue instructions,
                     at the LSU handshake for stores, at the last subarray write of the
                     result for every other instruction
===  ==============  ===================================================================

The counters count while CNT_CTRL.ENABLE is set, from the cycle after the
write that sets it. Events are registered before they are added, so a read in
cycle t returns the count of the events up to cycle t-2. Writing 1 to
CNT_CTRL.CLEAR clears every counter and every latched high half, and the events
of the write's own cycle and of the cycle before it are lost. Reading a
counter's low half latches its high half, and a read of the high half returns
the latched value.

10. Errors and Interrupt
========================

The error cases are listed in the following table. Each sets its bit in
ERR_STATUS. ``irq_o`` is high while any bit of ERR_STATUS is set whose
ERR_ENABLE bit is set, from the cycle after the bit is set. A bit set in the
same cycle as a write of 1 to clear it stays set.

===  ===========  ========================================================  ========================
Bit  Name         Event                                                     Outcome
===  ===========  ========================================================  ========================
0    ERR_DECODE   Decode slot for a warp never launched since reset         Slot dropped
1    ERR_LAUNCH   Launch of a warp that is not free                         Launch ignored
2    ERR_RELEASE  Barrier release of a warp that is not waiting             Ignored for that warp
3    ERR_OPCODE   Reserved opcode issues                                    Retires with no effect
4    ERR_WB       Writeback to a register with no pending write             Result dropped
===  ===========  ========================================================  ========================

11. Timing
==========

The latencies with no contention are listed in the following table. They are
exact in an otherwise idle block for an instruction whose register sources lie
in different banks. Bank conflicts, busy collectors and port backpressure add to
them, and the order in which they resolve is free within the bounds below.

=============================================================  ======================
Path                                                           Cycles
=============================================================  ======================
Launch to first slot accepted                                  1
Issue to ``dec_credit_o`` pulse of the freed entry             1
Stale slot dropped to its ``dec_credit_o`` pulse, no issue     1
Issue to dispatch valid, register sources                      3
Issue to dispatch valid, no register source                    2
Issue to scalar pipeline request, register sources             3
Issue to scalar pipeline request, no register source           2
Scalar pipeline request to result                              4
Last subarray write of a result to pending write cleared       2
=============================================================  ======================

Grants are bounded. A register file read request is refused for at most 48
cycles before it is granted in full, and a write or expansion read for at most
44 cycles. The read bound is the read promotion limit (8) plus the number of
read requesters (36) plus one write that may win after every 8 promoted reads.
The write bound is the number of write sources (5) times the write limit plus
one (9), less one. Both bounds hold at both configurations and are proved on
the arbiter at the small configuration. With the neighbours ready, every
instruction is therefore dispatched within a bounded number of cycles after its
issue.

The writeback unit returns a scalar pipeline credit at the latest in the 90th
consecutive cycle in which that pipeline has none. A credit returns in the
cycle after a result leaves the pipeline's queue, and a result leaves in the
cycle in which the previous result of that pipeline is granted its last
write, or at once if that one is done. While the pipeline has no credit the
queue holds a result, because the pipeline, its request and a returning
credit account for at most 6 of the 8 credits. A partial-mask result to a U
register keeps the next result waiting longest. Taken in cycle 0, its
expansion read is granted by cycle 45, the merge follows in cycle 46, and its
write is granted by cycle 91, when the next result leaves the queue. The
credit returned in cycle 1 is spent in cycle 2 at the earliest, so the
pipeline has none from cycle 3 to cycle 92, in which the next credit returns. The delay holds at both configurations and
is proved and reached on the writeback unit at the small configuration by
``make formal-credit``.

Dispatch is bounded in turn. While every dispatch port is ready, every
instruction that does not retire at issue is dispatched at most 414 cycles
after its issue, and a vector instruction at most 72 cycles after it. Every
source read is captured by cycle 50 (the request in cycle 1, at most 48
refused cycles, the grant and the capture). A vector collector then waits at most 18 cycles for its release,
because every cycle of waiting lowers a count that starts at no more than 18
(two for each of the other 7 vector collectors ahead of it in the release round
robin, and one for each of the 4 scalar collectors that still owe a release,
which go first), and it is ready one cycle later. The SIMD ports take the two
oldest ready collectors each cycle, so at most 3 more cycles pass, and the SFU
and LSU ports take at most 2 older collectors of the 3 that each may hold. A
scalar collector may go to a pipeline from cycle 50 and goes within 91 cycles
(the credit delay plus one) for each of the 3 older scalar collectors and for
itself, so by cycle 413, and its request reaches the pipeline in the next cycle.
The bound is proved at the small configuration by ``make formal-dispatch``,
which takes the credit delay as ``make formal-credit`` proves it.

The peak issue rate is one vector and one scalar instruction in every cycle. It
is reached on the stream of the peak-rate test below, with the neighbours always
ready, results returned within three cycles and a slot presented whenever the
fetch side holds a credit. The peak-rate test (``make test-top-peak-rate``) runs
32 warps in hint-plus-U mode with compression and overflow forbidden. Each warp
sets up its four sources in registers 1 to 4, one in each bank, so that warps
at one point of the stream read different banks, and waits at a barrier. After
it, half of the warps issue vector instructions that read the sources, which
are not uniform, with their active lanes in quads 1 to 3. The other half issue
scalar-eligible instructions that read one U-tagged source, with an immediate
as any second operand. Every instruction writes the next of registers 8 to 31
and reads no result of the stream. The cycles up to the barrier release of the
last warp, and 32 cycles after it, are fill and are excluded. Each of the next
1,024 cycles must hold one issue on each slot. The scalar-rate test
(``make test-top-scalar-rate``) requires the same of the scalar slot when every
warp runs the scalar part of the stream, with overflow forbidden and allowed.
The rate falls when the warps read one bank in step, because their reads then
wait for the same subarrays. Quad 0 carries every U read and compressed write,
so vector instructions with active lanes in quad 0 would need all four quad-0
subarrays in every cycle, and such a stream cannot run at the peak either.

12. Contention Outcomes
=======================

The outcomes where requests meet on one resource in one cycle are listed in the
following table.

========================================================  ===========================================
Case                                                      Outcome
========================================================  ===========================================
Both decode slots name one warp                           Slot 0 is older; slot 1 follows the rules of
                                                          Section 4.3
Launch of warp w and a slot for w                         The slot sees the state before the launch
Launch of warp w in the cycle ``warp_done_o[w]`` is high  Accepted
Barrier release of warp w in the cycle its BAR issues     Ignored, ERR_RELEASE
EXIT of warp w and a slot for w                           Slot dropped silently, no credit returns
Issue of warp w and a stale slot for w                    The issue's credit first, the slot's in
                                                          the next cycle without an issue
Two ready instructions, one slot                          Order free (greedy, then oldest launch)
Scalar-eligible instruction, scalar collector busy        Waits, or overflows when MODE.OVF is set
Two collectors ready for the SIMD ports                   Each goes to one port, order free
Memory instructions of one warp                           LSU order is program order
Memory instructions of two warps                          Order free
Results on several writeback ports                        Order free, each written once
Reads and writes on one subarray                          Writes and expansion reads first, order
                                                          free, within the grant bounds
Two results for one register                              Cannot occur (WAW); a result without a
                                                          pending write is dropped with ERR_WB
MODE write and a slot accepted in one cycle               Write succeeds if IDLE was high; the new
                                                          mode applies to that instruction
Counter read and counter event in one cycle               Read returns the count up to two cycles
                                                          before the read
Counter clear and event in one cycle                      Clear wins, for the cycle before too
Error event and ERR_STATUS clear in one cycle             Bit stays set
========================================================  ===========================================
