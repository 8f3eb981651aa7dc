# Francolin-DSP execute cluster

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

## Features

- Fetch of 256-bit fetch packets over valid/ready with any number of wait states, every port
  driven from a flop, an eight-entry stream-tagged fetch buffer, and requests in the order
  dispatch uses them: the current stream while it holds fewer packets than the oldest branch has
  cycles left, then that branch's target and its next three packets.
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
| `make lint` | Verilator `-Wall` and slang on the shipped build, with and without the bound checkers |
| `make elab` | Synthesis reads the whole design and must find no latch, loop, undriven or multiply driven net |
| `make test` | Every unit and cluster test of `dv/tests.mk` in the simulator and in Verilator; ends with `N passed, M failed` |
| `make kernels` | The FIR, matrix-vector and complex binary32 FIR kernels (`make fir`, `make matvec`, `make cfir`), checked against generated results, with their throughput beside the requirement |
| `make coverage` | Line and branch coverage of `rtl/` over the cluster tests, and the cover points of `dv/tb/fdsp_cover.sv` |
| `make formal` | SymbiYosys proofs of `formal/`, and the same properties bound into cluster tests in the simulator |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test, or compared with the design after elaboration where its row names an equivalence proof |

Outside CI you can run `make synth`, which synthesizes the cluster at the slow corner and
reports the worst path of each pipeline stage into `build/synth/`, with the cells and flops of
the front end (`u_fetch`, `u_expand` and `u_dispatch`) beside those of the whole cluster. You can
then run `make pnr`, which lays the cluster out (see Layout below).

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

Setup is timed at the slow corner (WC, 0.63 V, 100 C) and hold at the fast corner (BC, 0.77 V,
25 C), both with the RVT cells. The clock is 2,500 ps with 50 ps of uncertainty. Every input and
output has a minimum delay of 0 and a maximum delay of 30% of the period. The exceptions are the
data grants and `l1d_stall`, which come from flops in the memory and have 25%, and `boot_addr`,
which is a static strap and has a false path.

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

`build/pnr/summary.txt` holds the results of all three. On four cores of a machine shared with
other work, the layout took about 90 minutes, most of it in global placement (20 minutes) and in
the clock tree step with its hold repair (27 minutes).

## Measured results

Every figure below names the make target that measured it. Kernel figures are with zero-wait
data memory, as the requirements state them.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| 64-tap real 16-bit FIR over 1,024 outputs | at least 30 MACs per cycle | 31.78 with zero-wait program memory; 26.25 with random-wait program memory (435 fetch stall cycles) | `make fir` |
| Complex 16-bit matrix-vector | at least 90% of two complex matrix products per cycle | 96.6% with zero-wait program memory (7 fetch stall cycles); 60.5% with random-wait program memory | `make matvec` |
| Complex binary32 FIR | at least 7.5 multiplies per cycle | 7.87 with zero-wait program memory (15 fetch stall cycles); 4.60 with random-wait program memory | `make cfir` |
| Interrupt to first handler packet, no branch in flight | within 16 cycles | 8 cycles; 15 with an 8-cycle NOP in progress | `make test` (`top_irq_latency`) |
| Synthesis, ASAP7 RVT, slow corner, 2.5 ns | no negative setup slack | 0 ps by the synthesis tool's layout estimate; -368 ps (E3 and E4 of .M) with ideal clocks before buffering; 254,679 cells, 27,013 flops, 34,206 um2 | `make synth` |
| Front end in synthesis | none | 73,873 of the 254,679 cells and 10,755 of the 27,013 flops (`u_fetch` 6,602 and 2,481, `u_expand` 64,545 and 7,876, `u_dispatch` 2,726 and 398) | `make synth` |
| Layout, setup at WC, 2.5 ns | no negative setup slack | worst +20.8 ps, total negative slack 0 | `make pnr` |
| Layout, hold at BC | no negative hold slack | worst -1.37 ps, total -21.8 ps (missed, see Known issues); +43.5 ps at WC | `make pnr` |
| Layout, routing | every net routed, no DRC violation | 0 unrouted nets, 0 routing DRC violations | `make pnr` |
| Layout, size | none | core 73,426 um2 (271 um square), 371,890 cells without fill and taps, 28,933 flops, utilization 61.0% | `make pnr` |
| Routed netlist against the RTL | proved equal | equivalent (mode replace, registers free), 29 minutes on three cores | `make pnr` (its proof step, run alone, see Known issues) |
| Routed netlist from X, `loop_kernel` | passes, every control output known after reset | passes, no cycle with an unknown control output | `make pnr` |
| Mutants | every one killed, at most two waived | 106 rows, from 8 to 11 in each unit and 53 in control logic: 101 killed, 3 proved equivalent (m088, m105, m120), 2 waived (m108, m111); 1 min 45 s with three jobs | `make mutants` |
| Formal proofs | pass | dispatch order and packet size, result latency of .L, .S, .M, binary32 and .D/loads, load/store transfers under stall: all proved unbounded | `make formal` |
| Line and branch coverage | 90% each | lines 97.3% (1863 of 1915) and branches 95.0% (782 of 823) of `rtl/` before exclusions, 100% of both after the 93 listed exclusions, all 71 cover points hit, all 106 cluster tests passed | `make coverage` |

The random-wait program-memory runs are reported and not held to the requirements, which are
stated for zero-wait memories. The program-memory model delivers about 0.43 fetch packets per
cycle there, less than the kernels need.

## Known issues

Each line is a known failure, a missed or unconfirmed target, or a weakness of the checks, with
its reason.

- `fe_switch_full_rate` fails (listed in `dv/known_failures.txt`): a branch into a target stream
  that needs a new fetch packet every cycle loses 2 cycles in 4 branches with zero-wait program
  memory, because only the target and its successor are fetched ahead of the current stream. The
  plan's switch at no cost is therefore not met. The same effect makes the matrix-vector and
  complex FIR loops stall one cycle at every second loop-back (7 and 15 stall cycles).
- With random-wait program memory the kernels reach 26.25 MACs per cycle, 60.5% and 4.60
  multiplies per cycle. The program-memory model then delivers less than one fetch packet per
  cycle, fewer than the loops consume.
- Synthesis meets the clock by its layout estimate with no time to spare (0 ps). With ideal
  clocks before buffering, seven of the seventeen path groups of `make synth` are negative, the
  worst being the E3 and E4 stages of .M (-368 ps), `rst_n` into the expansion windows
  (-263 ps), the E1 stage of .L and .S (-228 ps) and the fetch-to-expansion path (-205 ps).
  After layout of the earlier RTL, setup was met at the slow corner with +20.8 ps (`make pnr`).
- `make pnr` fails on hold at the fast corner: -1.37 ps worst and -21.8 ps in total after
  extraction of the routed layout, the worst at the E2 product registers of the .M units
  (`u_m2.product[195]`, whose enable holds its value through one gate back to its own input).
  Hold was repaired to zero on the global route's estimate, and the routed wires took it back
  below. A margin for the hold repair (`HOLD_SLACK_MARGIN`) has not been tried.
- The layout figures were measured on the RTL before the DC decode stage, the rebalanced
  binary32 add pipe, the registered flag events, the narrower late select of E1 and the
  carry-save .M tiles were merged.
  That RTL gave 275,007 cells, 28,975 flops and 36,795 um2 in `make synth`, with +7 ps by the
  estimate. `make pnr` has not been run on the current RTL.
- In the one full run of `make pnr`, the proof step stopped at a job file that the equivalence
  checker refused. The step was fixed and then run alone on the netlist written from the global
  route's database, which differs from the routed netlist only in its first comment line, and
  against the same RTL. That proof passed, but no run of `make pnr` has passed all its steps.
- The layout figures come from the netlist of `make synth` before it grouped the cells by module.
  The grouped netlist has the same cells, area and path-group slacks, but the cells of the glue
  logic have new names, so `make pnr` on it lays it out again, and that run has not been made.
- The .M units round normal binary32 products in E4 and not in E3 as the plan suggests; the
  unit's synthesis estimate left +51 ps there.
- The front end is 73,873 of the 254,679 cells (`make synth`), and the expansion unit alone is
  64,545 of them.
- The 64-tap FIR kernel does not follow the plan's schedule, which needs more pair loads than
  the .D units have slots with the FIR window as specified. It runs two output groups per side
  instead.
- `top_random_illegal_header_s1` to `_s3` fail (listed in `dv/known_failures.txt`): a fetch
  packet whose header has layout field 0 is expanded as seven 32-bit body words, and its packets
  issue. The specification makes each of its eight slots an undefined encoding.
- The reference model sets EFR bit 31 only when two of its own writes land on one register,
  which legal programs never do. A double write by the design is reported by the monitor as an
  unexpected register write, so no test sees the bit set by hardware.
- The cover points of interrupts against pipeline states are taken from the reference model's
  view: "stall" means stall cycles right before the boundary packet, "multi-cycle NOP" an
  interrupt that was held by a NOP's empty cycles, and "return in flight" one that was held by a
  B IRP or B NRP in flight.
- The formal proofs leave out the fetch unit and pipeline control, and prove the side-A units
  only; side B is checked by the same properties in simulation.
- `make coverage` excludes 93 points, listed with reasons in `dv/coverage_waivers.txt`. Of these,
  53 are arms that end in `return`, which Verilator 5.052 never counts even when they are taken,
  34 lie in functions that fold to constants during elaboration, and 6 are defaults and an
  internal-error flag that no program can reach. The binary32 rounding module
  (`rtl/fdsp_fp_round.sv`) is no longer instantiated in the cluster, so these figures leave it
  out. Only its unit test `fp_round` runs it.
- The three equivalent mutants elaborate to netlists identical to the design's, which the mutant
  rule takes as their proof, so it relies on the elaborator folding each change correctly. For a
  netlist that differs, the rule runs the unit's eqy script instead.
- Mutants m108 and m111 of dispatch survive and are waived, with their reasons in
  `dv/mutants/waivers.tsv`. Each changes only a dispatch output that no consumer reads at that
  time, which was found by reading the RTL, and no proof of the whole cluster was tried.
- Rows are drawn per unit by `dv/mutants/mutate.py draw --quota`, and a row leaves the table only
  when it does not build or its line is gone, as the commit that drops it says.
