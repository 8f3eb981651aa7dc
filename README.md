# Francolin-DSP execute cluster and L1 data memory controller

`fdsp_cluster` is the execute cluster of an eight-issue VLIW vector DSP core. It fetches 256-bit
fetch packets, expands compact instructions, and issues one execute packet of up to eight
instructions per cycle to two datapaths of four units each. The pipeline is exposed: every result
lands at a fixed latency, counted in unstalled cycles, and the hardware never interlocks on data.

```
            L1 program memory (valid/ready)
                       |
              +--------v--------+
              | fetch  PG PR    |  8-entry stream-tagged buffer
              | expand PX       |  header decode, compact expansion
              +--------+--------+
                       |  slot windows
              +--------v--------+        +---------------------+
              | dispatch DP     |<------>| pipeline control    |
              +--------+--------+        | stall, tracker,     |
                       |  execute packet | branch queue, CSRs, |
     +-----------------+---------------+ | exceptions, irq     |
     | operand routing DC/E1, cross    | +---------------------+
     +--+------+------+------+---------+
        |      |      |      |                side B mirrors side A
     +--v-+ +--v-+ +--v-+ +--v-+
     | .L | | .S | | .M | | .D |--> load/store queue --> data port A
     +--+-+ +--+-+ +--+-+ +--+-+
        +------+------+------+--> register file A (32 x 32 flops)
```

The specification, written as a user guide, is [doc/interface.rst](doc/interface.rst): ports,
protocols, pipeline, the instruction set and its encoding, control registers, exceptions, and
every place where requests meet. [doc/design_review.rst](doc/design_review.rst) lists the cases
found in the reviews of the plan and what covers each. Software sees the control registers
through [sw/fdsp_regs.h](sw/fdsp_regs.h).

The repository also holds `fdsp_l1d`, the L1 data memory controller behind the cluster's two data
ports, and a system testbench that runs the cluster on the controller. The controller's release is
described under L1 data memory controller below.

## Release 1.0

This is release 1.0 of `fdsp_cluster`. It contains every feature listed below: the RTL in `rtl/`
with its file lists, the specification, the register header, the testbench with its reference
model and tests, the formal proofs, the synthesis constraints in `syn/` and the layout settings in
`pnr/`. No test of the release failed, and no data corruption or hang is known. Two seeds of
`random_flow_irq` added since fail on the test's own minimum of interrupts and are listed in
`dv/known_failures.txt`.

Since the release the binary32 rounding helpers moved into the package, which left the elaborated
netlist as it was, as compared by hand after elaboration. The cluster's constraints give the
data-port requests an output delay of 70% of the period, to match the controller's input delay.
The fetch unit counts the execute packets that each stream holds by their ends, where it counted
fetch packets, so that loops of six or more packets run at the rate that the specification now
states. The figures under Measured results come from `make synth`, `make pnr` and `make kernels`
on the RTL as it now stands, and from the last run of `.ci/run` on this repository. The known
issues at the end are the synthesis path groups that miss the clock before repair, the
throughput with random-wait program memory, and the limits of the checks.

## Features

- Fetch of 256-bit fetch packets over valid/ready with any number of wait states, every port
  driven from a flop, an eight-entry stream-tagged fetch buffer, and requests in the order
  dispatch uses them. Each stream counts the execute packets it holds by their ends: the current
  stream is requested until they cover the cycles left before the oldest branch's target, then
  the target until it holds five. A loop of six or more packets takes max(N, F) cycles an
  iteration at zero wait, N being its packets and F its fetch packets.
- Two expanded fetch packets of canonical 32-bit words per stream, an eight-slot dispatch window
  read through one multiplexer per position, a stream switch by selection, and full decode of
  each unit slot in DC.
- Fetch-packet headers with 16-bit compact instructions (up to 14 instructions in a fetch packet),
  and execute packets that span two fetch packets.
- Dispatch of one execute packet of up to eight instructions per cycle, multi-cycle NOP, and
  precise exceptions for undefined encodings, unit conflicts, cross-path conflicts, write
  collisions (predicate aware, against writes in flight) and return conflicts.
- Two register files of 32 x 32 flops with single, pair and quad reads and seven write ports each,
  bypass from the result registers, a late select in E1 decided in DC, and one 64-bit cross path
  each way.
- .L and .S units: 32-bit scalar instructions, 8-, 16- and 32-bit lane instructions in saturating
  or wrapping lane mode with a sticky saturation flag, pack and unpack (including the rounding,
  saturating pack), bit fields, and a four-stage binary32 pipe (two-lane add and subtract,
  int32 conversions) with all IEEE 754 rounding modes, subnormals and sticky flags, which land
  one cycle after their result.
- .S branches (PC-relative, register, `B IRP`, `B NRP`) with five delay slots and up to five
  branches in flight, `MVK`, `MVKH` and `MVC`.
- .M units of sixteen shared 17x17 Booth tiles in four stages, each tile leaving its product in
  carry-save form for one carry-propagate add per result in E3: 16x16 multiplies, dot products, the
  sliding-window FIR step, complex multiplies, the 1x2 by 2x2 complex matrix product, 32x32
  multiplies, four binary32 multiplies and the binary32 complex multiply, with accumulating forms
  that chain in consecutive cycles.
- .D units and load/store queues: scaled register or constant offsets, pre- and post-modify,
  byte to doubleword accesses, aligned and non-aligned forms split into two transfers, circular
  addressing with two programmable block sizes, grants taken in stall cycles without loss or
  repeat, and load alignment and extension in E5.
- Twelve maskable interrupts and NMI with a vector-table base, saved branch-queue state for the
  return from inside delay slots, and software nesting.

## Building and testing

You need Verilator 5.052, slang, Yosys with SymbiYosys and eqy, Python 3 with NumPy and
softfloatpy, and the team tools listed in [tools/README.rst](tools/README.rst), which also says
which tool runs each step. `.ci/run` installs what is missing and runs the CI command:

```
make lint elab kernels coverage formal mutants test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped builds of the cluster and the controller, with and without the bound checkers, and the controller with its RAM macros; both register headers compiled as C99 and C++ |
| `make elab` | Synthesis reads the whole design and must find no latch, loop, undriven or multiply driven net |
| `make test` | Every unit and cluster test of `dv/tests.mk`, every controller test of `dv/l1d/tests*.mk` and every system test of `dv/sys/tests.mk` in the simulator and in Verilator; ends with `N passed, M failed` |
| `make kernels` | The FIR, matrix-vector and complex binary32 FIR kernels (`make fir`, `make matvec`, `make cfir`), checked against generated results, with their throughput beside the requirement |
| `make coverage` | Line and branch coverage of the cluster's `rtl/` files over the cluster tests and of the controller's files over every controller test, each held to 90% before and after the exclusions of `dv/coverage_waivers.txt` and `dv/l1d/coverage_waivers.txt`, and the cover points of `dv/tb/fdsp_cover.sv` and `dv/l1d/fdsp_l1d_cover.sv`; `make coverage_l1d` runs the controller's part alone |
| `make formal` | SymbiYosys proofs of `formal/` for both blocks, and the same properties bound into cluster and controller tests in the simulator |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test, or compared with the design after elaboration where its row names an equivalence proof |

Outside CI you can run `make synth`, which synthesizes the cluster at the slow corner and
reports the worst path of each pipeline stage into `build/synth/`, with the cells and flops of
the front end (`u_fetch`, `u_expand` and `u_dispatch`) beside those of the whole cluster. You can
then run `make pnr`, which lays the cluster out (see Layout below). Both targets work on the block
that `BLOCK` names, the cluster by default, so `make synth BLOCK=fdsp_l1d` and
`make pnr BLOCK=fdsp_l1d` do the same for the controller, in `build/l1d/` (see Synthesis and
layout of the controller below).

`make stress` runs one cluster test over many seeds in Verilator or the simulator, for example
`make -j2 stress STRESS_TEST=reset_placed STRESS_SEEDS="$(seq 100 199)" STRESS_ARGS=+RESETS=8`.
The random tests take their length from `+PACKETS` or `+BLOCKS`, the generator's mix from
`+BRANCH_PERCENT`, `+NOP_PERCENT`, `+CHAIN_PERCENT` and `+SHARED_PERCENT`, and the memory models'
random profile from `+GRANT_A_PERCENT`, `+GRANT_B_PERCENT`, `+STALL_PERCENT`, `+DATA_MAX_WAIT`,
`+GRANT_HOLD_PERCENT`, `+GRANT_HOLD_MAX`, `+READY_PERCENT`, `+FETCH_MIN_WAIT` and
`+FETCH_MAX_WAIT`. With `+FETCH_WAIT_FROM_REQUEST` each program-memory wait runs from its own
request instead of from the response before it. A random program must stay below about 1,500 packets, because main then
reaches the exception handler at 0x7000, and the program builder stops the run.

By default the generator branches only to the packet right after the delay slots. With
`+FREE_BRANCHES=1` it branches forward to any of the next 40 execute packets and backward to its
own packet or any of the 48 before it, including packets in header fetch packets and packets that
span two fetch packets. Backward branches are predicated on B2, which starts at `+FUEL` (24) and
is decremented in the same packet, so at most that many are taken. `+BACKWARD_PERCENT` sets their
share of the branches. Header packets hold forward branches, 32-bit ones and compact ones under
a random header predicate, and backward 32-bit branches with the decrement in the next body
word. Circular accesses cannot be combined with the option.

The `random_flow` test turns the option on and mixes plain and header packets with three more
kinds of step, each drawn with its own chance in percent:

| Step | Plusarg and default | What it places |
|---|---|---|
| Register branch | `+REGISTER_PERCENT=4` | MVK and MVKH of a target into A25 in two packets that are never targets, then `B` on A25 from .S1 or across from .S2, forward or backward |
| Return | `+RETURN_PERCENT=1` | After a drain, NRP from A25 and NRQS from the zero in A26, then `B NRP` to a forward target with no branch in its delay slots |
| Measured loop | `+LOOP_PERCENT=1` | After a drain, 12 to 20 straight packets and a branch with its delay slots between two marks, run three or four times on a count in B2 while B26 keeps the fuel |

With zero-wait memories (`+FETCH_WAIT=zero +DATA_WAIT=zero`) `random_flow` fails when a stall
cycle falls between the two marks of a measured loop. Its accesses take one transfer each,
because the second transfer of a split access is a stall cycle. The `random_flow_irq` test runs
the same mix without measured loops under the interrupt handlers of the interrupt tests, and
places edges on one to three of the maskable lines at 10% of the steps (`+EDGE_PERCENT`), 1 to
16 cycles after the first packet of the step issues.

The loop-rate tests hold loops of six or more packets to the rate that the specification gives
under Branches, with zero-wait memories. `loop_rate_n6`, `_n7`, `_n9`, `_n12`, `_n16` and `_n24`
run loops of that many packets of 1, 4, 7 and 8 32-bit instructions from each word of 0x2000C to
0x20028 of a 4 KB region, and `loop_rate_compact_n6`, `_n7` and `_n9` run packets of 2, 5 and 8
slots in four layouts of compact and 32-bit words from six starts, three of them high halves.
`loop_rate_random_s1` to `_s4` draw 24 loops each of 6 to 24 packets of 1 to 8 slots, with header
and plain fetch packets mixed, and `loop_rate_directed_n16` runs one 16-packet loop of uneven
packets in four layouts. Each loop runs 40 iterations, and the test fails when an iteration after
the second takes more than max(N, F) cycles or fewer than N. The `alone_loop_rate` twins run the
same programs on the reference model, where each iteration must take N cycles.

Code without packet ends is run under program-memory waits of 1 to 3 cycles with request ready
in 40%, 55% or 70% of cycles. `fe_zero_region` fills 0x70000 to 0x7EFFF with headers of layout
0, branches into it 12 times at each word of a fetch packet and runs straight code into it four
times, and checks each of the 100 undefined-encoding exceptions with its EFR and NRP.
`random_illegal_region` adds branches into such a region to the random illegal programs, and the
front-end testbench's `+endless` mode (`fe_endless_s1` and `_s2`) branches to any halfword of one
and takes its eight-slot packets until the exception.

The RTL is in `rtl/` (`rtl/fdsp_cluster.f` is the shipped file list and `rtl/fdsp_checkers.f`
adds the bound checker modules). The testbench is in `dv/`: memory models, the instruction-set
reference model and the bound monitor in `dv/tb/`, test programs in `dv/tests/`, unit testbenches
in `dv/unit/`, generated vectors with their generators in `dv/tests/cases/`, and figures typed in
from published tables in `dv/tests/fixtures/`.

## Layout

`make pnr` places and routes the whole cluster. It runs the stock OpenROAD flow for ASAP7 on the
netlist of `make synth`, with the settings of `pnr/config.mk` and the constraints of
`syn/fdsp_cluster.sdc`, which synthesis uses too. Nothing runs at reduced size or unit by unit.
You must run `make synth` first, because `make pnr` refuses a netlist that is older than the RTL.
The flow uses four cores unless you give `NUM_CORES`, and its files are in `build/pnr/`.
`make pnr` starts the layout again from the floorplan when the netlist, the SDC, `pnr/config.mk`
(`pnr/fdsp_l1d/config.mk` for the controller) or a file under `pnr/` that the config names, such as
`pnr/figures.tcl`, has changed since the current layout began, and it fails if one of them changes
while the flow runs.

Setup is timed at the slow corner (WC, 0.63 V, 100 C) and hold at the fast corner (BC, 0.77 V,
25 C), both with the RVT cells. The clock is 2,500 ps with 50 ps of uncertainty. Every input and
output has a minimum delay of 0 and a maximum delay of 30% of the period. The exceptions are the
data grants and `l1d_stall`, which come from flops in the memory and have 25%, the data-port
requests (`dX_req`, `dX_we`, `dX_addr`, `dX_be` and `dX_wdata`), which have 70% because the
controller decodes them to its RAMs in the same cycle, and `boot_addr`, which is a static strap
and has a false path. Hold is repaired with a margin of 15 ps
(`HOLD_SLACK_MARGIN`), because routed wires took an earlier layout repaired to zero below it.

After the layout, `make pnr` runs three checks and fails if any of them fails:

1. `pnr/pnr_report.py` reads the figures that the flow's last step writes through
   `pnr/figures.tcl`, and the router's log and DRC report. It fails on negative setup or hold
   slack at either corner, a routing DRC violation, an unrouted net, a latch, or a report, line
   or figure that is missing or that it cannot read.
2. The equivalence checker proves the routed netlist equal to the RTL. A difference, a proof that
   ends without an answer and a check that does not run all fail.
3. The integer loop test (`+TEST=loop_kernel` of `dv/tb/fdsp_tb_top.sv`, seed 1) runs on the
   routed netlist with the ASAP7 cell models and their timing off, from unknown values. The
   testbench is compiled with `FDSP_NETLIST`, which leaves out the monitor (a netlist has no
   internal names to bind it to) and checks that `pf_req_valid`, `pf_rsp_ready`, `da_req` and
   `db_req` are known in every cycle after reset, and that the write enable, address and byte
   enables of a request are known while it is asserted. The test passes on the final memory
   contents and the done code, as in RTL runs.

`build/pnr/summary.txt` holds the results of all three. On six cores of a machine shared with
other work, `make synth` took about 3 minutes, the layout about 9 and the equivalence proof
about 3.

## Measured results

Every figure below names the make target that measured it. Kernel figures are with zero-wait
data memory, as the requirements state them.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| 64-tap real 16-bit FIR over 1,024 outputs | at least 30 MACs per cycle | 31.78 with zero-wait program memory (0 fetch stall cycles); 28.44 with random-wait program memory (242 stall cycles) | `make fir` |
| Complex 16-bit matrix-vector | at least 90% of two complex matrix products per cycle | 97.9% with zero-wait program memory (0 fetch stall cycles); 68.4% with random-wait program memory (225 stall cycles) | `make matvec` |
| Complex binary32 FIR | at least 7.5 multiplies per cycle | 7.90 with zero-wait program memory (0 fetch stall cycles); 4.63 with random-wait program memory (2,925 stall cycles) | `make cfir` |
| Interrupt to first handler packet, no branch in flight | within 16 cycles | 8 cycles; 15 with an 8-cycle NOP in progress | `make test` (`top_irq_latency`) |
| Synthesis, ASAP7 RVT, slow corner, 2.5 ns | no negative setup slack | met with 0.0 ps to spare by the synthesis tool's layout estimate; with ideal clocks before buffering five path groups are negative, worst E3_E4_M at -262.8 ps (see Known issues); 211,817 cells, 21,397 flops, 28,335 um2 | `make synth` |
| Path groups before repair | no negative slack | fetch_PG_PX -61.2, DP -32.9, DC +188.9, E1_integer +41.5, E1_address +64.0, E1_M_steer +305.3, E2_M_tile +735.7, E3_E4_M -262.8, binary32_M -97.1, binary32_LS +90.4, E2_E5_load +534.7, writeback +846.7, pipe_ctrl +178.6, stall_tree +145.8, reset +610.2, inputs -85.6, outputs +589.2 (ps) | `make synth` |
| Front end in synthesis | at most 5,000 flops | 34,285 of the 211,817 cells and 4,834 flops (`u_fetch` 7,937 and 2,358, `u_expand` 12,573 and 2,139, `u_dispatch` 13,775 and 337) | `make synth` |
| Layout, setup, 2.5 ns | no negative setup slack | worst +49.9 ps at WC, +389.4 ps at BC, total negative slack 0 | `make pnr` |
| Layout, hold | no negative hold slack | worst +11.2 ps at BC, +69.1 ps at WC, total negative slack 0 | `make pnr` |
| Layout, routing | every net routed, no DRC violation | 0 unrouted nets, 0 routing DRC violations | `make pnr` |
| Layout, size | none | core 56,608 um2, cell area 34,050 um2, utilization 60.1%, 278,265 cells without fill and taps, 21,397 flops, 0 latches | `make pnr` |
| Routed netlist against the RTL | proved equal | equivalent (mode replace, registers free, 235 outputs) | `make pnr` |
| Routed netlist from X, `loop_kernel` | passes, every control output known after reset | passes (done at cycle 588, 49 memory checks), no cycle with an unknown control output | `make pnr` |
| Formal proofs | pass | result latency of every .L, .S, .M, binary32 and .D/load unit of both sides and load/store transfers under stall, proved unbounded; pipeline control (entries only at boundaries and never during a return, annulled packets, stall hold, write collisions) at small sizes, unbounded; fetch, expansion and dispatch in program order with nothing skipped or repeated, bounded at nine cycles from reset; dispatch alone on free expanded packets, unbounded by induction in 16 jobs, with a stream switch after two branch packets reached at step 4; 33 jobs pass, and the same properties pass bound into 15 cluster tests in the simulator | `make formal` |
| Mutants of the cluster | every one killed, at most two waived | 105 rows, from 7 to 11 in each unit and 53 in control logic: 100 killed, 3 proved equivalent (m088, m105, m120), 2 waived (m108, m111) | `make mutants` |
| Line and branch coverage | 90% each | lines 97.9% (1967 of 2010) and branches 96.1% (784 of 816) of the cluster's `rtl/` files before exclusions, 100% of both after the 75 listed exclusions, all 71 cover points hit, 194 cluster tests passed and the 2 known failures left out | `make coverage` |
| Unit, cluster, controller and system tests | every test passes | 694 passed, 0 failed and 10 known failures (two `random_flow_irq` seeds and the three `l1d_review3_hit_conflict` seeds, each in both simulators), the 352 tests of `dv/tests.mk`, `dv/l1d/tests*.mk` and `dv/sys/tests.mk` in the simulator and in Verilator, in a run of `.ci/run` that took 34 minutes on eight cores | `make test` |

The random-wait program-memory runs are reported and not held to the requirements, which are
stated for zero-wait memories. The program-memory model delivers about 0.43 fetch packets per
cycle there, less than the kernels need.

## L1 data memory controller

`fdsp_l1d` is the L1 data memory behind the cluster's two 64-bit data ports. It holds 32 KB of
single-port RAM in eight banks, of which 0 to 32 KB is a two-way set-associative write-back cache
of external memory and the rest an addressable SRAM. Misses, uncached accesses and posted stores
go to the shared-memory controller over one request and one response channel. Eight protection
regions check every access, and the controller's registers lie in the address space of the data
ports. Its chapter of [doc/interface.rst](doc/interface.rst), "L1 data memory controller
(fdsp_l1d)", specifies its ports, registers, timing and every place where requests meet, and
[sw/fdsp_l1d_regs.h](sw/fdsp_l1d_regs.h) gives its registers to software.

```
     data port A        data port B
          |                  |
   +------v------+    +------v------+
   | port A      |    | port B      |   C0 decode, two held entries, M1 hit,
   | C0  M1  M2  |    | C0  M1  M2  |   protection, registers, load data
   +--+-------+--+    +--+-------+--+
      |        \        /        |
      |     +---v------v---+     |
      |     | bank         |     |     oldest claimant per bank and edge,
      |     | scheduling   |     |     cancels, posts, blocking operations
      |     +---+------+---+     |
      |         |      |         |
   +--v---------v-+  +-v---------v--+
   | data: 8 banks |  | tags: 2 copies|   512 x 64 per bank, 2 x 2 x 256 tags,
   | of 512 x 64   |  | valid, dirty, |   valid, dirty and LRU in flops
   +-------^-------+  | LRU           |
           |          +-------^-------+
   +-------+------------------+-------+   +------------------+
   | miss: fills, victim, write queue,|   | registers, fault |
   | maintenance, size change         |   | record, 2 MPUs   |
   +----------------+-----------------+   +------------------+
                    |
          shared-memory request and response
```

### Release 1.0 of the controller

This is release 1.0 of `fdsp_l1d`. It contains every feature listed below: the RTL in `rtl/` with
its file lists, its chapter of the specification, the register header, the protocol models, the
testbench with its reference model and tests, the system testbench that runs the cluster on the
controller, the bounded formal checks, the cover points, the constraints in `syn/fdsp_l1d.sdc` and
the layout settings in `pnr/fdsp_l1d/`. The synthesis and layout figures below come from
`make synth BLOCK=fdsp_l1d` and `make pnr BLOCK=fdsp_l1d` on the RTL of this release, and the
others from runs of the make targets that each row names. No data corruption or hang is known.
The known issues are the bank-conflict target for cache hits, which is missed after two
attempts, six path groups that miss the clock before repair, and the limits of the checks (see
Known issues).

### Features

- Two data ports with the cluster's protocol, grants and stall from flops, and load data two
  cycles after the grant for the SRAM part, cache hits, registers and denied accesses.
- Eight banks of 512 x 64 behind the RAM wrapper `fdsp_ram_sp`, which maps each bank to eight
  byte-lane 512 x 8 macros and each tag RAM to one 256 x 32 macro of the ASAP7 platform when built
  with `FDSP_RAM_MACROS`, with simulation models of the two macros in `dv/macros/`.
- Bank scheduling by grant order: the oldest claimant wins each bank at each edge, stores claim at
  the end of M1 and yield to older claims, and each port has two held entries.
- Line state, the write queue, registers and the fault record kept in grant order across both
  ports by cancelling and replaying younger accesses in M1.
- Cache sizes of 0, 4, 8, 16 and 32 KB, LRU replacement, write-back with allocation on load
  misses, fills in wrap order with the missed doubleword returned from its beat, and dirty victims
  written back right after their fill.
- A four-entry write buffer and the victim line in one ordered write queue, reads held behind
  earlier writes, up to eight outstanding requests matched in order, and bus errors recorded.
- An attribute table of 256 regions of 16 MB, eight protection regions with a default permission,
  a fault record with overflow and clear, and `l1d_fault`.
- Global and block writeback, invalidate and writeback-invalidate, and the size change.
- Bound checkers of every unit, a transaction-level reference model, a shared-memory model with
  random delays and errors, random and directed tests, and two Murphi models of the ordering and
  replay rules (`make model`, outside CI, described in [model/README.rst](model/README.rst)).

### Building and testing

`make lint`, `make elab` and `make test` cover the controller beside the cluster: lint runs on its
shipped build (`rtl/fdsp_l1d.f`), with its checkers (`rtl/fdsp_l1d_checkers.f`) and with the RAM
macros, and the elaboration check reads it whole. Its testbench is in `dv/l1d/`, with the test
lists `dv/l1d/tests.mk`, `dv/l1d/tests_directed.mk`, `dv/l1d/tests_review2.mk`,
`dv/l1d/tests_review3.mk`, `dv/l1d/tests_conflict.mk` and `dv/l1d/tests_cover.mk`. A test is
selected by `+TEST`, for example `make build/test/l1d_cache_4k_s1/sim.result`. The Verilator build
of this testbench is compiled without C++ optimization, because every test is inlined into one
function. `make coverage` measures the controller's files over every controller test with the
cover points of `dv/l1d/fdsp_l1d_cover.sv` bound in, and `make formal` runs the controller's
bounded checks (`formal/l1d_core.sby` and `formal/l1d.sby`, described in
[formal/README.rst](formal/README.rst)) and binds the same properties into the controller tests.
`make model` checks the two protocol models with Rumur and needs the Debian package
`rumur`. Its mutants join `make mutants`: 30 rows were drawn with seed 15 over the
controller's units, half of them in its control units, and two left the table because they do
not build.

### Synthesis and layout

`make synth BLOCK=fdsp_l1d` synthesizes the controller at the slow corner with `FDSP_RAM_MACROS`
defined, so the RAM wrapper maps each bank to eight `fakeram_512x8` byte-lane macros and each tag
RAM to one `fakeram7_256x32`, 68 macros in all. The constraints are in `syn/fdsp_l1d.sdc` and the
path groups in `syn/fdsp_l1d_groups.tcl`. The clock is the cluster's, 2,500 ps with 50 ps of
uncertainty, and every port has a minimum delay of 0 and a maximum delay as follows:

| Ports | Maximum delay | Reason |
|---|---|---|
| `dX_req`, `dX_we`, `dX_addr`, `dX_be`, `dX_wdata` (inputs) | 30% | driven from the cluster's flops, so C0 has the rest of the cycle |
| `rst_n` and the shared-memory inputs | 30% | the cluster's default |
| `dX_gnt`, `l1d_stall` (outputs) | 75% | they feed the cluster's stall tree, which has 25% |
| `dX_rvalid`, `dX_rdata` (outputs) | 70% | the cluster's input delay on load data is 30% |
| Shared-memory outputs, `l1d_fault` | 30% | the cluster's default |

The macros are no registers to the timing reports, so the groups that start at their read data
start at the macro cells. The groups are these:

| Group | Paths |
|---|---|
| C0_request | request inputs to the RAM macros' enables and addresses |
| C0_held | registers (held entries, M1 stores, the miss unit) to the RAM macros' inputs, except the byte lanes' write enables |
| M1_write_enable | registers to the byte-lane macros' write enables |
| M1_tag_write_enable | tag macros' read data (tag compare) to the byte-lane macros' enables and write enables |
| M1_tag_load_data, M1_bank_load_data | tag and bank macros' read data to the load data registers |
| M1_load_data | registers (protection compare, registers, held state) to the load data and valid registers |
| M1_tag_state | tag macros' read data to any register |
| shared_memory | shared-memory inputs to registers |
| miss | registers to the miss unit, write queue included |
| reset, inputs, outputs | `rst_n` and the request inputs to registers, registers to outputs |

`make pnr BLOCK=fdsp_l1d` lays the controller out whole, with its 68 macros, in the stock flow
with the settings of `pnr/fdsp_l1d/config.mk`: the macros' LEF and Liberty files, a halo of 2 um
around each macro, 40% core utilization, and the cluster's corners and hold margin. It then runs
the same three checks as for the cluster. The equivalence checker keeps the macros as cells on
both sides and compares them at their pins. The gate-level test is `l1d_cache_4k_s1`, run on the
routed netlist with the ASAP7 cell models and the macro models of `dv/macros/`, from unknown
values. The testbench is compiled with `FDSP_NETLIST`, which leaves out the bound checkers and
fails the test in any cycle after reset in which a grant, `l1d_stall`, `dX_rvalid`,
`sm_req_valid`, `sm_rsp_ready` or `l1d_fault` is unknown. On four cores of a shared machine,
synthesis took about 3 minutes (13 when the machine was heavily loaded), the layout about 11 and
the equivalence proof about 4.

### Measured results of the controller

Every figure names the make target that measured it. The shared-memory model answered the first
beat of a read two cycles after the request and sent the beats back to back.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Both ports streaming loads and stores through the SRAM part, through cache hits and through both, under the claim rule | one access per port per cycle, no stall | 200 accesses per port in 200 cycles, 0 stall cycles, 0 low-grant cycles and every load back in two cycles, in all three streams | `make test` (`l1d_targets_stream`) |
| Bank conflicts in the SRAM part | a conflict delays only the younger access, by one cycle | 16 isolated same-bank load pairs: 16 low-grant cycles, all on the younger port; banks walked in step: 1 conflict, 1 cycle | `make test` (`l1d_targets_conflict`) |
| Bank conflict between two external store hits of different sets, with load hits of other sets behind them | a conflict delays only the younger access, by one cycle | met in this case: 1 conflict and 1 low-grant cycle, on the younger store's port, so port B's second load is granted a cycle late, and all 4 loads return two cycles after their grant, every grant and return as the claim rule gives, the same figures as the SRAM part | `make test` (`l1d_review2_conflict_external`) |
| Cache hit of the held store's set behind a conflict | a conflict delays only the younger access, by one cycle | missed: the hit is cancelled and returns 4 cycles after its grant, 2 late, while a hit of another set returns in 2 | `make test` (`l1d_conflict_same_m1`) |
| Bank conflicts of random cache hits of both ports, drawn to meet on bank pairs and sets | a conflict delays only the younger access, by one cycle, for the SRAM part and cache hits | missed: after 44 of 371 conflicts (seed 1), 32 of 398 (seed 2) and 60 of 397 (seed 3) the low-grant cycles of the two ports differ from the claim rule, in the simulator. The same draw in the SRAM part meets it after all 218 conflicts | `make test` (`l1d_review3_hit_conflict_s1` to `_s3`, `l1d_review3_sram_conflict_s1`) |
| Miss penalty beyond the shared memory's latency | reported | 6 cycles for a clean miss, 7 with a dirty victim, 4 for an uncached load | `make test` (`l1d_targets_miss`) |
| Cached loads of doubleword k on port A and k+4 on port B | reported | 63 conflicts in 68 cycles | `make test` (`l1d_review_28`) |
| Protocol models | no error, deadlock or unreached cover point | messages: 47,866 states, liveness proved; pipeline: 1,351,640 states; each of the five deliberate faulty variants is caught (`make model-fault`) | `make model` |
| Controller mutants | every one killed, at most two waived | 28 rows: 24 killed, 2 proved equivalent (m139, m150), 2 waived (m124, m151) | `make mutants` |
| Controller tests | every test passes | missed: 85 tests, each in the simulator and in Verilator, of which 82 pass and the three known failures `l1d_review3_hit_conflict_s1` to `_s3` fail | `make test` |
| Synthesis, ASAP7 RVT, slow corner, 2.5 ns, with the macros | no negative setup slack | +8.0 ps by the synthesis tool's layout estimate; with ideal clocks before buffering six path groups are negative (see below); 36,868 cells of which 68 are macros, 5,138 flops, 17,297 um2 of which 12,384 um2 are the macros by their Liberty area | `make synth BLOCK=fdsp_l1d` |
| Path groups before repair | no negative slack | C0_request -232.4, C0_held -314.6, M1_write_enable -268.2, M1_tag_write_enable +269.8, M1_tag_load_data +274.9, M1_bank_load_data +1931.9, M1_load_data -309.6, M1_tag_state +27.4, shared_memory +431.1, miss -390.4, reset +934.1, inputs -480.9, outputs +471.2 (ps) | `make synth BLOCK=fdsp_l1d` |
| Layout, setup, 2.5 ns | no negative setup slack | worst +16.4 ps at WC, +310.0 ps at BC, total negative slack 0 | `make pnr BLOCK=fdsp_l1d` |
| Layout, hold | no negative hold slack | worst +9.3 ps at BC, +39.4 ps at WC, total negative slack 0 | `make pnr BLOCK=fdsp_l1d` |
| Layout, routing | every net routed, no DRC violation | 0 unrouted nets, 0 routing DRC violations | `make pnr BLOCK=fdsp_l1d` |
| Layout, size | none | core 43,820 um2, cell area 19,904 um2 with the macros, utilization 45.4%, 63,112 cells without fill and taps of which 68 are macros, 5,206 registers (5,138 flops and the 68 macros), 0 latches | `make pnr BLOCK=fdsp_l1d` |
| Routed netlist against the RTL | proved equal, macros compared at their pins | equivalent (mode replace, registers free, 68 macros compared at their pins) | `make pnr BLOCK=fdsp_l1d` |
| Routed netlist from X, `l1d_cache_4k_s1` | passes, every control output known after reset | passes (25,480 cycles, 3,380 loads and 3,106 shared-memory requests checked), no cycle with an unknown control output | `make pnr BLOCK=fdsp_l1d` |
| Line and branch coverage | 90% of lines and branches before exclusions, every exclusion with its reason, every cover point hit | lines 99.5% (1063 of 1068) and branches 97.8% (354 of 362) of the files of `rtl/fdsp_l1d.f` before exclusions, and after the 12 listed exclusions 100% of lines and 99.7% of branches (one `else` arm of the bank scheduling never reached), over 82 controller tests with the known failures left out, all 55 cover points hit (each blocking operation against the other port idle, in C0 or M1, or held; each kind of bank conflict; each fault cause; each maintenance command; each cache size) | `make coverage` |
| Formal checks | one user per bank and edge, every granted access completes exactly once, grant order of memory effects with a same-cycle A and B pair free, shared-memory responses matched, no access 8 grant cycles old, a wait bound | bounded from reset at a small size (cache size 0, 8 doublewords per port): bank users to depth 12, exactly once 11, grant order 10 (SRAM part) and 13 (external, with response matching), age 17, a wait bound of 7 cycles 17; 8 jobs pass, and the same properties pass bound into the controller tests in the simulator | `make formal` |

## System testbench

`dv/sys/fdsp_sys_tb.sv` runs `fdsp_cluster` on `fdsp_l1d`. The cluster fetches from the
program-memory model of `dv/tb/`, the controller's shared-memory port is answered by the shared-memory
model of `dv/l1d/` with random delays and no errors, and the interrupt source of `dv/tb/` drives
`irq` and `nmi`. `l1d_fault` is ORed onto `irq[11]` (INT15) with the source's line 11. The file
list `dv/sys/fdsp_sys_tb.f` takes these parts, the monitor and the reference model from their own
folders, and the tests are listed in `dv/sys/tests.mk`, so `make test` runs them in the simulator
and in Verilator like every other test.

A run goes through these steps:

1. The controller leaves reset while the cluster is held in reset. The testbench writes the whole
   SRAM part through port A from the test's data image, with zeros where the image has no data,
   and loads the shared-memory model with the image and zeros in every 4 KB page it touches.
2. Unless the program sets up the controller with its own stores, the testbench stores SIZE and
   the attribute bit of the data's region, and for cached data loads every line of the data and
   of the expected results once (the warm-up pass).
3. The cluster leaves reset and runs its program. From then on the two blocks share `rst_n`.
   The bound monitor checks every register write and every store at the cluster's data ports
   against the reference model, which sees flat memory.
4. After the done store the testbench takes the ports back, reads the SRAM part through port A,
   runs a global writeback when the cache is on, and compares the SRAM part and the shared memory
   with the model's memory. The test's own memory checks then run on that final memory.

A reset in mid-run can lose a store to the SRAM part that the controller has granted but not yet
written (Controller reset in the specification). The testbench sees only the ports, so it decides
from the grants which stores a reset leaves free. A store granted in cycle *g* writes its bank at
the end of cycle *g*+1 unless it is held, and its port's grant stays low while it is held. A store
therefore counts as written when its port's grant is high in cycle *g*+2, or in a later cycle that
ends before the first edge with `rst_n` low. A grant that rises only in the cycle that this edge
ends proves nothing, because a store cancelled in M1 is held only until it passes C0 again, and its
port's grant rises while it runs its M1 again (Pipeline and bank order in the specification). Every
other store granted before that edge is left free, and the log names each one. Each of its bytes
may then hold its old or its new value, and no other. The first load of such a byte settles it: the
reference model takes the value that the load returned, and later loads must agree with it. A byte
that no load reads may hold either value in the final comparison. Posted stores and cache lines
need no such rule, because the testbench loads the shared memory with the model's memory at every
reset. The cluster testbench's memory model never loses a granted store and leaves no byte free.

`+PLACE` selects where the data lies:

| `+PLACE` | Data base | Cache size (`+SIZE`) | Cacheable |
|---|---|---|---|
| `sram` (default) | 0x0001_0000, the SRAM part | 0 | no |
| `cached` | 0x8000_0000 | 4 (32 KB) | yes, region 0x80 |
| `uncached` | 0x4000_0000 | 0 | no |

The random generator's 4 KB data window lies 0x3000 above the base, and the kernels' arrays at
their usual offsets from it. The done, mark and failure words, the interrupt logs and the result
words stay at their addresses in region 0, which is never cacheable in these tests, so their
stores are posted to the shared memory.

### Tests

| Tests | What runs |
|---|---|
| `sys_random_sram_*`, `sys_random_cached_*`, `sys_random_uncached_*` | Random legal programs (`sys_random`) that set SIZE and the attribute bit by stores, with the data in the SRAM part, in cacheable memory at every cache size, and in uncacheable memory with the cache off and on |
| `sys_irq_random_*` | `irq_random` with its handlers and random edges, in all three placements |
| `sys_fault` | The program sets SIZE, the attribute table and two protection regions by stores, then takes three faults through `l1d_fault`: a store without write permission on side A, a load without read permission on side B, and both in one packet, which set the overflow bit. The INT15 handler reads FAULT_ADDR and FAULT_INFO with one load, stores them and clears the record |
| `sys_maint_*` | Global and block writeback and writeback-invalidate commands, and with `+SIZE_CHANGES` stores to SIZE, between random packets, with dirty lines and posted stores in flight |
| `sys_reset_miss_*` | Three resets of both blocks, each in a cycle with `l1d_stall` high and a read line outstanding on the shared-memory port, 300 to 700 cycles (drawn from the seed) or more after the previous release |
| `sys_reset_stall_s3` | Four such resets in any cycle with `l1d_stall` high, with writeback commands between the random packets |
| `sys_reset_sram_*` | Three resets in cycles with `l1d_stall` high while the data lies in the SRAM part, with writeback commands between the random packets. Each of the seeds 400, 408 and 410 has stores that a reset leaves free, and every load of their bytes returned the old bytes |
| `sys_first_load_*` | The first packet at the reset vector loads on both sides, after the first release and after two resets of both blocks at cycles 30 and 45, with random and zero-wait program memory |

The register window reads of `sys_fault` cannot come from the reference model's flat memory.
The test computes each fault record from the rules under Faults in the controller's chapter, and
the testbench writes it into the model's memory when the faulting access is granted and clears
its valid and overflow bits when a store to FAULT_CLEAR is granted. The handler's stored copies
are compared with the same values.

### Kernels on the controller

`make sys-kernels` (or `make sys-fir`, `make sys-matvec`, `make sys-cfir`) runs each kernel with
zero-wait program memory, once with its data in the SRAM part and once in cacheable shared memory
after the warm-up pass, in both simulators. It prints the figure, the stall cycles by cause and
the edges at which the first claims of both ports meet on one bank. The figures are reported and
are not held to the requirements, which are stated for zero-wait data memory (see Measured
results). The table gives the figures between the kernel's marks from the runs of both simulators
on the RTL as it now stands, which gave equal figures.

| Kernel | SRAM part | Cached shared memory |
|---|---|---|
| 64-tap FIR | 24.25 MACs per cycle, 641 stall cycles (257 bank conflict, 384 load data), 1,025 meeting edges | 24.25 MACs per cycle, 641 stall cycles (257 bank conflict, 384 load data), 1,025 meeting edges |
| Complex matrix-vector | 97.9%, 0 stall cycles, 0 meeting edges | 97.9%, 0 stall cycles, 0 meeting edges |
| Complex binary32 FIR | 6.37 multiplies per cycle, 993 stall cycles (961 bank conflict, 32 load data), 993 meeting edges | 6.11 multiplies per cycle, 1,216 stall cycles (all bank conflict), 1,152 meeting edges |

No miss, uncached access, write-buffer or grant-held stall falls between the marks of any kernel.
The matrix-vector kernel's vector is placed two doublewords higher (`+ARRAY_OFFSET1=10`), which
keeps the two sides' claims apart. Placed as in the cluster testbench, it stalls 251 cycles in
cached memory and reaches 66.2%. The FIR's two sides load one array 64 bytes apart, and the
complex FIR's two sides load the taps through one pointer and their samples 32 bytes apart, so
their claims meet wherever the arrays lie. The complex FIR's tap array also stays at its offset,
because the kernel gave wrong results with the taps one doubleword higher.

Each stall cycle of the cluster is counted once, under the first cause that applies at the ports
in that cycle:

| Cause | Definition |
|---|---|
| Miss | `l1d_stall` is high, and the first shared-memory request of that stretch of `l1d_stall` is a read line |
| Uncached access | `l1d_stall` is high, and the first shared-memory request of the stretch is a read doubleword |
| Write buffer or maintenance | `l1d_stall` is high, and the stretch has no read request (a full write buffer, a maintenance command or a size change) |
| Grant held | A data request waits with its grant low, and the two grants have not both been high since `l1d_stall` last fell |
| Bank conflict | Any other cycle in which a data request waits with its grant low |
| Load data | No request waits, and a granted load has not yet returned its data (a load delayed by a lost bank or a cancellation) |
| Other | None of these, which leaves the fetch |

A meeting edge is an edge at which a load granted in that cycle or a store granted in the cycle
before claims a bank that the other port's access also claims by the claim rule (SRAM part: bank
`offset[5:3]`, cacheable external address: banks *k* and *k* XOR 4). Accesses that wait and claim
again are left out, so the count is a lower bound of the conflicts.

### Known issues of the system testbench

- The FIR and the complex binary32 FIR stay below their requirements on the controller (24.25
  MACs and 6.11 to 6.37 multiplies per cycle, `make sys-kernels`), because their two sides claim
  one bank at most edges. The requirements are stated for zero-wait data memory and are met there
  (`make kernels`).
- In cached memory the complex binary32 FIR stalls 1,216 cycles for 1,153 meeting edges, while in
  the SRAM part every meeting edge costs exactly one cycle. This agrees with the controller's known
  issue that a hit can be cancelled behind an older held access of its set.
- The cluster leaves reset later than the controller at the start of every run, because the
  testbench writes the SRAM part and sets up the controller first. Only the resets in mid-run
  (`sys_reset_miss_*`, `sys_reset_stall_s3`, `sys_first_load_*`) are shared.
- The stores that a reset leaves free are decided from the grants at the ports. Where a port's
  grant is low in the second cycle after a store for another reason, for example while a younger
  load of that port waits after losing its bank, and stays low until the reset, the store is left
  free although it has written its bank. This is freer than the controller's rule.
- A store cancelled in M1 can be cancelled once more in the M1 that it runs with its port's grant
  high, for example behind an older held load that misses when it runs again. The testbench
  counts the store as written at the end of that cycle, so a reset while it waits again can fail
  the test with a byte that the controller was allowed to lose.
- Each free byte is checked on its own. Stores to one bank take effect in grant order, so the
  memory cannot keep a younger free store's bytes and lose an older one's, but the testbench does
  not check this across bytes.
- In every reset test that leaves stores free (seeds 400, 402, 408, 410 and 418 of
  `sys_reset_sram`), a load reads each free byte before the program ends, so the final
  comparison has not yet accepted an old byte in any run.
- At each reset in mid-run the testbench loads the shared memory with the model's memory,
  because the controller may lose posted stores and dirty lines at a reset. The reset tests in
  cached memory therefore do not check which stores granted before a reset reach memory.
- The maintenance tests issue no invalidate commands, which discard dirty data that the model's
  flat memory keeps, and the shared-memory model returns no errors, so causes 5 to 7 are not
  reached from the cluster. Register window loads are modelled only for the fault record in
  `sys_fault`.
- The stall causes are read from the ports, and the cluster's stall itself from `issue.stall`
  inside the cluster, as the cluster testbench does.

## Known issues

Each line is a known failure, a missed or unconfirmed target, or a weakness of the checks, with
its reason.

- The testbenches print their pass line even when a bound checker has failed in the simulator,
  which goes on after a failed assertion. `make test` fails such a run on its exit status and the
  `ERROR:` lines of its log, not on the pass line.
- Synthesis misses the clock before repair in five path groups (`make synth`): fetch_PG_PX -61.2,
  DP -32.9, E3_E4_M -262.8, binary32_M -97.1 and inputs -85.6 ps. The worst, E3_E4_M, is the
  binary32 normalization and rounding of the .M units in E4 into the result register. The .M unit
  alone showed +130.8 ps in that stage, so the miss comes with the cluster's placement of the
  path, and two rebalancing attempts of E3 and E4 did not close it in the whole cluster. The
  release's run had E3_E4_M alone negative, at -204.0 ps. The synthesis tool's layout estimate
  meets the clock with 0.0 ps to spare, and the layout met setup with +49.9 ps (`make pnr`, see
  Measured results). Figures before repair move by up to about 150 ps between synthesis runs of
  nearly the same RTL, so the set of negative groups changes from run to run.
- Normal binary32 products of .M are rounded in E4 and not in E3 with a compound adder as the
  plan suggests, because the failing E4 path was the subnormal case, which stays in E4 either
  way.
- Hold at the fast corner is met with +11.2 ps (`make pnr`), less than the 15 ps margin that hold
  repair aims at, because routing adds delay after the repair. An earlier layout without a
  margin missed hold there by 1.37 ps.
- With random-wait program memory the kernels reach 28.44 MACs per cycle, 68.4% and 4.63
  multiplies per cycle (`make kernels`). The program-memory model then delivers less than one fetch packet per
  cycle, fewer than the loops consume. These runs are reported and not held to the requirements.
- The 64-tap FIR kernel does not follow the plan's schedule, which needs more pair loads than
  the .D units have slots with the FIR window as specified. It runs two output groups per side
  instead.
- The fetch, expansion and dispatch proof (`make formal`, job `fe`) is bounded at nine cycles
  from reset, which reaches a redirect but no stream switch. A memory without wait states and no
  free stall did not bring a switch within the time budget either. Switches, several branches in
  flight and a full fetch buffer are checked only by the same properties bound into cluster
  tests, and by the dispatch proof of DP alone (jobs `dispatch.p0` to `dispatch.p15`, one for
  each slot pointer). That proof is unbounded, but only 10 bits of each slot word are free in it,
  so a fault that misroutes only the other bits is left to the simulator. That the 16 jobs
  together cover every sequence of slot pointers is argued in `formal/README.rst`, not proved.
  The cover of a stream switch leaves the branch-queue inputs free, so it shows only that a
  switch can be reached.
- Pipeline control is proved only at small sizes (five unit slots, registers 0 to 7, and four
  slots with registers 0 to 3 for write collisions). The collision proof shows that every double
  landing is flagged, not that nothing else is, and the register proof lets IFR flags rise after
  an entry.
- The testbench's watchdog bounds the clocks from the last reset release to the done store
  (200,000 unless a test or `+MAX_CYCLES` sets another figure). It does not look for a lack of
  progress, so a hang is failed only when that bound runs out.
- `reset_traffic` with zero-wait memories often finishes before its third reset and then fails.
  It is run only with random waits in `make test`.
- Same-packet accesses of ports A and B that overlap with a store are checked only by the
  directed `port_overlap` tests, which accept either order of the two transfers even when they
  are granted in different cycles (grant order is checked by `dport_order`). The random programs
  leave them out.
- The free-branch mix (`random_flow` and `random_flow_irq`) does not branch into the middle of an
  execute packet or to a header word, and has no backward compact branch. Register branches are
  loaded only in plain packets. Returns in main code are only `B NRP` after a drain, so no return
  issues with a branch in flight or from a header packet, and only the interrupt handlers issue
  `B IRP`. The mix leaves out NMI, circular accesses and illegal packets, and `random_flow_irq`
  has no measured loops.
- The stall check of the measured loops applies only with zero-wait memories, to loops of one
  branch without split accesses. That such a loop never stalls rests on the request order of the
  fetch unit, as the loop checks of `fe_full_loops` and the loop-rate tests do.
- The loop rate of the specification is checked only on the loops of the loop-rate tests, each a
  loop of one branch with aligned accesses and no multi-cycle NOP. Those tests leave out branch
  targets at the header word or inside a 32-bit word and headers that select the high register
  bank. In only 4 of the 96 random layouts of `loop_rate_random_s1` to `_s4` is F above N, and in
  10 it equals N, so that sweep mostly checks loops whose fetch has cycles to spare. Seeds 5 to 64
  of the random layouts (1,440 loops) passed in Verilator as well (`make stress
  STRESS_TEST=loop_rate_random STRESS_ARGS="+FETCH_WAIT=zero +DATA_WAIT=zero"`), outside
  `make test`.
- `loop_rate_directed_n16` rebuilds a loop that a model of the request order, outside the
  repository, flagged before the current stream's run-ahead was bounded. Only its packet sizes,
  start word, branch packet and F of 8 were taken from the model, so the test runs those sizes in
  four layouts of its own and may not rebuild the flagged layout word for word. Three of the four
  take 17 cycles an iteration when the run-ahead bound is lifted in a copy of the RTL.
- A loop with a NOP n among its delay slots can take a cycle more an iteration than its issue
  cycles at zero wait, because the fetch unit counts the NOP's packet once while the target's
  cycles left count n. The specification's rate leaves such loops out, and they run correctly.
- The 21 front-end and dispatch mutants were run against each of the eight passing fixed seeds of
  `random_flow`, `random_layouts` with free branches and `random_flow_irq`, outside
  `make mutants`, through the Makefile's `build/mutants/<id>/result` rule with a copy of the table
  that names each seed's test. m001 was killed only by the stall check of the two zero-wait seeds
  of `random_flow`, since by a reading of the RTL it only slows the fetch of a stream after a
  switch, and m107 only by the two seeds of `random_flow_irq`. m108 and m111 survived every seed, and m012 survived both
  seeds of `random_flow_irq`. The table still runs each row against its own unit test.
- `top_random_flow_irq_s28` and `top_random_flow_irq_zero_wait_s35` take 8 and 7 interrupts, fewer
  than the 10 that `random_flow_irq` requires, and fail. They came from `make stress` runs of
  `random_flow_irq` over seeds 3 to 30 with random waits and 31 to 45 with zero-wait memories, in
  the simulator and in Verilator, where every other seed passed. Runs of `random_flow` over seeds
  13 to 40 with zero-wait memories and 100 to 119 with random waits passed in both.
- The resets inside handlers (`reset_handlers`) drop a store in flight in only one or two of
  their nine resets, and the sweep of interrupt edges over the exception entry
  (`exc_entry_edges`) reaches every entry cycle only with zero-wait memories.
- The reference model sets EFR bit 31 only when two of its own writes land on one register,
  which legal programs never do. A double write by the design is reported by the monitor as an
  unexpected register write, so no cluster test sees the bit set by hardware, and the cycle in
  which an MVC read sees it is taken from the RTL. The unit tests of the register files and of
  pipeline control each check their half of that path.
- Whether an MVC write of EFR and an exception entry can fall in one cycle was not checked. If
  they can, the entry's update of the cause bits keeps the old value ORed with the new cause and
  drops the MVC value, where the specification's rule for sticky bits ORs the flags into the MVC
  value.
- `doc/interface.rst` was read section by section against the RTL and the register header for
  this release, except the bodies of the .M units (`rtl/fdsp_m_*.sv`) and the fetch buffer's
  request order beyond what the ports show. Those were compared only through the reference model,
  against which the tests check them.
- The cover points of interrupts against pipeline states are taken from the reference model's
  view: "stall" means stall cycles right before the boundary packet, "multi-cycle NOP" an
  interrupt that was held by a NOP's empty cycles, and "return in flight" one that was held by a
  B IRP or B NRP in flight.
- `make coverage` excludes 93 points, listed with reasons in `dv/coverage_waivers.txt`. Of these,
  53 are arms that end in `return`, which Verilator 5.052 never counts even when they are taken,
  34 lie in functions that fold to constants during elaboration, and 6 are defaults and an
  internal-error flag that no program can reach.
- The unit testbenches of .L/.S, .D, .M and pipeline control check the DC decode against the
  pre-decode function of `dv/unit/common/fdsp_predecode_pkg.sv`. That function calls the
  classification helpers of `rtl/fdsp_pkg.sv` (for example `ls_is_pack_op`, `ls_is_fp_op` and
  `ctl_reg_writable`), so a fault in one of these helpers changes the design and the second
  decoder alike, and this check cannot see it.
- The three equivalent mutants elaborate to netlists identical to the design's, which the mutant
  rule takes as their proof, so it relies on the elaborator folding each change correctly. For a
  netlist that differs, the rule runs the unit's eqy script instead.
- Mutants m108 and m111 of dispatch survive and are waived, with their reasons in
  `dv/mutants/waivers.tsv`. Each changes only a dispatch output that no consumer reads at that
  time, which was found by reading the RTL, and no proof of the whole cluster was tried.
- Rows are drawn per unit by `dv/mutants/mutate.py draw --quota`, and a row leaves the table only
  when it does not build or its line is gone, as the commit that drops it says. Rows m001, m005,
  m011, m020, m024 and m029 are the exception: when their lines were rewritten, they were moved
  by hand onto the new lines with a new old and new text, instead of leaving the table and being
  drawn again.

- The binary32 rounding helpers now sit in the package, whose functions carry no coverage points
  in Verilator, so `make coverage` no longer measures their case arms. Their exclusions left the
  list with them, which is why the release's figures (lines 97.3% of 1959, 93 exclusions) differ
  from those above.

The controller's own known issues and the limits of its checks:

- The plan's target that a bank conflict delays only the younger access, by one cycle, is missed
  for cache hits after two attempts at it. Random cache hits of both ports that meet on bank pairs
  and sets miss it after 8 to 15% of their conflicts, at best 32 of 398 (seed 2), in
  `make test` (`l1d_review3_hit_conflict_s1` to `_s3`, listed in `dv/known_failures.txt`). Every M1 cancellation in these runs is one that the specification
  requires for hits: an access behind a held access of its own port, or a hit behind an older
  held access of its set. The cancelled access then claims its banks later than the claim rule
  expects, which can start further conflicts. The same draw in the SRAM part meets the claim rule
  (`l1d_review3_sram_conflict_s1`). No load data or request differs from the reference model.
- Six of the controller's path groups miss the clock before repair (`make synth BLOCK=fdsp_l1d`):
  C0_request -232.4, C0_held -314.6, M1_write_enable -268.2, M1_load_data -309.6, miss -390.4 and
  inputs -480.9 ps. The worst paths run from a field of a held entry through the age choice, the
  M1 cancel and blocking-operation choice and the store write decision to a bank's chip enable or
  the write queue, about 55 cells deep, and the inputs group from a request address through the
  tag address and hit decision to the dirty bits. The synthesis tool's layout estimate meets the
  clock with +8.0 ps, and the layout met setup with +16.4 ps at WC (`make pnr BLOCK=fdsp_l1d`), so
  the RTL was not changed for timing. The C0 path and the M1 store write enable that were marked
  at risk before synthesis are among these groups.
- Hold at the fast corner is met with +9.3 ps (`make pnr BLOCK=fdsp_l1d`), less than the 15 ps
  margin that hold repair aims at, as for the cluster. Before routing, hold repair at the clock
  tree step stopped at its buffer limit with hold still missed, and the repair after global
  routing closed it.
- The clock tree of the controller's layout reaches the macros earlier than the registers: the
  clock tree step reports latencies of 96 to 366 ps and a skew of 270 ps. Paths from registers
  into the RAM pins lose this skew, and setup was met with it.
- The layout's register count of the controller (5,206) includes the 68 macros, which the timing
  tool counts as edge-triggered registers.
- After a bank conflict between external accesses, a younger external access is still cancelled
  behind the held one where the two meet: a hit of the same set index, and a miss, post or
  uncached access behind a held load of any set or a posted or cancelled store. Such a hit returns
  2 cycles late (`make test`, `l1d_conflict_same_m1`), against the plan's target that a conflict
  delays only the younger access by one cycle. The cancellation keeps the LRU and dirty bits of
  a set, and the requests at the shared-memory port, in grant order. Hits of other sets meet the
  target (`l1d_review2_conflict_external`).
- `l1d_errors_random_s1` fails in the simulator and is listed in `dv/known_failures.txt`. A load
  miss there has a failed fill and a dirty victim whose write line also fails. The reference model
  records the victim's write error first, while the specification, which the design follows,
  records the fill error first, because the fill's response comes before the victim's. The case
  came up when external hits of other sets stopped waiting behind a held external access, which
  changed the run's timing. The reference model is not changed here, and the Verilator run of the
  test, with other initial RAM contents, passes.
- The controller's formal checks (`make formal`, jobs `l1d_core.*` and `l1d.*`) are bounded at
  depths 10 to 17 from reset, because property-directed reachability did not finish on either
  harness within 12 minutes. They run at a small size: cache size 0, the tag unit and the RAM
  wrapper replaced by models, 8 doublewords per port, and in the core jobs models of the miss unit
  and the registers. Fills, victims, maintenance, size changes and protection faults are outside
  them. No access reached 4 grant cycles of age within the checked depth, so that none reaches 8,
  which the 4-bit grant sequence needs, rests beyond that depth on the bank scheduling checker of
  every test and on argument. The wait bound of 7 cycles is likewise checked to depth 17 only. A
  miss unit that lets a ninth request out was not caught within depth 13.
- `make coverage` excludes 12 points of the controller, listed with reasons in
  `dv/l1d/coverage_waivers.txt`: ten arms that end in `return`, which Verilator 5.052 never
  counts, and an unreachable default of the miss unit's state. The functions of
  `rtl/fdsp_l1d_pkg.sv` and the interfaces carry no coverage points, and the build with the RAM
  macros adds no line points. The default arm of the bank scheduler's operation state counts as
  hit only through Verilator's random value before the first reset. Several cover points, among
  them maintenance commands 0, 2, 4 and 6 and each blocking operation beside a held access of the
  other port, are reached in one or two runs only, so a change of seeds can leave them unhit. No
  test reaches the wait of a pending blocking operation for an older held store (the `else` arm
  at line 622 of `rtl/fdsp_l1d_bank_arb.sv` in `make coverage`), so that wait is unexercised.
- The RAM wrapper holds its read data between reads with the macro models of `dv/macros/`, which
  are written here; the platform's own model does not promise it. No unit relies on the hold
  (mutant m151 is waived for this reason).
- The random tests leave these unchecked, and count them where they occur: fault-record reads
  while a write error may still be in flight, SRAM stores granted in the last eight cycles before
  a reset, and loads after a reset of rows that were cache before it. The reference model knows
  neither the cycle in which an access reaches M1 nor what such a row held last, so these
  outcomes are checked only in quiet directed cases: record reads granted from one cycle before to
  two cycles after the end of a failed write's response (`l1d_review3_record_read`), a lone SRAM
  store granted zero to four cycles before the first edge with `rst_n` low
  (`l1d_review3_reset_store`), and both ways of one set read from the first cycle after a reset
  (`l1d_review3_reset_rows`). Of these the specification leaves free only a store whose M1 ends
  at the reset edge, where the test accepts either outcome. Load timing after a conflict, a
  cancellation or a stall, the cycle in which `l1d_fault` rises and the stall of a full write
  buffer are checked in directed tests only.
- `l1d_review3_fault_edge` records a write error together with a denied access of port A or of
  port B at one edge. Denied accesses of both ports granted in one cycle are never recorded at
  one edge, because the younger one is cancelled in M1, so in that case the test checks only the
  record that results.
- The protocol models were written alongside the ordering core, not before its RTL, and the rules
  they needed were added to the specification and checked against the RTL afterwards.
- The protocol models stop at four accesses, leave out errors, protection, registers,
  maintenance, size changes and reset, and let a blocking operation last one cycle
  ([model/README.rst](model/README.rst)). The pipeline model has no uncacheable address, two sets
  of one line each, and a second line that never misses, so it checks the order at the
  shared-memory port only for accesses of one line.
- A port posts at most one store at an edge, so a held store and a store in M1 of one port that
  win their banks together post one after the other. Chains of bank losses add cancellations in M1
  beyond the rules' minimum. Both cost cycles, not data.
