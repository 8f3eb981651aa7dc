=============
Design review
=============

The plan of the cluster was reviewed twice before design work, by reviewers
who had only the requirements and the plan. Each row below is a case that
they showed failing on the plan, the fix that the plan and the specification
now carry, and the test or run that covers it. A test named here is a
``+TEST`` name of the top-level testbench (``make test``) unless it says
otherwise. A name in the form ``make X`` is a make target.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A taken branch at the end of a fetch packet with five full delay-slot packets behind it and program-memory waits. Targets sent ahead of the delay slots on the in-order fetch channel either starve the delay slots, land ahead of them, or fill the buffer and deadlock
     - serious
     - Stream-tagged fetch buffer and requests, two entries reserved for the oldest pending target and two kept for the current stream, PC-relative targets requested from DP, two expanded packets per stream in PX
     - ``branch_full_slots`` (seeds 1, 2), ``consecutive_branches``, ``branch_full_buffer``; the kernels of ``make fir``, ``make matvec`` and ``make cfir`` with zero-wait and random-wait program memory
   * - 2
     - An interrupt in the delay slots of a branch. The return restores the queue, but fetch only requests targets of branches it saw issue, so the target is never fetched
     - serious
     - Fetch takes its target requests from the branch-queue entries, whether pushed at issue or restored by a return
     - ``irq_branch_one``, ``irq_branch_two``, ``irq_branch_five``
   * - 3
     - An interrupt between delay slots 4 and 5. DP builds packets two cycles ahead, so a queue restored when the return lands is too late, and the fall-through packet issues before the target
     - serious
     - The queue is kept in DP's frame. The saved queue is the one relative to the boundary packet, installed when DP builds the packet at the return address
     - ``irq_branch_one``, ``irq_branch_two``, ``irq_branch_five``, which check the cycle in which each target issues
   * - 4
     - An MVC clearing GIE meets an interrupt recognized with the old GIE, and both write PGIE at one edge, so a nested handler can return with GIE set forever. The same for an MVC in a return's fifth delay slot and for ICR against an edge
     - serious
     - Hardware updates of GIE, PGIE and NMIE win over a same-cycle MVC, sticky bits are ORed, an edge wins over a clear. Recognition reads the enables in the boundary cycle (see second review, case 6)
     - ``irq_csr_edge``, ``irq_icr_edge``, ``irq_return_mvc``
   * - 5
     - An illegal packet and an NMI reach one boundary; both use NRP
     - minor
     - The interrupt is taken, and the packet is checked again after the return
     - ``irq_illegal_nmi``, ``irq_illegal_int4``
   * - 6
     - A circular block of 2 or 4 bytes with a doubleword access wraps twice
     - minor
     - Blocks are at least 8 bytes; smaller encodings act as 8
     - ``circular_straddle`` (seeds 1, 2), ``random_fp_circular`` (seeds 1 to 3); the ``ldst`` unit testbench draws every block-size encoding
   * - 7
     - A branch issued in the delay slots of B IRP is lost or shares an age with the restored queue
     - minor
     - A taken branch while a return is in flight is a return-conflict exception
     - ``irq_return_conflict``, ``random_illegal`` (seeds 1, 2)
   * - 8
     - A 128-bit .M src2 marked as a cross-path operand is wider than the 64-bit path
     - minor
     - An undefined encoding
     - ``firs4_cross``, ``encodings`` (MPYR8 and FMPY4 with x); the ``mul`` unit testbench decodes every .M opcode with random fields
   * - 9
     - An irq line held high through reset sets its flag in the first cycle after reset
     - minor
     - The edge detectors load the line level during reset
     - ``irq_reset_levels``; the ``ctrl`` unit testbench
   * - 10
     - ``[A0] ADD || [!A0] SUB`` to one register is flagged as a collision for either value of A0, and so are complementary branches
     - serious
     - Collisions count only writes whose predicate is true, applied in E1; the latency tracker records only true writes
     - ``predicate_pairs``; the ``ctrl`` unit testbench
   * - 11
     - The 64-tap FIR needs all four .L/.S units for accumulation, more registers than exist, and gets 28.4 MACs per cycle
     - serious
     - Accumulating .M forms that read the destination in E4, a sliding FIR window, reversed tap order
     - ``make fir``; ``m_acc_chain`` (seeds 1, 2)
   * - 12
     - The complex binary32 FIR needs 34 registers per side, or gives 6 multiplies per cycle
     - serious
     - Products signed for one add, four accumulation chains of pairs on .S
     - ``make cfir``
   * - 13
     - DP with extraction, routing and every check in one stage is about 4.1 ns
     - serious
     - DP keeps only a routing decode of each window slot, full decode and the tracker check move to DC, predicate-aware collision and annulment to E1
     - ``make synth``: the DP group has +6.5 ps and the DC group +231.4 ps of slack with ideal clocks before buffering
   * - 14
     - Writing the file and bypassing into DC in the cycle of the result puts about 2.5 ns in one stage
     - serious
     - Results are registered at the end of E_L and written one cycle later, bypass from result registers into DC, late select at the start of E1
     - ``bypass``, ``m_bypass``, ``fp_bypass``; the ``rf`` unit testbench (every write port at distances 1 to 5)
   * - 15
     - The stall tree from l1d_stall and the grants at 40% input delay is about 2.6 ns
     - minor
     - Grants and l1d_stall come from flops in the memory, at 25% input delay
     - ``make synth``: the stall-tree group (grants and l1d_stall to every enable) has +123 ps of slack with ideal clocks before buffering
   * - 16
     - A register-target branch whose target spans two fetch packets stalls a cycle, and loops shorter than six packets need two fetches per cycle
     - minor
     - PC-relative targets are requested from DP; short loops stall but stay correct, and the specification says so
     - ``loop_one``, ``loop_three``, each with random and zero-wait program memory; the stall counts are printed

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A return lands on an illegal packet. GIE was to be restored when that packet issues, but it never issues, so maskable interrupts stay off after the exception handler returns
     - serious
     - The return restores GIE (or sets NMIE) when its target packet reaches the E1 boundary, even if it is annulled there, before an entry at that boundary
     - ``irq_return_illegal``
   * - 2
     - A banked memory that queues a bank conflict after the grant serves a later load on the other port first, and the load reads stale data. Only per-port order was specified
     - serious
     - Accesses take effect in grant-cycle order across both ports; only same-cycle order is free. The data-memory model queues conflicts after grant under that rule
     - ``dport_order`` (seeds 1, 2), with the data-memory model queuing bank conflicts after the grant
   * - 3
     - NMI entry either leaves GIE set, so a maskable handler runs before the NMI handler, or copies GIE to PGIE and loses the interrupted state
     - serious
     - NMI and exception entry change only NMIE; maskable interrupts need GIE and NMIE
     - ``irq_nmi_priority``
   * - 4
     - An interrupt between an accumulating .M instruction and a latency-1 write of its destination changes the result
     - serious
     - Such a write in either of the two packets after the accumulating instruction is a write collision
     - ``m_acc_collision``; the ``ctrl`` unit testbench
   * - 5
     - Nothing said who clears an interrupt flag on entry, so handlers either loop or lose a second edge
     - serious
     - Entry clears the taken flag, NMI included, and a same-cycle edge wins; handlers need not write ICR
     - ``irq_illegal_nmi``, ``irq_illegal_int4``
   * - 6
     - Control-register writes block recognition one cycle each, so a run of them pushes interrupt latency past 16 cycles without bound
     - serious
     - No block for control-register writes; the flags and enables are read in the boundary cycle after earlier writes are in effect
     - ``irq_ctl_run``, ``irq_latency``

Review of the rebuilt front end and the timing changes
======================================================

After the first synthesis the front end was rebuilt around expanded canonical
words, a multiplexed eight-slot window and full decode in DC, and the .M tile,
reset and sticky-flag paths were changed. The revised plan was reviewed in the
same way, and the rows below continue the numbering of the first review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A loop of six full fetch packets with its branch in the first, at zero wait. If the target and its next three packets are requested before the current stream, the branch's last delay-slot packet arrives three cycles late and every pass costs nine cycles
     - serious
     - Requests go in the order DP uses them: the current stream first while it holds fewer packets ahead of DP than the oldest branch has cycles left, then the target. Both budgets now count execute packets (row 53)
     - ``fe_full_loops`` (loops of 6, 7, 8 and 12 full packets, no stall cycle allowed), ``fe_switch_full_rate``; the fetch stall counts of ``make fir``, ``make matvec`` and ``make cfir``
   * - 18
     - A signed 17x17 tile left in carry-save form adds to its product only modulo its width, so a product built from tiles at different weights (32x32 words, 64-bit products, binary32 significands) gains 2\ :sup:`34` inside the kept bits
     - serious
     - Each tile keeps its carry-out columns and leaves its sign-extension constants out, and E3 adds one constant per result and mode
     - ``m_wrap`` (32x32 signed, unsigned, mixed, high word and 64-bit forms, the 16-bit forms, FMPY4 in every rounding mode and FCMPY); the wrap cases of the ``mul`` unit testbench
   * - 19
     - An execute packet takes the last slot of one expanded packet and all seven slots of a header packet with no compact word. The second position is exhausted but still held, so the window cannot move past it, and with a second such packet DP waits forever
     - serious
     - A header whose layout marks no compact word is an undefined encoding and gives eight undefined slots, so every expanded packet has at least eight slots and a packet never reaches past the second position
     - ``random_layouts`` (every layout value from 1 to 127, seeds 1 to 3), ``random_illegal_header`` (seeds 1 to 3), ``fe_zero_layout``
   * - 20
     - With sticky flags ORed from registered events, an MVC in the cycle the flagged result lands reads the flag one cycle late, and an MVC clear there is overridden
     - minor
     - The specification states that LMR.SATF and the FPCR flags land one cycle after their result, and the reference model follows it
     - ``flag_timing`` (random and zero-wait memories), with an MVC read and clear of LMR and FPCR in each cycle from *t+L-1* to *t+L+2* around ADDV, SUBV, FADD2, MPYR8 and DOTP4
   * - 21
     - With every output driven from a flop, a request or response can complete at the first rising edge with ``rst_n`` low, and a program-memory response accepted there returns after reset as if it were the reset vector's packet
     - minor
     - The memories share ``rst_n``, and a transfer at an edge where it is low counts on neither side; the specification says so
     - ``fe_reset_edge``, which requires a fetch request, a fetch response and a data grant at the first low edge of a reset

Review of the L1 data memory controller plan
============================================

The plan of ``fdsp_l1d`` was reviewed in the same way, against the
requirements and the data-port section of this specification. RAM window
offsets 0x018, 0x058 and 0x098, used in the cases below, all lie in bank 3.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - Bank users ranked by kind, with M1 store writes first, then waiting accesses, then new ones. B stores to 0x098 in cycle *t*-1. In *t*, A loads 0x018 and loses bank 3 to that store, and B stores to 0x058. In *t*\ +1 the store from *t* outranks the waiting load, and B stores N to 0x018. That store outranks the load at the next edge too, so the load granted in *t* returns N from an access granted in *t*\ +1
     - serious
     - Every access carries its grant order, and the oldest claimant of a bank wins. A store claims the edge at the end of its M1 and yields it to any older access, keeping its data until it writes
     - ``l1d_review_22`` (this sequence), random same-bank mixes ``l1d_sram_random_s1`` and ``_s2``, and the protocol models' kind-ranked variant (``make model-fault FAULT=KIND_RANKED``)
   * - 23
     - Both ports miss in one M1 on a cached loop that crosses into a new line, and both ports were granted again in the next cycle. A's miss runs, and B has a missed load and a cancelled access for one replay register, so one is lost and the cluster waits forever in E5
     - serious
     - Each port has two held entries. Blocking operations run one at a time in grant order, every younger access is cancelled and held, and the held accesses run again in grant order before the grants rise
     - ``l1d_review_23``, ``l1d_corner_both_miss``, ``l1d_protocol_two_held``, and the protocol models' single-entry variant
   * - 24
     - The write buffer is full. In *t*, A loads from bank 2 of the RAM window and B loads the uncached address X, losing bank 2. In *t*\ +1, A stores N to X. Both block in the same M1, and with port A first the store is posted ahead of B's read, so B returns N although it was granted earlier
     - serious
     - Blocking operations met in one M1 run in grant order. Port A goes first only within a pair granted in the same cycle
     - ``l1d_review_24`` (this sequence with the write buffer held full)
   * - 25
     - Region 0x80 is cacheable and line 0x8000_0000 is valid. Software writes the line back, clears the attribute bit and stores N there. Either the store is posted and the stale line hits once the bit is set again, or the store hits the line and an uncached load or another core never sees N
     - serious
     - Uncacheable accesses ignore the tags. Software must run a block writeback-invalidate over a region before it clears the region's bit, and the specification says so
     - ``l1d_review_25`` and ``l1d_corner_attr_clear``
   * - 26
     - A miss evicts dirty line V, and the victim write is queued behind the fill request. The stall ends with the last fill beat, and a store that misses on V is posted and leaves ahead of the victim write, which then overwrites it with stale data
     - serious
     - Writes leave in the order they were created, from one queue of write-buffer entries and victim lines. A victim is older than every store posted after its miss
     - ``l1d_review_26``, ``l1d_corner_dirty_victim``, and the protocol models' variant with the victim outside the queue
   * - 27
     - The planned proof property, exactly once and in grant order per port, holds for every failing case above, because they break the order across the ports
     - minor
     - The property is grant order of memory effects across both ports, with only a same-cycle A and B pair free
     - The bank scheduling checker's grant-order assertions in every controller test, and ``l1d_review_27``. The formal proof of the property is not yet written
   * - 28
     - The throughput target of no stall while the ports use different banks ignores that a store claims its bank one edge after its grant and that an external load claims banks *k* and *k* XOR 4, so cached loads of doubleword *k* on A and *k*\ +4 on B conflict in every cycle
     - minor
     - The target states the claim rule it holds under
     - ``l1d_targets_stream`` (no stall under the claim rule), ``l1d_targets_conflict`` (one cycle per conflict) and ``l1d_review_28``
   * - 29
     - The plan gives no input delay for the ``dX_*`` requests. Taken as the complement of the cluster's 30% output delay, it leaves C0 about 0.7 ns instead of 1.7 ns
     - minor
     - The controller's constraints give those inputs 30% of the period, and the cluster's constraints give its data-port outputs a matching 70% output delay, which they meet because they come from flops. Grants and ``l1d_stall`` get 75% and the load data 70%
     - ``l1d_review_29`` checks that grants and stall ignore the inputs of their cycle. Synthesis and layout of the controller with these constraints are not yet run

Review of the controller's revised ordering rules
=================================================

While the controller was built, its ordering rules grew: line state, the write queue, the
registers and the fault record are kept in grant order by cancelling younger accesses in M1. Those
rules were reviewed in the same way, against the requirements and the controller's chapter of the
specification alone. RAM window offsets 0x000, 0x008 and 0x018 lie in banks 0, 1 and 3.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - In *t*, A writes MPU_DEFAULT and B loads 0x000. In *t*\ +1, B loads 0x008. The register write cancels B's first load in M1, and no listed rule cancels the second, so B returns the two doublewords in the wrong order
     - serious
     - An access in M1 is cancelled whenever an older access of its own port waits in a held entry, so each port returns its loads in grant order
     - ``l1d_review2_port_order``
   * - 31
     - In *t*, A writes MPU_DEFAULT and B stores N to 0x018. In *t*\ +1, A stores M to 0x018. B's store is cancelled in M1 and claims bank 3 only at the end of its next M1, so A's younger store writes first and N overwrites M
     - serious
     - A store cancelled in M1 still claims its banks at that edge, and every access in a held entry keeps claiming its banks at every edge until it takes effect
     - ``l1d_review2_cancelled_store``
   * - 32
     - Two external store hits to doubleword 3 of two lines, granted in one cycle, meet on banks 3 and 7. Port B's store waits, and the next external hits of both ports, which meet on no bank, are cancelled behind it and return two cycles late
     - serious
     - The cancellation keeps line state and the write queue in grant order. Narrowed to one set alone, it would let writes of different lines leave out of grant order, so it is narrowed to accesses that meet on a set or at the shared-memory port (see 47)
     - ``l1d_review2_conflict_external`` checks the delays against the claim rule
   * - 33
     - The rule for two accesses of one M1 could be read so that a FAULT_INFO read beside an older faulting access is not cancelled and returns the record without the fault
     - minor
     - The rule now names a register read behind an older fault
     - ``l1d_review2_fault_read``
   * - 34
     - The text did not say whether an access running C0 again counts as waiting in a held entry, which decides whether a permission write of the other port may pass it
     - minor
     - An access counts as waiting from the edge at which it is held until it passes C0 again, or for a store until it takes effect
     - ``l1d_review2_held_register``
   * - 35
     - The latency paragraph and the first throughput target left out the delays that the cancellations add
     - minor
     - Both now name them
     - Text only
   * - 36
     - The table promised that a fault-record read returns every older fault, which cannot hold for a write error that is recorded when its response arrives
     - minor
     - The row is limited to causes 1 to 6, and a second row states that write errors have no order against later accesses except behind a maintenance command
     - Not covered by a test
   * - 37
     - By the completion table, a failed fill never completes, because the line is left invalid
     - minor
     - A failed fill completes when its last beat has been accepted
     - ``l1d_corner_errors``, ``l1d_errors_random_s1`` and ``_s2``
   * - 38
     - A store that finds the write buffer full is found at the edge it wins, which can be after its M1, so "when M1 finds a blocking operation in cycle *c*" gave no cycle
     - minor
     - The specification defines the cycle for a store that yielded and what is cancelled then
     - ``l1d_review2_wbuf_yield``
   * - 39
     - The reset section did not say what happens to a load in flight or a store waiting for its edge
     - minor
     - No load data follows a reset for a load granted before it, and a store that had not taken effect may or may not have written
     - ``l1d_review2_reset_inflight``

Controller against its plan
===========================

A reading of the controller against its plan, and the run of the cluster on it, found the cases
below. They are numbered from 47, because 40 to 46 belong to the review of the shared-memory
controller's plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 47
     - The case of 32 against the plan's target, which states that a bank conflict delays only the younger access by one cycle and covers cache hits as well. The next hits of both ports, of other sets and other banks than the held store, are cancelled behind it and return 2 and 3 cycles late
     - minor
     - An external access is cancelled behind an older held or waiting one only where the two meet: the same set index, or a younger miss, post or uncached access behind an older load, cancelled store or posted store. The pipeline model checks that line state of one set and the shared-memory port follow grant order, and a model variant without the set condition fails
     - ``l1d_review2_conflict_external`` against the claim rule, ``l1d_conflict_same_set``, ``l1d_conflict_port_order``, ``l1d_conflict_same_m1``, ``make model``, ``make model-fault FAULT=ORDER_IGNORES_SET``
   * - 48
     - Two transfers of one doubleword granted in one cycle take effect in either order, each as a whole, but the testbench took each byte of such a load from either order, so a torn doubleword (old low half, new high half) passed
     - minor
     - The reference model accepts only the whole old or the whole new doubleword for a load beside a same-cycle store of it
     - ``l1d_review3_pair_sram``, ``l1d_review3_pair_hit``, ``l1d_review3_pair_posted``, ``l1d_review3_pair_random_s1`` and ``_s2``, and every random test
   * - 49
     - A bus error and a port fault recorded at one edge were never tested, so the order bus error, port A, port B was unchecked
     - minor
     - None needed in the design. A directed test lands a write error response at the edge of a protection fault of each port
     - ``l1d_review3_fault_edge``
   * - 50
     - That no access in flight is 8 or more grant cycles old, which the 4-bit grant sequence needs, and that a held access takes effect within a bound while no blocking operation is pending, rested on argument
     - minor
     - Bounded formal checks at a small size, and the same properties bound into the controller tests. The bound is 7 cycles after the grant or after ``l1d_stall`` falls
     - ``make formal`` (jobs ``l1d_core.age`` and ``l1d_core.bound``, each to depth 17)
   * - 51
     - The cluster's chapter counted every grant at an edge with ``rst_n`` high as a store that takes effect, while the controller's may lose a granted store that has not yet written at a reset, so a cluster test on the controller failed after a reset
     - minor
     - The cluster's chapter now leaves such a store to the data memory's own rule, and the system testbench accepts the old or the new bytes of a store that a reset leaves free
     - ``sys_reset_sram_s400``, ``_s408`` and ``_s410``
   * - 52
     - The controller's constraints asked the cluster for a 70% output delay on its data requests, while the cluster's constraints and chapter gave every output 30%
     - minor
     - The cluster's constraints and chapter give the data requests 70%
     - ``make synth`` and ``make pnr`` of the cluster

Review of the fetch request order in execute packets
====================================================

The fetch unit's two budgets were rebuilt to count execute packets instead of
fetch packets. The new rules were reviewed in the same way, against the
requirements, the specification and the plan of the change, with a
cycle-level model of the plan. The rules as built were then run on that model
again, with the plain and compact placements of the loop-rate tests, larger
loops and 9,515 random loops of 6 to 24 packets at zero wait, and random
programs with waits and redirects for order, exactly-once dispatch and
deadlock. The model is not part of the repository.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 53
     - A loop of six packets of seven 32-bit instructions from 0x20020 at zero wait, the body in six fetch packets. The current stream stops once it holds as many fetch packets as the target has cycles left, so the fetch packet with the end of the last delay slot comes only through the starved path, and an iteration takes 11 cycles instead of 6. 57 of 128 such placements were slower than the rate
     - serious
     - Each stream counts the ends of its execute packets: the arrived fetch packets' ends from the stream's start slot, one for each outstanding request but the first, less the packets DP has taken. The current stream is requested while its count is below the target's cycles left. The specification states the rate of such loops under Branches
     - ``loop_rate_n6``, ``_n7``, ``_n9`` and ``_n12``, ``loop_rate_compact_n6``, ``_n7`` and ``_n9``, ``loop_rate_aligned``
   * - 54
     - A loop of seven packets of seven instructions from word 2 of its fetch packet. The target, held to four packets, leaves a cycle without a request before the switch, and the fetch packets that the new current stream still needs then meet the next target's first request. An iteration takes 8 cycles against 7
     - serious
     - The target is requested until its count covers five packets
     - ``loop_rate_n7`` and ``_n9``
   * - 55
     - A loop of six packets of seven instructions from word 5 or 6. An outstanding fetch packet counts as one end but holds two, so in the target's start cycle the current stream requests the fetch packet past the loop's end and the target's first request slips a cycle. An iteration takes 7 cycles against 6
     - serious
     - A response counts in the cycle it is on the port. The first request of a target that starts past word 0 goes ahead of a current-stream request that the count asks for by one end only; where the current stream needs that fetch packet after all, the loop lies in one more fetch packet than it has packets
     - ``loop_rate_n6`` and ``_n7``
   * - 56
     - A NOP n counts as one end but covers n issue cycles, so in a loop with a NOP 2 among its delay slots the current stream requests past the loop's end and an iteration takes 8 cycles against 7
     - minor
     - None. The rate of the specification leaves out loops with a multi-cycle NOP, and such a loop runs correctly
     - Not covered by a test, listed under Known issues in the README
   * - 57
     - A response to a request of a dropped stream, counted for the stream's next instance, makes a new target's count jump, and its target issues four cycles late
     - minor
     - A response to a dropped request changes no count, and a drop clears the count ahead of any update in the same cycle
     - The count bound of the fetch checker in every cluster test, ``fe_s1`` and ``fe_s2``
   * - 58
     - The plan argued that an outstanding fetch packet holds at least one end because a fetch packet has at least seven slots. With seven slots an eight-slot packet could span it
     - minor
     - The argument rests on eight slots, which every fetch packet has: eight 32-bit words, or a header with seven words of which at least one is compact
     - None needed, an argument only
   * - 59
     - A loop whose branch targets the header word of the fetch packet before its body fetches that fetch packet in every iteration too, so no order of requests meets max(N, F) when F counts only the fetch packets that hold slots
     - minor
     - The specification counts F from the fetch packet that holds the target address
     - Not covered by a test, listed under Known issues in the README
   * - 60
     - A loop of sixteen packets of 1 to 8 slots with mixed compact words from word 5, branch in its eleventh packet. With no target pending the current stream fills its six entries with code past the loop's end, the target has only its two reserved entries when the branch comes, and an iteration takes 17 cycles against 16. 16 of 4,705 random loops of 8 to 24 packets missed the rate this way in the model of the rules as built
     - serious
     - Without a target the current stream is requested only while its count is below sixteen packets
     - ``loop_rate_directed_n16``, three of whose four layouts take 17 cycles an iteration without the bound
   * - 61
     - A count that reads high, planted in the model, hung the front end in 34 of 76 runs, because the starved path waits for a zero count
     - minor
     - The starved path also fires after two starved cycles with nothing requested, so a wrong count costs cycles and never hangs
     - The count bound of the fetch checker; the planted count in the model only
