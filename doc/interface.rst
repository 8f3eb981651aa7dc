===============================
fdsp_cluster interface and ISA
===============================

``fdsp_cluster`` is the execute cluster of the Francolin-DSP core. It fetches
256-bit fetch packets from the L1 program memory, expands them into execute
packets of up to eight instructions and issues one execute packet per
unstalled cycle to eight functional units, four on each side (.L1 .S1 .M1 .D1
on side A, .L2 .S2 .M2 .D2 on side B). Each side has its own file of 32
registers of 32 bits (A0 to A31, B0 to B31) and its own 64-bit data port. The
pipeline is exposed: results land at fixed latencies and the hardware never
interlocks on data.

This document is what you need to program the cluster and to verify it at its
ports.

.. contents::
   :local:
   :depth: 1

Ports
=====

There is one clock, ``clk``, and one synchronous active-low reset, ``rst_n``.
Every input is sampled at the rising edge of ``clk``, and every output is
driven straight from a flop.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - Core clock
   * - ``rst_n``
     - in
     - Synchronous reset, active low
   * - ``boot_addr[31:9]``
     - in
     - Static strap. Reset value of VTB. Fetch starts at ``{boot_addr, 9'b0}``
   * - ``pf_req_valid``
     - out
     - Fetch request valid
   * - ``pf_req_ready``
     - in
     - Fetch request accepted
   * - ``pf_req_addr[31:5]``
     - out
     - Fetch packet address (32-byte aligned)
   * - ``pf_rsp_valid``
     - in
     - Fetch response valid
   * - ``pf_rsp_ready``
     - out
     - Fetch response accepted
   * - ``pf_rsp_data[255:0]``
     - in
     - Fetch packet, word *i* in bits ``[32*i+31:32*i]``
   * - ``da_req``, ``db_req``
     - out
     - Data request of side A, B
   * - ``da_gnt``, ``db_gnt``
     - in
     - Data grant
   * - ``da_we``, ``db_we``
     - out
     - Store (1) or load (0)
   * - ``da_addr[31:3]``, ``db_addr[31:3]``
     - out
     - Doubleword address
   * - ``da_be[7:0]``, ``db_be[7:0]``
     - out
     - Byte enables, bit *i* for byte *i* of the doubleword
   * - ``da_wdata[63:0]``, ``db_wdata[63:0]``
     - out
     - Store data, byte *i* in bits ``[8*i+7:8*i]``
   * - ``da_rvalid``, ``db_rvalid``
     - in
     - Load data valid
   * - ``da_rdata[63:0]``, ``db_rdata[63:0]``
     - in
     - Load data, the whole doubleword
   * - ``l1d_stall``
     - in
     - Global stall from the data memory
   * - ``irq[11:0]``
     - in
     - Maskable interrupts INT4 (``irq[0]``) to INT15 (``irq[11]``)
   * - ``nmi``
     - in
     - Non-maskable interrupt

Program fetch
-------------

Both fetch channels use valid/ready. A request transfers in a cycle in which
``pf_req_valid`` and ``pf_req_ready`` are both high. Once raised,
``pf_req_valid`` stays high with a stable address until the transfer. The
memory returns one response per request, in request order, one or more
cycles after the request transfers, and holds ``pf_rsp_valid`` and
``pf_rsp_data`` stable until ``pf_rsp_ready``. The cluster accepts responses
of requests that it no longer needs and drops them. Each request holds one
entry of the eight-entry fetch buffer until its response, so at most eight
requests are outstanding.

Data ports
----------

A data request transfers in a cycle in which ``dX_req`` and ``dX_gnt`` are
both high. Requests are always aligned doublewords with byte enables. Once
raised, ``dX_req`` stays high until the grant, and ``dX_we``, ``dX_addr``,
``dX_be`` and ``dX_wdata`` stay stable with it. A load returns its doubleword
with ``dX_rvalid`` one or more cycles after its grant, in request order per
port. The cluster accepts load data in every cycle, stalled or not. A store
has no response.

``dX_gnt`` and ``l1d_stall`` must be driven from flops in the memory and must
not depend on the same cycle's request, because they feed the stall. The
cluster's timing constraints give them an input delay of 25% of the clock
period, and every other input and every output 30%.

Accesses take effect in the memory in the order of their grant cycles, across
both ports. Only the order of an A and a B transfer granted in the same cycle
is free. A memory that queues a granted access behind a bank conflict must
still make it take effect before any access granted in a later cycle on
either port.

While ``l1d_stall`` is high the cluster is in a stall cycle (see Pipeline). A
grant in a stall cycle still transfers the request.

Interrupts and reset
--------------------

``irq`` and ``nmi`` are synchronous to ``clk``. A rising edge (low in one
cycle, high in the next) sets the line's flag in IFR. While ``rst_n`` is low
each edge detector loads the line's level, so a line held high through reset
raises no interrupt, and an edge in the first cycle after reset does.

Because the outputs come from flops, the cluster drives no fetch or data
request and accepts no fetch response (``pf_rsp_ready`` is low) from the first
rising edge with ``rst_n`` low. At the first rising edge with ``rst_n`` high
again there is still no request and ``pf_rsp_ready`` is still low. The first
fetch request and ``pf_rsp_ready`` rise after that edge. The memories share
``rst_n``, and a transfer at a rising edge where ``rst_n`` is low counts on
neither side: a fetch request, a fetch response, a data grant or load data
seen at such an edge is dropped by the cluster and must be dropped by the
memory too, even where the other side's valid and ready were both high. Reset
clears both register files, the fetch buffer, every pipeline stage, the branch
queue and the return queues, and loads the control registers with the reset
values given under Control registers. After reset the cluster fetches from
``{boot_addr, 9'b0}``, the reset vector. The memories must drop requests that
are still outstanding when reset is asserted, because the cluster's counters
restart from zero.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - PG, PR
     - Fetch request and response, fetch buffer
   * - PX
     - Header decode and compact expansion
   * - DP
     - Execute packet extraction, unit routing, packet checks
   * - DC
     - Instruction decode in each unit slot, register read
   * - E1
     - Predicates, integer .L/.S/.D results, address generation; the packet issues
   * - E2
     - Data request on the port
   * - E3, E4
     - Multiply and floating point stages
   * - E5
     - Load alignment and extension

Every cycle is either an issue cycle, in which the whole cluster from DP on
advances, or a stall cycle, in which every pipeline register, register write,
memory request, branch counter and control register holds its value. The
fetch side keeps running during stall cycles, load data is accepted, and
interrupt edges still set their flags in IFR. A cycle is a stall cycle when
any of these holds:

* ``l1d_stall`` is high.
* A data request of the packet in E2 is not granted.
* The first transfer of a split access is granted. The second transfer is
  presented in the next cycle.
* A load is in E5 and not all of its data has returned in earlier cycles.
  Data that returns in the cycle the load is in E5 is used one cycle later.
* DP must supply a packet and has none complete.

After reset, and after an interrupt or exception entry, DP supplies no packet
until the first one it builds, so those cycles are empty issue cycles and not
stall cycles.

A packet *issues* in the issue cycle in which it completes E1 without being
annulled. In what follows "cycle *t*" always counts issue cycles only.

Latency
-------

A result of a packet issued in cycle *t* with latency *L* is seen by every
packet issued in cycle *t+L* or later. Packets issued in *t+1* to *t+L-1*
still read the old value. A multi-cycle NOP counts one packet per cycle.

.. list-table::
   :header-rows: 1

   * - Result
     - Latency
   * - .L, .S and .D integer results, .D base update, MVK, MVKH, MVC
     - 1
   * - .M results, floating point
     - 4
   * - Loads
     - 5
   * - Branches (target packet issues in *t+6*)
     - 6

A control register written by MVC in cycle *t* is in effect for the packet
issued in *t+1*.

Instruction format
==================

Instructions are 32 bits. Execute packets are chained by the p-bit: an
instruction whose p-bit is 1 is followed by another instruction of the same
execute packet.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:29
     - creg
     - Predicate register: 0 none, 1 A0, 2 A1, 3 A2, 4 B0, 5 B1, 6 B2, 7 reserved
   * - 28
     - z
     - 1 executes when the predicate register is zero
   * - 27:23
     - dst
     - Destination register (or data register of a load or store)
   * - 22:18
     - src2
     - Second source register (base register of a load or store)
   * - 17:13
     - src1
     - First source register or 5-bit constant
   * - 12
     - x
     - src2 (or store data) is read from the other side's file
   * - 11:4
     - op
     - Opcode
   * - 3:2
     - unit
     - 0 .L, 1 .S, 2 .M, 3 .D
   * - 1
     - s
     - Side: 0 A, 1 B
   * - 0
     - p
     - Parallel bit

A predicate field of creg 0 with z 1, or creg 7, is an undefined encoding.
Because creg 7 is reserved, bits 31:28 of an instruction are never 1110, which
marks a header word. The predicate is read like any operand at the start of
E1. A false predicate annuls the instruction completely: no write, no memory
request, no branch, no flag.

The .S unit has two further formats, chosen by op bits 2:0 (instruction bits
6:4). Every .L and .S register-format opcode therefore has op bits 2:0 below
5.

.. list-table::
   :header-rows: 1

   * - Bits 6:4
     - Format
     - Fields
   * - 5
     - MVKH
     - dst in 27:23, cst16 in 22:7
   * - 6
     - MVK
     - dst in 27:23, cst16 in 22:7
   * - 7
     - B displacement
     - disp21 in 27:7 (halfwords, signed)

Register operands are single registers (32 bits), pairs (64 bits: an even
register and the next, the even one in bits 31:0) or quads (128 bits: four
registers from a multiple of four). A pair or quad operand whose register
number is not aligned is an undefined encoding. The 5-bit constant in src1 is
sign-extended to 32 bits in every instruction that takes one.

Every unit writes only its own side's file. Only src2 of .L, .S and .M and the
store data of .D may use the cross path (x = 1). Setting x on any other
instruction is an undefined encoding.

Fetch packets and compact instructions
======================================

A fetch packet is eight 32-bit words at a 32-byte aligned address. Instruction
addresses are byte addresses at halfword granularity. Word *i* is at the
fetch packet address plus 4 *i*.

When bits 31:28 of word 7 are 1110, word 7 is a header and words 0 to 6 form
the body. Otherwise all eight words are 32-bit instructions.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
     - Meaning
   * - 31:28
     - signature
     - 1110
   * - 27:21
     - layout
     - Bit *i* set: word *i* holds two 16-bit compact instructions
   * - 20:7
     - p-bits
     - Bit 2\ *i* is the p-bit of the low half of word *i*, bit 2\ *i*\ +1 of the high half
   * - 6:4
     - bcreg
     - Predicate register of the compact branch
   * - 3
     - bz
     - z bit of the compact branch
   * - 2
     - hibank
     - Compact register numbers select registers 16 to 31 when set
   * - 1:0
     - reserved
     - Must be 0. Otherwise every compact instruction of the packet is an undefined encoding

A header whose layout field is 0 marks no compact word, and it is an
undefined encoding. The fetch packet then gives eight slots, each an undefined
encoding with its p-bit set, at the addresses of words 0 to 7, so an execute
packet that reaches into it raises the undefined-encoding exception, and so
does a branch to any of its words, the header word included.

Slots are taken in address order. A word with its layout bit set gives two
slots, the low half first at address base + 4\ *i*, then the high half at base
+ 4\ *i* + 2, each with its p-bit from the header. Any other body word gives
one slot at base + 4\ *i* with the p-bit in its bit 0. A fetch packet
therefore carries up to 14 instructions.

Compact forms
-------------

Each compact instruction expands to exactly one 32-bit instruction, which then
behaves as described in the instruction set. Bits 15:12 select the form and
bit 11 is the side. ``ra`` is ``{hibank, c[10:7]}`` and ``rb`` is
``{hibank, c[6:3]}``. Compact forms are unconditional, except the compact
branch, which takes bcreg and bz from the header. Bits not listed are ignored.

.. list-table::
   :header-rows: 1
   :widths: 8 18 30 44

   * - 15:12
     - Form
     - Other fields
     - Expansion
   * - 0
     - ADD
     - c[2] 0 .L, 1 .S
     - ``ADD ra, rb, ra`` (ra = ra + rb)
   * - 1
     - SUB
     - c[2] 0 .L, 1 .S
     - ``SUB ra, rb, ra`` (ra = ra - rb)
   * - 2
     - MV
     - c[2] 0 .L, 1 .S
     - ``MV rb, ra`` (ra = rb)
   * - 3
     - ADDK
     - c[6:2] scst5, c[1] 0 .L, 1 .S
     - ``ADDK ra, scst5, ra``
   * - 4
     - MVK
     - c[6:0] scst7
     - ``MVK .S`` of scst7 sign-extended to 16 bits into ra
   * - 5
     - LDW
     - c[2:0] ucst3
     - ``LDW .D *+rb[ucst3], ra``
   * - 6
     - STW
     - c[2:0] ucst3
     - ``STW .D ra, *+rb[ucst3]``
   * - 7
     - LDDW
     - c[2:0] ucst3
     - ``LDDW .D *+rb[ucst3], ra:ra+1``
   * - 8
     - STDW
     - c[2:0] ucst3
     - ``STDW .D ra:ra+1, *+rb[ucst3]``
   * - 9
     - LDW post-increment
     - c[2:0] ucst3
     - ``LDW .D *rb++[ucst3], ra``
   * - 10
     - STW post-increment
     - c[2:0] ucst3
     - ``STW .D ra, *rb++[ucst3]``
   * - 11
     - DADDK
     - c[6:2] scst5
     - ``DADDK .D ra, scst5, ra``
   * - 12
     - B
     - c[10:0] scst11
     - ``[bcreg, bz] B .S`` with disp21 = scst11
   * - 13
     - NOP
     - c[2:0] n-1, c[11:3] must be 0
     - ``NOP n``
   * - 14, 15
     - reserved
     -
     - undefined encoding

An expansion of a reserved form, or of a NOP whose bits 11:3 are not zero,
gives an undefined encoding. The expanded instruction of a compact LDDW or
STDW with an odd ra is an undefined encoding.

Execute packets
===============

DP takes the slots from the dispatch pointer up to and including the first
slot whose p-bit is 0. This may continue into the following fetch packet. The
execute packet's address is the address of its first slot. After a branch
lands, dispatch begins at the first slot whose address is not below the
target address; a target inside a 32-bit word selects that word. A target at
the header word begins at the next fetch packet.

An execute packet holds at most one instruction per unit and at most one NOP.

NOP n (n from 1 to 8) makes its packet occupy n cycles: the packet issues, and
n-1 empty packets follow. Each counts as one packet for latencies and for
branch delay slots. When a branch target is due during a multi-cycle NOP, the
NOP's remaining cycles are dropped and the target issues.

Illegal packets
---------------

A packet that fails a check is annulled in E1 and changes no state, and the
exception described under Exceptions is taken at it. If a packet has several
causes, EFR records the first of this list.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - EFR bit
     - Cause
     - Case
   * - 0
     - Undefined encoding
     - Any instruction of the packet is undefined (reserved predicate, opcode or format, a nonzero field that must be 0, register alignment, x where not allowed)
   * - 1
     - Unit conflict
     - Two instructions for one unit, two NOPs, or nine chained slots (no p-bit of 0 among eight slots)
   * - 2
     - Cross path
     - Two instructions of one side read the other side's file
   * - 3
     - Write collision
     - Two writes landing in the same cycle on one register, within the packet or against writes already in flight. A write whose predicate is false is no write. The program counter counts as a register, so two taken branches in one packet collide, and so does each control register, so two MVC writes to one control register in one packet collide
   * - 4
     - Return conflict
     - A taken branch issued while B IRP or B NRP is in flight (issued, target not yet issued)

A pair or quad write counts as a write to each of its registers. Writes land
in the cycle given by their latency, so a load to A3 issued in *t* and an ADD
to A3 issued in *t+4* collide, while a load and its own base update never do.

Instruction set
===============

In this section ``src1``, ``src2`` and ``dst`` are the operand values. All
.L and .S instructions run on both .L and .S units unless marked .S. Scalar
instructions use single registers and wrap. For ``K`` forms, src1 is the
sign-extended 5-bit constant.

Scalar .L and .S instructions
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - op
     - Mnemonic
     - Result (dst, 32 bits)
   * - 08, 09
     - ADD, ADDK
     - src2 + src1
   * - 0A, 0B
     - SUB, SUBK
     - src2 - src1
   * - 10, 11
     - AND, ANDK
     - src2 & src1
   * - 12, 13
     - OR, ORK
     - src2 | src1
   * - 14
     - ANDN
     - src2 & ~src1
   * - 18, 19
     - XOR, XORK
     - src2 ^ src1
   * - 20, 21
     - SHL, SHLK
     - src2 shifted left by n, where n is src1 as an unsigned number; 0 when n >= 32
   * - 22, 23
     - SHRA, SHRAK
     - src2 shifted right arithmetically by n; every bit equals bit 31 when n >= 32
   * - 28, 29
     - SHRL, SHRLK
     - src2 shifted right logically by n; 0 when n >= 32
   * - 30, 31
     - CMPEQ, CMPEQK
     - 1 if src2 = src1, else 0
   * - 32, 33
     - CMPGT, CMPGTK
     - 1 if src2 > src1 (signed), else 0
   * - 38, 39
     - CMPGTU, CMPGTUK
     - 1 if src2 > src1 (unsigned), else 0
   * - 3A, 3B
     - CMPLT, CMPLTK
     - 1 if src2 < src1 (signed), else 0
   * - 3C
     - CMPLTU
     - 1 if src2 < src1 (unsigned), else 0
   * - 40, 41
     - MIN, MAX
     - signed minimum, maximum of src2 and src1
   * - 42, 43
     - MINU, MAXU
     - unsigned minimum, maximum
   * - 48
     - MV
     - src2 (the src1 field is ignored)
   * - 50
     - EXTU
     - field of src2, zero-extended (see below)
   * - 51
     - EXT
     - field of src2, sign-extended
   * - 52
     - SET
     - src2 with the field's bits set
   * - 53
     - CLR
     - src2 with the field's bits cleared

The bit-field instructions take the field from src1: the position *p* is
src1 bits 4:0 and the width *w* is src1 bits 9:5 plus one. Let *t* be src2
shifted right logically by *p* and *m* the mask of *w* ones. EXTU gives
*t* & *m*. EXT gives *t* & *m* sign-extended from bit *w*-1. SET gives
src2 | (*m* << *p*) and CLR gives src2 & ~(*m* << *p*), where bits shifted
past bit 31 are lost.

Lane instructions
-----------------

Lane instructions read two pairs and write a pair. Op bits 2:0 give the lane
width: 0 for eight 8-bit lanes, 1 for four 16-bit lanes, 2 for two 32-bit
lanes. Lane *i* of width *w* is bits ``[w*i+w-1 : w*i]``. Other values of op
bits 2:0 are undefined. Shifts take the shift count n from a single register
in src1 (an unsigned 32-bit value) and apply it to every lane.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - op
     - Mnemonic
     - Lane result
   * - 60-62
     - ADDV
     - src2 + src1, lane mode applies
   * - 68-6A
     - SUBV
     - src2 - src1, lane mode applies
   * - 70-72
     - ABSADDV
     - \|src2 + src1\| of the signed lanes, lane mode applies
   * - 78-7A
     - ABSDIFV
     - \|src2 - src1\| of the signed lanes, lane mode applies
   * - 80-82, 88-8A
     - MINV, MAXV
     - signed minimum, maximum
   * - 90-92, 98-9A
     - MINUV, MAXUV
     - unsigned minimum, maximum
   * - A0-A2
     - CMPEQV
     - all ones if src2 = src1, else 0
   * - A8-AA
     - CMPGTV
     - all ones if src2 > src1 (signed), else 0
   * - B0-B2
     - CMPGTUV
     - all ones if src2 > src1 (unsigned), else 0
   * - B8-BA
     - SHLV
     - lane shifted left by n; 0 when n >= lane width
   * - C0-C2
     - SHRAV
     - lane shifted right arithmetically by n; sign fill when n >= lane width
   * - C8-CA
     - SHRLV
     - lane shifted right logically by n; 0 when n >= lane width

The lane mode is LMR bit SAT. ADDV, SUBV, ABSADDV and ABSDIFV first form the
exact result of the signed lanes. In saturating mode (SAT = 1) a result above
2\ :sup:`w-1`-1 gives 2\ :sup:`w-1`-1 and a result below -2\ :sup:`w-1` gives
-2\ :sup:`w-1`, and each such lane sets the sticky flag LMR.SATF. In wrapping
mode (SAT = 0) the result is the low *w* bits, and no flag is set. For
example, ABSADDV with 8-bit lanes of 0x80818200 and 0x7F7FFF7F gives
0x01007F7F in either mode, and of 0x80 and 0x80 gives 0x7F saturating and
0x00 wrapping.

Pack instructions
-----------------

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - op
     - Mnemonic
     - Result (dst pair, 64 bits)
   * - 49
     - MVD
     - src2 (pair move; the src1 field must be 0)
   * - D0
     - PACKL
     - {src2[47:32], src1[47:32], src2[15:0], src1[15:0]}
   * - D1
     - PACKH
     - {src2[63:48], src1[63:48], src2[31:16], src1[31:16]}
   * - D8
     - UNPKLU
     - four 16-bit lanes, lane *i* = byte *i* of src2, zero-extended (bytes 0 to 3)
   * - D9
     - UNPKHU
     - the same for bytes 4 to 7
   * - DA
     - UNPKL
     - as UNPKLU, sign-extended
   * - DB
     - UNPKH
     - as UNPKHU, sign-extended
   * - E0
     - RSPACK
     - four 16-bit lanes from the 32-bit lanes x0 = src1[31:0], x1 = src1[63:32], x2 = src2[31:0], x3 = src2[63:32]: lane *i* = sat16((x\ *i* + 0x8000) >> 16), arithmetic shift of the exact sum
   * - E1
     - SPACK
     - the same lanes without rounding: lane *i* = sat16(x\ *i*)

The unpack instructions and MVD take no src1, and their src1 field must be 0.
RSPACK and SPACK saturate in either lane mode, and every saturated lane sets
LMR.SATF.

.S instructions
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Encoding
     - Mnemonic
     - Effect
   * - format MVK
     - MVK
     - dst = cst16 sign-extended
   * - format MVKH
     - MVKH
     - dst = {cst16, dst[15:0]} (reads dst as an operand)
   * - format B
     - B disp
     - branch to the address of this instruction + 2 * disp21
   * - op F0
     - B reg
     - branch to src2 with bit 0 cleared (x allowed; dst and src1 fields must be 0)
   * - op F1
     - B IRP
     - branch to IRP and restore the IRP return state (dst, src2, src1 and x must be 0)
   * - op F2
     - B NRP
     - branch to NRP and restore the NRP return state (dst, src2, src1 and x must be 0)
   * - op F3
     - MVC to
     - control register number dst = src2 (x allowed; src1 must be 0)
   * - op F4
     - MVC from
     - dst = control register number src2 (src1 and x must be 0)

MVC naming IFR as its destination, or naming an undefined control register,
is an undefined encoding.

Branches
--------

A branch issued in cycle *t* (its predicate true) is followed by five
delay-slot packets, issued in *t+1* to *t+5*, and its target packet issues in
*t+6*. Several branches may be in flight. A branch in a delay slot of another
takes effect after the first target: with B1 issued in *t* and B2 in *t+2*,
the target of B1 issues in *t+6* and the target of B2 in *t+8*. A taken
branch while B IRP or B NRP is in flight is a return conflict.

Loops shorter than six packets have several targets outstanding. The fetch
unit prefetches one branch target at a time, so such loops stall but run
correctly.

.D instructions
---------------

.D arithmetic has op bit 7 clear and writes a single register at latency 1.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - op
     - Mnemonic
     - Result
   * - 00
     - DADD
     - src2 + src1
   * - 01
     - DSUB
     - src2 - src1
   * - 02
     - DADDK
     - src2 + scst5
   * - 03
     - DSUBK
     - src2 - scst5
   * - 04
     - DMV
     - src2 (src1 must be 0)

Loads and stores have op bit 7 set. Op bit 6 is 1 for a store, bits 5:3 give
the type and bits 2:0 the addressing mode. The base register is src2 on the
unit's own side. The offset is the register src1 or the sign-extended 5-bit
constant, and it is scaled by the access size (1, 2, 4 or 8 bytes). The data
register is dst, a pair for doubleword types.

.. list-table::
   :header-rows: 1

   * - Bits 5:3
     - Load
     - Store
     - Size
   * - 0
     - LDB
     - STB
     - byte, sign-extended
   * - 1
     - LDBU
     - undefined
     - byte, zero-extended
   * - 2
     - LDH
     - STH
     - halfword, sign-extended
   * - 3
     - LDHU
     - undefined
     - halfword, zero-extended
   * - 4
     - LDW
     - STW
     - word
   * - 5
     - LDNW
     - STNW
     - word, non-aligned
   * - 6
     - LDDW
     - STDW
     - doubleword
   * - 7
     - LDNDW
     - STNDW
     - doubleword, non-aligned

.. list-table::
   :header-rows: 1

   * - Bits 2:0
     - Syntax
     - Address
     - Base register after
   * - 0
     - ``*+R[reg]``
     - base + scaled offset
     - unchanged
   * - 1
     - ``*++R[reg]``
     - base + scaled offset
     - the address
   * - 2
     - ``*R++[reg]``
     - base
     - base + scaled offset
   * - 4, 5, 6
     - the same with a constant
     -
     -
   * - 3, 7
     - undefined
     -
     -

The aligned types ignore the address bits below their size (bit 0 for
halfwords, bits 1:0 for words, bits 2:0 for doublewords). The non-aligned
types use every address bit. A non-aligned access whose bytes cross a 64-bit
boundary takes two transfers on the port, the lower doubleword first, and the
second transfer costs one stall cycle. The base update lands at latency 1 and
the load data at latency 5. Memory is little-endian: the byte at address *a*
travels in bits ``[8*(a mod 8)+7 : 8*(a mod 8)]``, and in a pair the even
register holds the lower address.

A store's data register may come over the cross path (x = 1). A load with
x = 1 is undefined.

Circular addressing
-------------------

AMR gives each of the address registers A4 to A7 and B4 to B7 a mode:
linear, or circular with block size BK0 or BK1. A block size field N gives
blocks of 2\ :sup:`N+1` bytes, and N of 0, 1 or 2 gives 8 bytes. For a
circular base register every address the .D unit forms from it, the access
address and the updated base alike, keeps the base's bits above the block
size and takes the bits below it from the sum:

    address = (base & ~(size - 1)) | ((base + scaled offset) & (size - 1))

The bytes of a circular access also wrap: byte *k* of the access is at
(address & ~(size - 1)) | ((address + *k*) & (size - 1)). An access whose
bytes run past the block end takes two transfers, the part up to the block
end first and the rest at the block start, and the second transfer costs one
stall cycle. Only the non-aligned types can do this, because a block is at
least 8 bytes and aligned to its size.

NOP
---

``NOP n`` is the .L format with op 00, side A, src1 = n (1 to 8) and every
other field 0. Any other value is undefined.

.M instructions
---------------

The .M instructions read up to two quads and write up to a quad at latency
4. 16-bit lanes of a register operand are numbered from bit 0 up, so lane
*i* of a pair or quad is bits ``[16*i+15:16*i]``, and 32-bit lane *i* is
bits ``[32*i+31:32*i]``. A complex 16-bit value is a 32-bit lane with the
real part in bits 15:0 and the imaginary part in bits 31:16. A complex
32-bit value is two 32-bit lanes, real part first. Products are exact. Only
src2 may use the cross path, and only when it is a pair; x = 1 with a quad
src2 is undefined. FIRS4 and FIRS4A read the whole quad that holds their
src2 pair (see FIR window), which is wider than the cross path, so x = 1 is
undefined for them too.

.. list-table::
   :header-rows: 1
   :widths: 6 12 10 10 10 52

   * - op
     - Mnemonic
     - src1
     - src2
     - dst
     - Result
   * - 00
     - MPY4
     - pair
     - pair
     - quad
     - 32-bit lane *i* = a\ *i* \* b\ *i*, signed 16-bit lanes
   * - 01
     - MPYU4
     - pair
     - pair
     - quad
     - the same, unsigned
   * - 02
     - MPYSU4
     - pair
     - pair
     - quad
     - the same, a signed and b unsigned
   * - 08
     - MPYR8
     - quad
     - quad
     - quad
     - 16-bit lane *i* = (a\ *i* \* b\ *i* + 2\ :sup:`14`) >> 15, signed; lane mode applies
   * - 09
     - MPYUR8
     - quad
     - quad
     - quad
     - 16-bit lane *i* = (a\ *i* \* b\ *i* + 2\ :sup:`15`) >> 16, unsigned
   * - 0A
     - MPYL8
     - quad
     - quad
     - quad
     - 16-bit lane *i* = low 16 bits of a\ *i* \* b\ *i*
   * - 10
     - DOTP4
     - quad
     - quad
     - quad
     - 32-bit lane *i* = a\ :sub:`2i` b\ :sub:`2i` + a\ :sub:`2i+1` b\ :sub:`2i+1`, signed; lane mode applies
   * - 11
     - DOTP4A
     - quad
     - quad
     - quad
     - dst + DOTP4, per 32-bit lane; lane mode applies
   * - 18
     - FIRS4
     - pair
     - pair
     - quad
     - 32-bit lane *j* = sum over *k* = 0 to 3 of c\ :sub:`k` x\ :sub:`j+k`, with c the lanes of src1 and x the window (below); lane mode applies
   * - 19
     - FIRS4A
     - pair
     - pair
     - quad
     - dst + FIRS4; lane mode applies
   * - 20
     - CMPY2
     - pair
     - pair
     - quad
     - complex 32-bit lane *i* = a\ *i* \* b\ *i* for the two complex 16-bit lanes; lane mode applies
   * - 21
     - CMPYR4
     - quad
     - quad
     - quad
     - complex 16-bit lane *i* = round(a\ *i* \* b\ *i*) for four complex lanes; lane mode applies
   * - 22
     - CMPYR4C
     - quad
     - quad
     - quad
     - complex 16-bit lane *i* = round(a\ *i* \* conj(b\ *i*)); lane mode applies
   * - 28
     - CMATMPY
     - quad
     - pair
     - quad
     - [y0 y1] = [x0 x1] \* M, complex 32-bit results; lane mode applies
   * - 29
     - CMATMPYA
     - quad
     - pair
     - quad
     - dst + CMATMPY per 32-bit lane; lane mode applies
   * - 2A
     - CMATMPYR
     - quad
     - pair
     - pair
     - [y0 y1] rounded to complex 16-bit lanes; lane mode applies
   * - 30
     - MPY32L4
     - quad
     - quad
     - quad
     - 32-bit lane *i* = low word of a\ *i* \* b\ *i*
   * - 31
     - MPY32RH4
     - quad
     - quad
     - quad
     - 32-bit lane *i* = (a\ *i* \* b\ *i* + 2\ :sup:`31`) >> 32, signed
   * - 32
     - MPY32F2
     - pair
     - pair
     - quad
     - 64-bit lane *i* = a\ *i* \* b\ *i*, signed 32-bit lanes
   * - 33
     - MPY32UF2
     - pair
     - pair
     - quad
     - the same, unsigned
   * - 38
     - FMPY4
     - quad
     - quad
     - quad
     - four binary32 products (see Floating point)
   * - 39
     - FCMPY
     - pair
     - pair
     - quad
     - binary32 complex product terms (see Floating point)

Every other .M opcode is undefined.

Shifts are arithmetic and apply to the exact sum. A *lane mode applies*
result is formed exactly and then fitted to its lane: saturated when LMR.SAT
is 1, each saturated lane setting LMR.SATF, or reduced to its low bits when
SAT is 0. This includes MPYR8 of -32768 and -32768, which gives 0x7FFF
saturating and 0x8000 wrapping. The other results always fit their lanes.

**Complex products.** For complex a and b, a \* b has real part
a.re b.re - a.im b.im and imaginary part a.re b.im + a.im b.re, and
a \* conj(b) has real part a.re b.re + a.im b.im and imaginary part
a.im b.re - a.re b.im. round(v) is (v + 2\ :sup:`14`) >> 15 for each part.

**FIR window.** FIRS4 takes its eight samples from the quad that holds the
pair src2. Samples x0 to x3 are the 16-bit lanes of pair src2 and x4 to x7
are the lanes of the other pair of that quad (register src2 XOR 2). A window
of two pairs can therefore slide by one pair per step: the step after one
that named the lower pair names the upper pair, while the lower pair is
reloaded with the next four samples.

**Matrix product.** CMATMPY takes the vector [x0 x1] from src2 (x0 in bits
31:0) and the 2x2 matrix M from src1, with m00 in 32-bit lane 0, m01 in lane
1, m10 in lane 2 and m11 in lane 3. y0 = x0 m00 + x1 m10 and
y1 = x0 m01 + x1 m11. CMATMPY writes y0.re, y0.im, y1.re, y1.im to 32-bit
lanes 0 to 3. CMATMPYR writes round(y0) to bits 31:0 and round(y1) to bits
63:32 of the pair, with round as for complex products.

**Accumulating forms.** DOTP4A, FIRS4A and CMATMPYA add the destination quad
to the result. The destination is read in E4, as a packet issued three cycles
after the instruction would read it, so a chain of accumulating instructions
on one quad may issue in consecutive cycles. A write of any register of that
quad at latency 1 by either of the two packets issued after the accumulating
instruction is a write collision, so that an interrupt between them cannot
change the result.

Floating point
--------------

Every .L and .S unit has a four-stage binary32 pipe, and the .M units have
four binary32 multipliers. Results land at latency 4 and follow IEEE 754
binary32 with subnormal inputs and outputs (no flushing), in the rounding
mode that FPCR holds when the instruction issues.

.. list-table::
   :header-rows: 1
   :widths: 8 12 10 70

   * - op
     - Mnemonic
     - Operands
     - Result
   * - E8
     - FADD2
     - pairs
     - lane *i* = src2 lane *i* + src1 lane *i* (two binary32 lanes)
   * - E9
     - FSUB2
     - pairs
     - lane *i* = src2 lane *i* - src1 lane *i*
   * - EA
     - INTSP
     - single
     - src2 as a signed 32-bit integer converted to binary32 (src1 field 0)
   * - EB
     - SPINT
     - single
     - src2 converted to a signed 32-bit integer in the FPCR rounding mode (src1 field 0)

FMPY4 (.M, op 38) multiplies the four binary32 lanes of src1 and src2.
FCMPY (.M, op 39) takes complex binary32 values a = (src1 lane 0, src1 lane
1) and b = (src2 lane 0, src2 lane 1), real part first, and writes
a.re b.re, a.re b.im, a.im (-b.im) and a.im b.re to lanes 0 to 3 of the
quad, each a correctly rounded product. One FADD2 of the low pair and the
high pair then gives the real and imaginary parts. -b.im is b.im with its
sign bit inverted.

Every NaN result is the canonical NaN 0x7FC00000, whatever the inputs. The
flags follow IEEE 754 with default handling:

* invalid: a signaling NaN input, infinity minus infinity, zero times
  infinity, and SPINT of a NaN or of a value out of range. SPINT then gives
  0x7FFFFFFF for a NaN or a positive value and 0x80000000 for a negative
  value, and raises no inexact flag.
* overflow: the rounded result is out of range. Inexact is raised too.
* underflow: the result is tiny and inexact. Tininess is detected after
  rounding, that is when the result rounded with an unbounded exponent is
  below 2\ :sup:`-126` in magnitude.
* inexact: the rounded result differs from the exact one.

The flags of an instruction land in FPCR's sticky bits one cycle after its
result, so an MVC issued five cycles after it reads them, and one issued four
cycles after it still reads the old flags. An exact zero sum of operands
of opposite signs is +0, except in round toward negative, where it is -0
(1.0 + -1.0 gives 0x80000000 there). A sum of two zeros of the same sign
keeps that sign in every mode.

Control registers
=================

Control registers are read and written with MVC. A write takes effect for the
packet issued one cycle later. Reading a write-only register gives 0. Bits
not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 6 8 46 20 20

   * - No.
     - Name
     - Fields
     - Reset
     - Access
   * - 0
     - CSR
     - 0 GIE, 1 PGIE, 2 NMIE
     - 0
     - read/write
   * - 1
     - IER
     - 15:4 enables of INT4 to INT15
     - 0
     - read/write
   * - 2
     - IFR
     - 15:4 flags of INT4 to INT15, 1 NMI flag
     - 0
     - read only
   * - 3
     - ISR
     - 15:4, a 1 sets the IFR flag of INT4 to INT15
     - 
     - write only
   * - 4
     - ICR
     - 15:4 and 1, a 1 clears the IFR flag of INT4 to INT15 or NMI
     - 
     - write only
   * - 5
     - VTB
     - 31:9 vector table base
     - ``boot_addr``
     - read/write
   * - 6
     - IRP
     - 31:1 interrupt return address
     - 0
     - read/write
   * - 7
     - NRP
     - 31:1 NMI and exception return address
     - 0
     - read/write
   * - 8
     - EFR
     - 0 undefined encoding, 1 unit conflict, 2 cross path, 3 write collision, 4 return conflict, 30 nested exception, 31 internal error
     - 0
     - read/write
   * - 9
     - LMR
     - 0 SAT (saturating lanes), 1 SATF (sticky saturation)
     - 0
     - read/write
   * - 10
     - AMR
     - mode of A4 to A7 in bit pairs 1:0 to 7:6 and of B4 to B7 in 9:8 to 15:14 (0 linear, 1 circular with BK0, 2 circular with BK1, 3 linear), 20:16 BK0, 25:21 BK1
     - 0
     - read/write
   * - 11
     - FPCR
     - 1:0 rounding mode (0 to nearest even, 1 toward zero, 2 toward negative, 3 toward positive), sticky flags 4 invalid, 5 overflow, 6 underflow, 7 inexact
     - 0
     - read/write
   * - 16
     - IRQS
     - 4:0 valid bit of entry *k* in bit *k*-1; 14:5 kind of entry *k* in bits 2\ *k*\ +4:2\ *k*\ +3
     - 0
     - read/write
   * - 17-21
     - IRQT0-IRQT4
     - 31:1 target of entry 1 to 5
     - 0
     - read/write
   * - 24
     - NRQS
     - as IRQS, for the NRP level
     - 0
     - read/write
   * - 25-29
     - NRQT0-NRQT4
     - as IRQT0-IRQT4, for the NRP level
     - 0
     - read/write

The kind of a saved branch is 0 for an ordinary branch, 1 for B IRP and 2 for
B NRP. Kind 3 is reserved and must not be written.

EFR bit 31 is set when the register files see two writes to one register in
one cycle. It can only be set if the packet checks are wrong, and it never
raises an exception by itself. For two writes that land in cycle *T*, an MVC
read issued in *T+2* or later sees the bit, and one issued in *T+1* or earlier
reads the old value. The register files keep their own flag set until reset,
so from *T+2* on bit 31 reads 1 whatever is written to EFR.

Writes that meet in one cycle:

* A hardware update of GIE, PGIE or NMIE wins over an MVC write of CSR in the
  same cycle.
* A sticky bit (LMR.SATF, the FPCR flags, and the EFR causes and bit 30)
  takes the MVC value ORed with the flags that land in the same cycle.
* An interrupt edge setting a flag wins over an ICR clear or an entry clear
  of that flag in the same cycle. ISR and ICR written in one packet for the
  same flag leave it set.

LMR.SATF and the FPCR flags are ORed into their register from flops that
register the unit's flags with its result, so a flag lands one cycle after the
result of the instruction that raised it. For an instruction issued in cycle
*t* with latency *L*, an MVC read issued in cycle *t+L+1* or later sees the
flag, and one issued in *t+L* or earlier reads the old value. An MVC write of
the register issued in *t+L* or earlier is ORed with the flag, so the flag
stays set; one issued in *t+L+1* or later replaces it.

The IFR flag of an interrupt edge is set at the end of the cycle in which the
line is first high, so recognition and an MVC read of IFR see it from the next
cycle on.

Exceptions and interrupts
=========================

Interrupts and exceptions are taken at one boundary, the packet about to
complete E1. On entry that packet and every packet behind it are annulled.
Everything issued before it completes. The empty packets of a multi-cycle
NOP are no boundary: an interrupt waits until the NOP's last cycle has
issued. Between the boundary and the first packet of the handler the cycles
are empty issue cycles, not stall cycles.
The first handler packet issues only when no write from before the boundary
is still in flight, so the handler sees a settled machine.

.. list-table::
   :header-rows: 1

   * - Vector
     - Event
     - Address
   * - 0
     - Reset
     - VTB + 0
   * - 1
     - NMI
     - VTB + 32
   * - 2
     - Exception
     - VTB + 64
   * - 4 to 15
     - INT4 to INT15
     - VTB + 32 * *n*

Return state
------------

On entry the branches in flight at the boundary packet P are saved as
entries 1 to 5 of the return state of the level (IRQS and IRQT for
maskable interrupts, NRQS and NRQT for NMI and exceptions), and the branch
queue is cleared. Entry *k* means that P and the *k*-1 packets after it are
the remaining delay slots of that branch, so its target issues right after
them.

``B IRP`` and ``B NRP`` are branches with five delay slots. When the return's
target packet P is dispatched, the saved entries take the place of the
return's own queue entry, so with B IRP issued in cycle *t*, P issues in
*t+6* and the target of entry *k* in *t+6+k*. The return takes its target
from IRP or NRP in the cycle it issues and its saved entries in the cycle its
fourth delay slot issues, so an MVC write of the return state in the fourth
or fifth delay slot is not used by this return. When P reaches the E1 boundary,
B IRP copies PGIE to GIE and B NRP sets NMIE. This happens even if P is
annulled there, and before an exception or interrupt entry at that boundary
updates the same bits. Interrupt recognition at P's boundary already uses the
restored bits, and an MVC read of CSR sees them from the packet after P.

Exceptions
----------

At an illegal packet the cluster sets the EFR bit of the cause, saves the
packet's address in NRP and the branches in flight in NRQS and NRQT, clears
NMIE and fetches from VTB + 64. If NMIE was already clear, EFR bit 30
(nested exception) is set as well and NRP is overwritten. This is the case
for an exception in the delay slots of B NRP, because NMIE is set only when
its target reaches E1: the return state that B NRP was about to restore is
lost. GIE and PGIE are not changed. Software clears bits 0 to 4 and 30 of
EFR by writing it.

Interrupts
----------

An interrupt is recognized at the boundary when its flag and enable are set,
GIE and NMIE are set (NMI needs only NMIE), and no B IRP or B NRP is in
flight. The flags and enables are read in the boundary cycle itself, so MVC
writes issued before the boundary are in effect. NMI has the highest
priority, followed by INT4 to INT15 in that order. An interrupt and an illegal
packet at one boundary take the interrupt, and the packet is checked again
after the return.

On entry to a maskable interrupt, P's address goes to IRP, the branches in
flight to IRQS and IRQT, GIE to PGIE, and GIE is cleared. NMI entry saves to
NRP, NRQS and NRQT and clears NMIE, leaving GIE and PGIE alone. Entry clears
the taken interrupt's flag, NMI included, so a handler need not write ICR.
An interrupt reaches its first handler packet within 16 cycles when no
branch is in flight.

Nesting is done by software: a handler saves IRP, IRQS and IRQT0 to IRQT4,
then sets GIE. Code that reads a register's old value inside another
instruction's latency must run with interrupts disabled.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Loads and stores of one packet on ports A and B, overlapping bytes, one a store
     - The two transfers granted in one cycle take effect in either order, each as a whole. Transfers granted in different cycles follow the next row
   * - Accesses granted in different cycles, either port
     - Take effect in grant order
   * - Accesses of one side
     - Reach the memory in program order
   * - Two writes to one register landing in one cycle
     - Write-collision exception at the later packet
   * - Two taken branches in one packet, or two MVC writes to one control register
     - Write-collision exception
   * - MVC of CSR and a hardware update of GIE, PGIE or NMIE in one cycle
     - Hardware wins
   * - MVC of a sticky register and a flag landing in one cycle
     - Bits are ORed
   * - Interrupt edge and ICR clear or entry clear of its flag in one cycle
     - Flag is set
   * - ISR and ICR of one flag in one packet
     - Flag is set
   * - Grant in a stall cycle
     - The request transfers once and is not presented again
   * - Load data while stalled
     - Accepted and kept
   * - Branch target due during a multi-cycle NOP
     - Target issues; remaining NOP cycles are dropped
   * - Interrupt and illegal packet at one boundary
     - Interrupt taken; packet checked again after the return
   * - MVC write of IRP or NRP issued with B IRP or B NRP or in its delay slots
     - The return keeps the target that it read when it issued
   * - MVC write of the return state (IRQS, IRQT0-IRQT4, NRQS, NRQT0-NRQT4) issued with the return that restores it, or in its first three delay slots
     - The return restores the written value
   * - The same write issued in the fourth or fifth delay slot of that return
     - The return restores the old value, because it reads its state when its target packet is dispatched, two cycles before that packet issues. The register keeps the written value

Cycle diagrams
==============

Cycles are issue cycles unless marked *stall*. Each row shows the packet in
each stage at the start of the cycle.

Taken branch
------------

B issues in cycle 0 and its target T in cycle 6.

.. list-table::
   :header-rows: 1

   * - Cycle
     - DP
     - DC
     - E1
   * - -2
     - B
     -
     -
   * - -1
     - D1
     - B
     -
   * - 0
     - D2
     - D1
     - B (issues)
   * - 1
     - D3
     - D2
     - D1
   * - 2
     - D4
     - D3
     - D2
   * - 3
     - D5
     - D4
     - D3
   * - 4
     - T
     - D5
     - D4
   * - 5
     - T+1
     - T
     - D5
   * - 6
     - T+2
     - T+1
     - T

Execute packet spanning two fetch packets
-----------------------------------------

Fetch packet F0 has a header whose layout marks word 6 as compact, and the
high half of word 6 has p-bit 1. Fetch packet F1 starts with a 32-bit
instruction whose p-bit is 0. The execute packet is {F0 word 6 high half,
F1 word 0}, and its address is F0 + 26. DP builds it once both fetch packets
are expanded; in a cycle in which F1 is not expanded yet, DP is starved and
the cycle is a stall cycle.

Stall with a grant in a stalled cycle
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - l1d_stall
     - da_req
     - da_gnt
     - Note
   * - 10
     - 1
     - 1
     - 0
     - stall; load L of the packet in E2 presented
   * - 11
     - 1
     - 1
     - 1
     - stall; L transfers
   * - 12
     - 1
     - 0
     - 0
     - stall; L is done and not presented again
   * - 13
     - 0
     - 0
     - 0
     - issue cycle; the packet leaves E2

Split access
------------

LDNW at address 0x1006 needs bytes 0x1006 to 0x1009. The first transfer
(address 0x1000, byte enables 0xC0) is presented in E2, and the cycle of its
grant is a stall cycle. The second transfer (0x1008, byte enables 0x03) is
presented in the next cycle, and the packet leaves E2 in the cycle of that
grant. With grants in the cycle of each request the access costs one stall
cycle. E5 merges both doublewords once both have returned.

.. list-table::
   :header-rows: 1

   * - Cycle
     - da_req
     - Address
     - da_be
     - da_gnt
     - Note
   * - 20
     - 1
     - 0x1000
     - 0xC0
     - 1
     - stall; first transfer
   * - 21
     - 1
     - 0x1008
     - 0x03
     - 1
     - issue cycle; second transfer, the packet leaves E2

Exception entry
---------------

Packet P in E1 in cycle 0 is illegal. It and the packets in DC and DP are
annulled, NRP = P, fetch restarts at VTB + 64. Cycles 1 on are empty issue
cycles, in which results issued before cycle 0 land at their latencies. The
first handler packet issues when it has been fetched and expanded and no
write from before cycle 0 is in flight.

Return restoring the branch queue
---------------------------------

Branch B to T issued in cycle -2, an interrupt at the boundary packet P in
cycle 0 (P is the second delay slot of B), so IRQS has entry 4 valid with
target T. The handler ends with B IRP, issued in cycle 100. P issues in 106,
then three more delay slots in 107 to 109, and T in 110.
