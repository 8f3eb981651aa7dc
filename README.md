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
found in the two reviews of the plan and what covers each. Software sees the control registers
through [sw/fdsp_regs.h](sw/fdsp_regs.h).

## Features

- Fetch of 256-bit fetch packets over valid/ready with any number of wait states, an eight-entry
  stream-tagged fetch buffer, and prefetch of the oldest pending branch target and its successor.
- Fetch-packet headers with 16-bit compact instructions (up to 14 instructions in a fetch packet),
  and execute packets that span two fetch packets.
- Dispatch of one execute packet of up to eight instructions per cycle, multi-cycle NOP, and
  precise exceptions for undefined encodings, unit conflicts, cross-path conflicts, write
  collisions (predicate aware, against writes in flight) and return conflicts.
- Two register files of 32 x 32 flops with single, pair and quad reads and seven write ports each,
  bypass from the result registers and a late select in E1, and one 64-bit cross path each way.
- .L and .S units: 32-bit scalar instructions, 8-, 16- and 32-bit lane instructions in saturating
  or wrapping lane mode with a sticky saturation flag, pack and unpack (including the rounding,
  saturating pack), bit fields, and a four-stage binary32 pipe (two-lane add and subtract,
  int32 conversions) with all IEEE 754 rounding modes, subnormals and sticky flags.
- .S branches (PC-relative, register, `B IRP`, `B NRP`) with five delay slots and up to five
  branches in flight, `MVK`, `MVKH` and `MVC`.
- .M units of sixteen shared 17x17 tiles in four stages: 16x16 multiplies, dot products, the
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
| `make mutants` | The 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test |

Outside CI you can run `make synth`, which synthesizes the cluster at the slow corner and
reports the worst path of each pipeline stage into `build/synth/`.

The RTL is in `rtl/` (`rtl/fdsp_cluster.f` is the shipped file list and `rtl/fdsp_checkers.f`
adds the bound checker modules). The testbench is in `dv/`: memory models, the instruction-set
reference model and the bound monitor in `dv/tb/`, test programs in `dv/tests/`, unit testbenches
in `dv/unit/`, generated vectors with their generators in `dv/tests/cases/`, and figures typed in
from published tables in `dv/tests/fixtures/`.

## Measured results

Every figure below names the make target that measured it. Kernel figures are with zero-wait
data memory, as the requirements state them.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| 64-tap real 16-bit FIR over 1,024 outputs | at least 30 MACs per cycle | 31.78 with zero-wait program memory; 26.25 with random-wait program memory (435 fetch stall cycles) | `make fir` |
| Complex 16-bit matrix-vector | at least 90% of two complex matrix products per cycle | 96.6% with zero-wait program memory (7 fetch stall cycles); 60.5% with random-wait program memory | `make matvec` |
| Complex binary32 FIR | at least 7.5 multiplies per cycle | 7.87 with zero-wait program memory (15 fetch stall cycles); 4.60 with random-wait program memory | `make cfir` |
| Interrupt to first handler packet, no branch in flight | within 16 cycles | 8 cycles; 15 with an 8-cycle NOP in progress | `make test` (`top_irq_latency`) |
| Synthesis, ASAP7 RVT, slow corner, 2.5 ns | no negative setup slack | +7 ps by the synthesis tool's layout estimate; -284 ps (E2 tile) with ideal clocks before buffering; 275,007 cells, 28,975 flops, 36,795 um2 | `make synth` |
| Mutants | every one killed, at most two waived | 29 of 30 killed; m004 proved equivalent (after elaboration); none waived | `make mutants` |
| Formal proofs | pass | dispatch order and packet size, result latency of .L, .S, .M, binary32 and .D/loads, load/store transfers under stall: all proved unbounded | `make formal` |
| Line and branch coverage | 90% each | lines 97.5% and branches 95.2% of `rtl/` before exclusions, 100% after the 86 listed exclusions; all 71 cover points hit, without the data of the tests in `dv/known_failures.txt` | `make coverage` |

The random-wait program-memory runs are reported and not held to the requirements, which are
stated for zero-wait memories. The program-memory model delivers about 0.43 fetch packets per
cycle there, less than the kernels need. Place and route (`make pnr`) is not built yet, so no
figure above comes from a routed layout.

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
- Timing is met only by the synthesis tool's layout estimate (+7 ps). With ideal clocks before
  buffering, ten of the seventeen path groups of `make synth` are negative, the worst being the
  .M tile stage (-284 ps), the binary32 add of .L and .S (-253 ps) and the fetch-to-expansion
  path (-201 ps). No layout has been made (`make pnr` is not built), so no routed figure, hold
  check, equivalence proof of a routed netlist or gate-level test exists yet.
- The .M units round normal binary32 products in E4 and not in E3 as the plan suggests; the
  unit's synthesis estimate left +51 ps there.
- The front end is about 117,000 of the 275,000 cells, mostly the two 8-slot windows and their
  queues of expanded slots.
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
- `make coverage` excludes 86 points, listed with reasons in `dv/coverage_waivers.txt`, most of
  them branch arms that end in `return`, which Verilator 5.052 never counts.
- The equivalence proof of mutant m004 compares netlists after elaboration, so it relies on the
  elaborator folding the dead choice correctly.
