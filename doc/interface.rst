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
period. The data request outputs (``dX_req``, ``dX_we``, ``dX_addr``,
``dX_be`` and ``dX_wdata``) get an output delay of 70%, because the data
memory decodes them to its RAMs in the cycle of the grant, and every other
input and output gets 30%.

Accesses take effect in the memory in the order of their grant cycles, across
both ports. Only the order of an A and a B transfer granted in the same cycle
is free. A memory that queues a granted access behind a bank conflict must
still make it take effect before any access granted in a later cycle on
either port. A reset can cut this short for stores (see Interrupts and
reset).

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

A store granted before reset has transferred, but the memory may still hold
it when reset is asserted, for example while it waits for its bank or behind
a blocking operation. Such a store may or may not take effect, so after the
reset its bytes can hold either their old or their new value. The data
memory's own specification says which stores can be left this way (for
``fdsp_l1d``, see Controller reset). Every other store granted before reset
has taken effect. If you must know the outcome, store the bytes again after
reset.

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
the header word begins at the next fetch packet. Code must not run
sequentially from the fetch packet at 0xFFFF_FFE0 into address 0, either in
an execute packet that spans the two or in the packet that follows.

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

A loop of N packets, N six or more, whose branch to its first packet issues in
its sixth packet from the end and which has no multi-cycle NOP, takes max(N, F)
clock cycles an iteration, issue and stall cycles together, where F is the
number of fetch packets from the one that holds the target address to the one
that holds the loop's last slot. This holds with program memory
that accepts every request and returns each response in the cycle after the
request, and a data memory that causes no stall cycle. Every iteration fetches
its fetch packets again, one request a cycle, so no loop takes fewer than F
cycles.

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
queue is cleared. An entry that is not valid is saved with kind 0 and
target 0. Entry *k* means that P and the *k*-1 packets after it are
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
lost. GIE and PGIE are not changed. Software sets and clears bits 0 to 4, 30
and 31 of EFR by writing it, except that bit 31 reads 1 once the register
files have flagged a double write (see Control registers).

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

L1 data memory controller (fdsp_l1d)
====================================

``fdsp_l1d`` is the L1 data memory behind the cluster's two 64-bit data
ports. It holds 32 KB of single-port RAM in eight banks. Part of the RAM is
an addressable SRAM, and the rest, from 0 to 32 KB, is a two-way
set-associative write-back cache of external memory. Misses, uncached
accesses and writes of external memory go to the shared-memory controller
over a request channel and a response channel. A memory protection unit of
eight regions checks every access. The controller's registers lie in the
address space that the data ports see, so you configure it with the
cluster's own loads and stores.

The controller shares ``clk`` and ``rst_n`` with the cluster. Every input is
sampled at the rising edge of ``clk``, and every output is driven straight
from a flop.

Controller ports
----------------

``dX`` stands for ``da`` (port A, the cluster's side A) and ``db`` (port B).

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - Core clock, shared with the cluster
   * - ``rst_n``
     - in
     - Synchronous reset, active low, shared with the cluster
   * - ``dX_req``
     - in
     - Data request
   * - ``dX_gnt``
     - out
     - Data grant
   * - ``dX_we``
     - in
     - Store (1) or load (0)
   * - ``dX_addr[31:3]``
     - in
     - Doubleword address
   * - ``dX_be[7:0]``
     - in
     - Byte enables, bit *i* for byte *i* of the doubleword
   * - ``dX_wdata[63:0]``
     - in
     - Store data, byte *i* in bits ``[8*i+7:8*i]``
   * - ``dX_rvalid``
     - out
     - Load data valid
   * - ``dX_rdata[63:0]``
     - out
     - Load data, the whole doubleword
   * - ``l1d_stall``
     - out
     - Global stall, high while a blocking operation runs
   * - ``sm_req_valid``
     - out
     - Shared-memory request beat valid
   * - ``sm_req_ready``
     - in
     - Request beat accepted
   * - ``sm_req_kind[1:0]``
     - out
     - Request kind
   * - ``sm_req_addr[31:3]``
     - out
     - Doubleword address
   * - ``sm_req_last``
     - out
     - Last beat of the request
   * - ``sm_req_wdata[127:0]``
     - out
     - Write data, byte *i* of the beat in bits ``[8*i+7:8*i]``
   * - ``sm_req_wstrb[15:0]``
     - out
     - Write strobes, bit *i* for byte *i* of the beat
   * - ``sm_rsp_valid``
     - in
     - Response beat valid
   * - ``sm_rsp_ready``
     - out
     - Response beat accepted
   * - ``sm_rsp_data[127:0]``
     - in
     - Read data, byte *i* of the beat in bits ``[8*i+7:8*i]``
   * - ``sm_rsp_last``
     - in
     - Last beat of the response
   * - ``sm_rsp_err``
     - in
     - The response has failed
   * - ``l1d_fault``
     - out
     - High while the fault record holds a fault. The SoC connects it to
       one of the cluster's ``irq`` lines

Pipeline and bank order
-----------------------

An access passes three stages, counted from its grant.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Stage
     - Cycle
     - Work
   * - C0
     - *t*, the grant cycle
     - Window and bank decode. A load reads its bank, or both candidate
       banks of an external address, and an external access reads its
       port's copy of the tags
   * - M1
     - *t*\ +1
     - Tag compare, attribute and protection checks, register access. A
       store writes its bank at the end of M1
   * - M2
     - *t*\ +2
     - ``dX_rvalid`` and ``dX_rdata``

Every access has an age: its grant cycle, and within one cycle port A before
port B. An access that waits keeps its age. Each bank serves one user at
each clock edge, and the oldest access that claims the bank at that edge
wins. Claims depend on the address class and the access kind alone:

* A load claims at the edge that ends its C0 cycle. In the SRAM part it
  claims bank ``offset[5:3]``. At an external address it claims banks *k*
  and *k* XOR 4, where *k* is ``addr[5:3]``, because either way may hold
  the doubleword.
* A store claims the same banks at the edge that ends its M1 cycle, because
  its way is known only in M1.
* An access to the register window, or to the RAM window above the SRAM
  part, claims no bank.

A claim is made whether or not the access later turns out to hit, to be
cacheable or to be allowed. A load that loses a bank runs C0 again in the
next cycle and claims again. A store that loses its write edge yields it,
keeps its data, and takes effect at the first edge that no older access
claims. A store takes effect at the edge that it wins, whatever its kind: a
hit writes its bank there, and a store that is posted takes its write
buffer entry there. A waiting load or store sits in one of its port's two
held entries. Because a doubleword
always lives in one bank, or at an external address in one pair of banks,
oldest first at the banks keeps grant order for every two accesses that can
touch the same bytes.

The banks alone do not order what accesses share beyond their bytes: the
cache's line state, the write queue, the registers and the fault record.
The controller therefore keeps every such effect in grant order as well.
An access in M1 is cancelled, held and run again from C0 when one of these
holds. An access counts as waiting in a held entry from the edge at which it
is held until the edge at which it passes C0 again, or for a store that
yielded its write edge, until the edge at which it takes effect.

* an older access of its own port waits in a held entry to run C0 again,
  whatever the two accesses are, so that each port returns its load data in
  grant order
* an older access of either port waits in a held entry, and either the
  access in M1 is a register access or records a fault, or the two
  accesses meet (see below)
* an older access in the same M1 is cancelled, and the younger one is a
  register access, records a fault, or meets it
* the older access in the same M1 writes a register, or each of the two
  accesses is a register access or records a fault (a register read
  behind an older fault included)
* an older register store waits in a held entry, whatever the younger
  access is
* an older store in the same M1 loses its write edge, and the younger one
  meets it, since the store then waits in a held entry from the next cycle

Two external accesses meet when they can reach the same line state or both
reach the write queue and the shared-memory port:

* their addresses have the same set index at the current cache size,
  whether or not they are cacheable (at size 0 every address has set
  index 0), or
* the younger access misses or is uncacheable (a load that blocks, or a
  store that is posted), and the older one is a load, a store that was
  cancelled, or a store that is posted.

The second case keeps posts and the reads of misses and uncached loads in
grant order at the write queue and the shared-memory port. A held load
counts there whatever its set, because it may still miss when it runs
again, while a store hit that waits for its write edge never reaches the
port.

A store that is cancelled in M1 still claims its banks at the edge that
ends its M1, so no younger access can take them there, and it then runs
again from C0 under the rule for held stores (see Blocking operations).
More generally, every access in a held entry keeps claiming its banks at
every edge until it takes effect, a load until it passes C0 and a store
until it writes or is posted. Such a standing claim uses no bank where the
access does not run at that edge, but no younger access can win the bank
there, so a held store cannot be overtaken at its bank while it runs C0
and M1 again.
Effects of two accesses in one M1 (line state updates, posts, faults)
are applied oldest first. Accesses of the SRAM part that record no fault
are cancelled for this only behind a register write, and cache hits only
behind a register write or an access of their own set, so a bank conflict
between them still delays only the younger access.

The design targets for throughput are these:

* Each port takes one access per cycle, and loads of the SRAM part and
  cache hits return in M2 without a stall, as long as no two claims meet on
  one bank at one edge.
* A bank conflict delays only the younger access, by one cycle, in the
  SRAM part and for cache hits.

The cancellations above delay accesses beyond these targets in three cases:
an access in M1 beside an older register write or fault, a younger access
of the same port behind a held one, and an external access of either port
behind an older held external access that it meets. For example, when two
store hits of different sets conflict on a bank, later hits of other sets
pass the held store, while a hit of the held store's set is cancelled and
returns at least two cycles late.

Controller data ports
---------------------

The data ports follow the cluster's protocol, given under Data ports above.
``dX_gnt`` and ``l1d_stall`` are driven from flops and never depend on the
request of the same cycle. A port's grant is high in every cycle except
these:

* from the first rising edge with ``rst_n`` low up to and including the
  first rising edge with ``rst_n`` high (see Controller reset)
* while ``l1d_stall`` is high
* in a cycle that begins with an access of that port held after losing a
  bank
* from the cycle after a blocking operation is found until every access
  held behind it has passed C0 again (see Blocking operations)

A load granted in cycle *t* returns its doubleword with ``dX_rvalid`` in
cycle *t*\ +2 when it reads the SRAM part, hits the cache, reads the
register window, is denied by protection or lies above the SRAM part. Every
edge at which the load loses its bank delays it by one cycle, a
cancellation in M1 (see Pipeline and bank order) delays it by at least two,
and a blocking operation delays it as described below. Each port returns its load
data in the order of the grants. A store has no response.

The controller's timing constraints give the ``dX_*`` request inputs an
input delay of 30% of the 2.5 ns clock period, ``dX_gnt`` and
``l1d_stall`` an output delay of 75%, and ``dX_rvalid`` and ``dX_rdata``
70%. The cluster's constraints must give its data request outputs a
matching output delay of 70%, which they meet because they come from flops.

Blocking operations
-------------------

A blocking operation is one that M1 cannot finish. These accesses block
when protection allows them:

* a cacheable load that misses both ways
* an uncached load, which is a load of an uncacheable external address or
  any external load while the cache size is 0
* a store that must be posted and finds the write buffer full
* a store to SIZE or MAINT_CMD with byte 0 of that register enabled

A store that must be posted finds the write buffer full at the edge at
which it wins its banks, which is the end of its M1 or, for a store that
yielded, a later edge. In the latter case cycle *c* below is the cycle
that this edge ends, and the accesses younger than the store that are in
M1 or C0 then are cancelled like those behind an operation found in M1.

When M1 finds a blocking operation in cycle *c*, ``l1d_stall`` is high and
both grants are low from cycle *c*\ +1. Every access younger than the
operation is cancelled and held, including one granted in cycle *c* on
either port, and the two held entries of each port are enough for this.
Blocking operations run one at a time, in grant order. ``l1d_stall`` falls
in the cycle after the operation completes. The held accesses then run
again from C0 in grant order, and both grants rise in the cycle after the
last of them has passed C0. A held access that blocks again starts the next
blocking operation in the same way.

Held accesses follow a few further rules, each of which the protocol models
(``make model``) showed to be needed:

* A held store runs C0 again alone. When the other port's held access is
  younger, it waits one cycle, because the store writes one edge after its
  C0 and a load beside it would read the bank first.
* A blocking operation starts only when every older access has completed.
  An older access that is found to block in the meantime (a held load that
  misses, or a waiting store that finds the write buffer full) runs first,
  and the younger operation is cancelled and held.
* The write buffer is checked for a free entry at the edge at which a
  posting store wins its banks, not in its M1.
* A port keeps its grant low while it has an access in a held entry, which
  can be two accesses even without a blocking operation: a store that
  yields its edge and the load granted right behind it that loses the same
  bank.
* An access that claims two banks and loses one still takes the other at
  that edge, which only delays younger accesses.
* An external access in M1 is cancelled behind an older held access of its
  set even when the two claim no common bank. Otherwise a younger hit can
  update the set's replacement bit before the older access, which then
  selects the wrong victim on the next miss.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Completes when
   * - Load miss
     - The last fill beat is written, the tag is written into both copies,
       and the line is valid, clean and most recently used. After a failed
       beat, the last beat has been accepted and the line is left invalid
   * - Uncached load
     - In the cycle after its read doubleword response is accepted
   * - Store with the write buffer full
     - The store has been posted
   * - Store to MAINT_CMD
     - Commands 0 and 4, two cycles after the command starts. Any other
       command, when the walk is done and every write queued before or during
       it has received its response (see Maintenance)
   * - Store to SIZE
     - The writeback-invalidate at the old size is done, every write queued
       before or during it has received its response, and the new size is in
       effect

A blocking load returns its data at the latest in the cycle after its
operation completes.

The write buffer holds four posted stores of one doubleword each, with their
byte enables, and never merges them. An entry is taken at the edge at which
the posting store wins its banks. The oldest write moves from the queue into
the request register of the shared-memory port, which offers it from the
next cycle until it is accepted. A write buffer entry is freed at the edge
at which its write moves into the request register, so one more store can
wait there beside four full entries, and a freed entry can be used from the
next cycle on.
When two stores post at one edge and one entry is free, the older store
takes it and the younger one blocks.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Addresses
     - Window
     - Use
   * - 0x0001_0000 to 0x0001_7FFF
     - RAM window
     - The SRAM part, and above it the rows that the cache takes. The window
       offset is the address minus 0x0001_0000
   * - 0x0002_0000 to 0x0002_0FFF
     - Register window
     - Registers at offsets 0x000 to 0x07F, undefined above
   * - Every other address
     - External
     - Shared-memory port, cached when cacheable

The attribute table has one bit per 16 MB region, indexed by
``addr[31:24]``. An external access is cacheable when the bit of its region
is 1 and the cache size is not 0. The two windows are never cached, whatever
the bit of region 0 says. An uncacheable access ignores the tags, so an
uncached load never hits a line that is still valid for its address, and an
uncacheable store is posted and leaves such a line unchanged.

Cache and SRAM split
--------------------

The RAM is eight banks of 512 rows of 64 bits. SIZE selects *C* bytes of
cache, which form *S* = *C*/128 sets of two ways with 64-byte lines. The
cache takes the top 2\ *S* rows of every bank, and the SRAM part keeps the
window offsets below 32 KB minus *C*. A doubleword of the SRAM part lies in
bank ``offset[5:3]``, row ``offset[14:6]``. An access to a window offset of
32 KB minus *C* or above is a fault.

.. list-table::
   :header-rows: 1
   :widths: 12 10 8 16 18 36

   * - SIZE
     - Cache
     - Sets
     - Set index
     - Cache rows
     - SRAM part (window offsets)
   * - 0
     - 0 KB
     - 0
     - none
     - none
     - 0x0000 to 0x7FFF
   * - 1
     - 4 KB
     - 32
     - ``addr[10:6]``
     - 448 to 511
     - 0x0000 to 0x6FFF
   * - 2
     - 8 KB
     - 64
     - ``addr[11:6]``
     - 384 to 511
     - 0x0000 to 0x5FFF
   * - 3
     - 16 KB
     - 128
     - ``addr[12:6]``
     - 256 to 511
     - 0x0000 to 0x3FFF
   * - 4 (5 to 7 act as 4)
     - 32 KB
     - 256
     - ``addr[13:6]``
     - 0 to 511
     - none

A line of way *w* in set *s* lies in row 512 - 2\ *S* + *wS* + *s* of every
bank. Doubleword *k* of the line (``addr[5:3]`` = *k*) lies in bank *k* for
way 0 and in bank *k* XOR 4 for way 1, so an external load reads the
candidates of both ways from two banks at once. The tag is ``addr[31:11]``,
21 bits compared in full at every size. Each port has its own copy of the
tags, and a fill writes both. The valid, dirty and LRU bits are flops.

A store to SIZE runs a global writeback-invalidate at the old size, waits
for the response to every write line of it, and then switches to the new
size. It does so even when the size does not change. Afterwards every line
is invalid and every LRU bit is 0. Rows that change between the SRAM part
and the cache have undefined contents afterwards. Rows that stay in the
SRAM part keep theirs.

The cache allocates on load misses only. A store hit writes the line and
sets it dirty. A store that misses, a store to an uncacheable external
address and every external store while the size is 0 are posted to the
write buffer and allocate nothing.

Replacement
-----------

Each set has one LRU bit, which names the way to replace next. Every load
hit, store hit and fill of way *w* sets the bit to NOT *w*. When both ports
hit one set in one M1, the older access's update is applied first, so
port B's way ends most recently used when both were granted in one cycle. A load miss replaces the
way that the bit names, even when the other way is invalid. A dirty victim
is written back as a write line, and a clean or invalid one is dropped.
Denied and uncached accesses leave the bit unchanged, and so do the
maintenance commands. Reset and a size change clear every LRU bit to 0.

Shared-memory port
------------------

Both channels use valid/ready, and a beat transfers in a cycle in which
valid and ready are both high. Once ``sm_req_valid`` is raised, the beat
stays with stable fields until ``sm_req_ready``. The shared-memory side
holds ``sm_rsp_valid`` and the response fields stable until
``sm_rsp_ready``. The controller raises ``sm_rsp_ready`` in every cycle from
the cycle after the first rising edge with ``rst_n`` high, so it never holds
off a response.

.. list-table::
   :header-rows: 1
   :widths: 8 20 12 12 48

   * - Kind
     - Request
     - Request beats
     - Response beats
     - ``sm_req_addr``
   * - 0
     - Read line
     - 1
     - 4
     - The missed doubleword
   * - 1
     - Read doubleword
     - 1
     - 1
     - The doubleword
   * - 2
     - Write line
     - 4
     - 1
     - The first doubleword of the line (``addr[5:3]`` = 0), on every beat
   * - 3
     - Write doubleword
     - 1
     - 1
     - The doubleword

The beats carry data as follows:

* Read line. Response beat *i* carries line bytes 16\ *j* to 16\ *j*\ +15,
  with *j* = (``addr[5:4]`` + *i*) mod 4, so the first beat holds the missed
  doubleword.
* Read doubleword. The doubleword is in half ``addr[3]`` of
  ``sm_rsp_data`` (bits ``[64*addr[3] +: 64]``), and the other half is
  ignored.
* Write line. Request beat *j* carries line bytes 16\ *j* to 16\ *j*\ +15
  with every strobe set. The four beats are consecutive request beats.
* Write doubleword. The data and the strobes are in half ``addr[3]`` of
  ``sm_req_wdata`` and ``sm_req_wstrb``. The other half has its strobes and
  data at 0.

``sm_req_last`` is high on the fourth beat of a write line and on the single
beat of every other request. ``sm_rsp_last`` is high on the fourth beat of
a read line response and on the single beat of every other response. A read
request has ``sm_req_wdata`` and ``sm_req_wstrb`` at 0, and the data of a
write response is ignored.

Every request gets exactly one response, and responses return in request
order. The shared-memory side must make the requests of one port take
effect in the order in which it accepts them, and must not respond to a
write line before its fourth beat is accepted. At most eight requests are
outstanding, each from the acceptance of its first beat to the acceptance
of its last response beat.

The controller sends writes in the order in which it creates them, from one
queue that holds the posted stores, victim lines and maintenance write
lines. Posted stores are created at the edge that they win, a victim line
when its miss runs, and maintenance write lines in walk order.
A read line or read doubleword is requested only after every write created
before it has been accepted with all its beats. The one exception is a
miss's own victim. Because the victim holds another line, its write line is
the next request after the fill's read line, which keeps the fill from
waiting for four write beats.

``sm_rsp_err`` on any beat marks the whole response as failed. A failed
fill leaves the line invalid, the load returns the doubleword from the beat
that carried it, the LRU bit of the set is left as it was, and a fault of
cause 5 is recorded. A failed uncached load
returns the data received and records cause 6. A failed write records cause
7 and has no other effect.

Registers
---------

The registers are 32 bits wide, two to a doubleword of the register window.
An access reads them in M1, and a write takes effect at the end of M1. An
access touches each register for which at least one of its four byte
enables is set, and a write changes only the enabled bytes.

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 12 44

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x000
     - SIZE
     - RW
     - 0
     - [2:0] cache size code. A write blocks
   * - 0x004
     - MPU_DEFAULT
     - RW
     - 0x6
     - [1] read allowed, [2] write allowed
   * - 0x008
     - MAINT_ADDR
     - RW
     - 0
     - [31:0] block start byte address
   * - 0x00C
     - MAINT_COUNT
     - RW
     - 0
     - [15:0] block length in 32-bit words
   * - 0x010
     - MAINT_CMD
     - W, reads 0
     -
     - [2:0] command. A write blocks
   * - 0x014
     - FAULT_CLEAR
     - W, reads 0
     -
     - A write clears the fault record
   * - 0x018
     - FAULT_ADDR
     - RO
     - 0
     - [31:3] doubleword address of the fault
   * - 0x01C
     - FAULT_INFO
     - RO
     - 0
     - [0] valid, [1] overflow, [2] port (0 A, 1 B), [3] store, [7:4]
       cause, [11:8] region
   * - 0x020 + 4\ *n*
     - ATTR\ *n* (*n* = 0 to 7)
     - RW
     - 0
     - Bit *i* set: region ``addr[31:24]`` = 32\ *n* + *i* is cacheable
   * - 0x040 + 8\ *n*
     - REGION\ *n*\ _START (*n* = 0 to 7)
     - RW
     - 0
     - [31:12] first 4 KB page, [0] enable, [1] read allowed, [2] write
       allowed
   * - 0x044 + 8\ *n*
     - REGION\ *n*\ _END
     - RW
     - 0
     - [31:12] last 4 KB page, inclusive

Bits not listed read as 0 and ignore writes. A written SIZE code of 5 to 7
is taken as 4 and reads back as 4. Writes to FAULT_ADDR and FAULT_INFO are
ignored and record no fault. A load returns the whole doubleword, with 0 in
a half that is write-only or undefined.

Offsets 0x080 to 0xFFC are undefined. They read as 0 and ignore writes, and
an access that touches one records an undefined-register fault. The other
half of the same access works normally.

A store to SIZE or MAINT_CMD that enables byte 0 of the register starts a
blocking operation. The two registers lie in different doublewords, so one
store starts at most one. The other half of that store (MPU_DEFAULT or
FAULT_CLEAR) takes effect at the end of M1 as usual. Register accesses are
checked by protection like every other access, and a denied one neither
reads nor writes.

Protection
----------

Protection checks every access in M1, in both windows and at external
addresses, by its page ``addr[31:12]``. Region *n* matches when it is
enabled and START\ ``[31:12]`` ≤ ``addr[31:12]`` ≤ END\ ``[31:12]``. The
lowest-numbered matching region decides. When no region matches,
MPU_DEFAULT decides. A load needs read permission and a store needs write
permission.

A denied load returns 0 in all 64 bits with the normal timing. A denied
store changes nothing. Neither allocates a line, reaches the shared-memory
port, updates an LRU bit or blocks.

Because the register window is checked too, a setting that denies stores to
it can only be undone by reset.

Faults
------

An access records at most one fault, the first that applies in this order:
a denied permission (cause 1 or 2), an offset above the SRAM part (cause
3), an undefined register (cause 4). An access above the SRAM part returns
0 to a load and changes nothing for a store, with the normal timing. The
shared-memory port records causes 5 to 7.

.. list-table::
   :header-rows: 1
   :widths: 8 22 35 35

   * - Cause
     - Fault
     - FAULT_ADDR
     - Port and store bits
   * - 1
     - Read denied
     - The access's doubleword
     - The access's
   * - 2
     - Write denied
     - The access's doubleword
     - The access's
   * - 3
     - Above the SRAM part
     - The access's doubleword
     - The access's
   * - 4
     - Undefined register
     - The access's doubleword
     - The access's
   * - 5
     - Bus error on a fill
     - The missed load's doubleword
     - The load's port, store 0
   * - 6
     - Bus error on an uncached load
     - The load's doubleword
     - The load's port, store 0
   * - 7
     - Bus error on a write
     - The store's doubleword for a write doubleword, the first doubleword
       of the line for a write line
     - Store 1. The port of the store for a write doubleword. For a write
       line, the port of the access that created it: the missed load of a
       victim, or the store to MAINT_CMD or SIZE

The region field holds the deciding region (0 to 7, or 8 for MPU_DEFAULT)
for causes 1 and 2, and 0 for the others.

The first fault fills the record and sets its valid bit. A fault found
while the record is valid sets only the overflow bit. A fault found by an
access is recorded at the end of its M1. A bus error is recorded at the end
of the cycle after the last beat of its response is accepted. Faults
recorded at one edge are taken in this order: bus error, port A, port B.

A store to FAULT_CLEAR with any byte enabled, and allowed by protection,
clears the valid and overflow bits at the end of its M1. FAULT_ADDR and the
other fields of FAULT_INFO keep their values until the next fault is
recorded. A fault recorded at the same edge as a clear is recorded after it
and fills the record.

``l1d_fault`` is high in cycle *c*\ +1 when the record is valid at the end
of cycle *c* and no clear took effect at that edge. It therefore rises in
the cycle after the record fills, and it is low for at least one cycle
after every clear, so each cleared fault gives the cluster one rising edge.

Maintenance
-----------

A store to MAINT_CMD that enables byte 0 starts the command in bits [2:0]
as a blocking operation.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Code
     - Command
     - Effect on each line walked
   * - 0, 4
     - None
     - Completes at once
   * - 1
     - Global writeback
     - A dirty line is written back and stays valid and clean
   * - 2
     - Global invalidate
     - The line becomes invalid and clean. Dirty data is discarded
   * - 3
     - Global writeback-invalidate
     - A dirty line is written back, and the line becomes invalid
   * - 5
     - Block writeback
     - As 1, over the block
   * - 6
     - Block invalidate
     - As 2, over the block
   * - 7
     - Block writeback-invalidate
     - As 3, over the block

The global commands walk sets 0 to *S* - 1, and way 0 before way 1 within a
set. The block commands act on every cached line that overlaps the bytes
from ``MAINT_ADDR & ~3`` to ``(MAINT_ADDR & ~3) + 4*MAINT_COUNT - 1``,
modulo 2\ :sup:`32`, in ascending address order and wrapping past the top
of the address space. A count of 0 touches nothing. A block command finds
the lines through the tags whatever the attribute bits say, so it also
reaches lines of a region whose bit is already clear. Every dirty line that
a writeback command walks becomes one write line, in walk order, behind
every write already queued. Commands 0 and 4 complete two cycles after they
start, at any cache size and whatever writes are queued. Any other command
completes after its walk is done and every write queued before or during
it, its own write lines included, has received its response. At cache size
0 there is nothing to walk, and such a command completes three cycles after
it starts, or later while a write queued before it waits for its response.

Where requests meet in the controller
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Accesses of either port granted in different cycles, to the same
       bytes
     - Take effect in grant order, also when the older one waits for a bank
       or behind a blocking operation
   * - A load and a store of ports A and B granted in one cycle, to the
       same doubleword
     - The order is free. Each takes effect as a whole, so the load returns
       either the old doubleword or the old one with the stored bytes
   * - Two stores of ports A and B granted in one cycle, to one bank
     - Port A's store writes at the end of its M1, and port B's store
       yields and writes at the next edge that no older access claims.
       Where both enable a byte of one doubleword, port B's byte remains
   * - Two loads of ports A and B granted in one cycle, claiming one bank
     - Port A's load is served first, and port B's at a later edge
   * - A store's write edge claimed by an older access
     - The store yields and writes at the first edge that no older access
       claims. A younger load of its doubleword returns the stored bytes
   * - Blocking operations of both ports in one M1
     - The older runs first, and port A's when both were granted in one
       cycle. The other access is cancelled, runs again from C0 afterwards,
       and blocks again only if it still must. A second miss on the line
       just filled hits
   * - A held access and a new access of the other port blocking in one M1
     - The older, which is the held access, runs first
   * - An access granted in the cycle in which a blocking operation is in
       M1, on either port
     - Cancelled, held, and run again after the operation in grant order
   * - Two stores posted at one edge
     - The older is queued first, port A's when both were granted in one
       cycle. With one write buffer entry free, the younger blocks
   * - A store that misses on a line whose victim write line is still
       queued
     - The victim's write line leaves first, and the store's write
       doubleword after it
   * - Writes in the write queue
     - Leave in the order they were created
   * - A fill or uncached load and the posted stores before it
     - The read is requested only after every earlier write has been
       accepted, so it returns their data. The miss's own victim is the
       one write requested after its fill
   * - A store posted after a fill
     - Its write leaves after the fill's read line and victim
   * - A register write and the accesses around it
     - The write takes effect for every access granted after it, port B's
       access of the same grant cycle included, and for none granted
       before it
   * - A read of FAULT_ADDR or FAULT_INFO and a fault of cause 1 to 6 of
       an older access
     - The read returns the record with the fault, because the read runs
       again after the older access has recorded it, or, for causes 5 and
       6, waits behind the blocking load
   * - A read of FAULT_ADDR or FAULT_INFO and a write error (cause 7)
     - No order. The error is recorded when the write's response arrives,
       which can be long after younger accesses. A maintenance command
       other than 0 and 4 waits for every queued write's response, so a read
       after it sees every earlier write error
   * - Faults recorded at one edge
     - Taken in the order bus error, port A, port B. The first fills the
       record if it is empty, and the rest set the overflow bit
   * - A clear and a fault of a younger access
     - The clear is applied first, and the fault fills the record.
       ``l1d_fault`` is low in the cycle after the clear and high from a
       later cycle
   * - Hits of ports A and B on one set in one M1
     - The older access's LRU update first, then the younger's, so port
       B's way ends most recently used when both were granted in one cycle
   * - A store to MAINT_CMD or SIZE and the writes already queued
     - The command's write lines leave behind every write queued before it

Controller reset
----------------

While ``rst_n`` is low, the controller grants nothing, holds ``l1d_stall``
and ``l1d_fault`` low, drives no shared-memory request and holds
``sm_rsp_ready`` low. Because the outputs come from flops, this holds from
the first rising edge with ``rst_n`` low, and a transfer at a rising edge
where ``rst_n`` is low counts on neither side. At the first rising edge with
``rst_n`` high the outputs are still in their reset state. In the next cycle
both grants and ``sm_rsp_ready`` are high, and a request in that cycle is
granted.

Reset clears the valid, dirty and LRU bits, the write buffer, the victim
buffer and the record of outstanding requests. It sets SIZE to 0, every
attribute bit to 0, every protection region to disabled with its bounds at
0, MPU_DEFAULT to read and write allowed, MAINT_ADDR and MAINT_COUNT to 0,
and the fault record to empty. The data and tag RAMs keep their contents.
Posted stores still in the write buffer are lost. Reset also drops every
access in flight: no ``dX_rvalid`` follows the reset for a load granted
before it, and a store granted before the reset that had not yet taken
effect may or may not have written its bank. A store takes effect at the
edge at which it wins its banks (see Pipeline and bank order), so this
applies to a store whose M1 ends at the first rising edge with ``rst_n``
low, and to a store still waiting in a held entry at that edge after losing
its write edge or behind a blocking operation. Every other store granted
before the reset has written its bank or taken its write buffer entry.
Requests outstanding on the shared-memory port at reset are abandoned, and
the shared-memory side must drop them and their responses, because the
controller's count of outstanding requests restarts at zero.

After reset the whole RAM window is the SRAM part. Rows that held cache
lines before the reset keep those bytes, and you should treat them as
undefined.

Software rules
--------------

Clearing an attribute bit does not flush the lines already cached from the
region. Before you clear a bit, run a writeback-invalidate over the region,
because a line left valid would later hit with stale data once the bit is
set again. A block command covers at most 65,535 words, so for a whole
16 MB region a global writeback-invalidate is usually faster.

After a change of SIZE, and after reset, the rows of the SRAM part that
were cache before hold undefined data. Write them before you read them.

Controller cycle diagrams
-------------------------

Each row is one cycle. A request shown with its grant transfers in that
cycle. "Bank at the edge" names the user of a bank at the rising edge that
ends the cycle. Addresses are RAM window offsets at cache size 0 unless
marked external.

Load hits on both ports
~~~~~~~~~~~~~~~~~~~~~~~

Each port loads three doublewords, a0 to a2 on port A and b0 to b2 on port
B. a0 (0x000) and b0 (0x008) are in banks 0 and 1. a1 and b1 are cache hits
on external doublewords 0 and 1 of their lines, claiming banks 0 and 4, and
1 and 5. a2 (0x010) and b2 (0x018) are in banks 2 and 3. No two claims
meet, so nothing stalls.

::

   cycle  da_req  da_gnt  db_req  db_gnt  banks at the edge    da_rvalid  db_rvalid  l1d_stall
     1    1 a0    1       1 b0    1       a0: 0     b0: 1      0          0          0
     2    1 a1    1       1 b1    1       a1: 0, 4  b1: 1, 5   0          0          0
     3    1 a2    1       1 b2    1       a2: 2     b2: 3      1 a0       1 b0       0
     4    0       1       0       1                            1 a1       1 b1       0
     5    0       1       0       1                            1 a2       1 b2       0

Bank conflict
~~~~~~~~~~~~~

Both ports load from bank 3 in cycle 1, port A from 0x018 and port B from
0x058. Port A's load is older and reads at the edge. Port B's load waits,
runs C0 again in cycle 2, and returns one cycle late. Port B's grant is low
in cycle 2, so its next load (0x060, bank 4) transfers in cycle 3.

::

   cycle  da_req     da_gnt  db_req     db_gnt  bank 3 at the edge  da_rvalid  db_rvalid
     1    1 0x018    1       1 0x058    1       A load 0x018        0          0
     2    0          1       1 0x060    0       B load 0x058        0          0
     3    0          1       1 0x060    1                           1 0x018    0
     4    0          1       0          1                           0          1 0x058
     5    0          1       0          1                           0          1 0x060

Store yielding its write edge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both ports store to bank 3 in cycle 1, port A to 0x018 and port B to 0x058,
and port B loads 0x058 in cycle 2. Both stores and the load claim bank 3 at
the edge that ends cycle 2. Port A's store is the oldest and writes. Port
B's store yields and writes at the next edge, ahead of the younger load,
which therefore returns the bytes just stored. Port B's grant is low while
its store or load waits. Port A's load of 0x020 (bank 4) is not affected.

::

   cycle  da_req        da_gnt  db_req        db_gnt  bank 3 at the edge  da_rvalid  db_rvalid
     1    1 st 0x018    1       1 st 0x058    1                           0          0
     2    1 ld 0x020    1       1 ld 0x058    1       A store 0x018       0          0
     3    0             1       0             0       B store 0x058       0          0
     4    0             1       0             0       B load 0x058        1 0x020    0
     5    0             1       0             1                           0          0
     6    0             1       0             1                           0          1 0x058

Load miss with a dirty victim
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Port A loads the cacheable external doubleword X in cycle 1, and port B
loads s0 from the SRAM part in the same cycle. X misses, and the way that
the LRU bit names holds the dirty line V. Both ports are granted again in
cycle 2 (a1 and b1). s0 is younger than X because port A comes first in one
cycle, so s0, a1 and b1 are all cancelled and held. The write queue is empty
when the miss runs, so the fill is requested at once, followed by the
victim's write line. X returns from the first fill beat.

The rows from cycle 3 on are an example. Their number depends on the
shared-memory side and on the controller's sequencing. What is specified is
that ``l1d_stall`` rises and the grants fall in cycle 3, the order of the
requests, the return of X no later than the cycle after completion, the
replay in grant order, and that the grants rise only after the last held
access has passed C0.

::

   cycle  da_gnt  db_gnt  l1d_stall  request accepted      response accepted    dX_rvalid     note
     1    1 X     1 s0    0                                                                   C0 of X and s0
     2    1 a1    1 b1    0                                                                   X misses in M1
     3    0       0       1                                                                   s0, a1, b1 held, V read
     4    0       0       1          read line X
     5    0       0       1          write line V, beat 0
     6    0       0       1          write line V, beat 1
     7    0       0       1          write line V, beat 2
     8    0       0       1          write line V, beat 3
     9    0       0       1                                read line X, beat 0
    10    0       0       1                                read line X, beat 1
    11    0       0       1                                read line X, beat 2  A: X
    12    0       0       1                                read line X, beat 3
    13    0       0       1                                write line V                       line X valid, done
    14    0       0       0                                                                   a1 and s0 in C0
    15    0       0       0                                                                   b1 in C0
    16    1       1       0                                                     A: a1, B: s0
    17    1       1       0                                                     B: b1
