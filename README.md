<!--
  ---------------------------------------------------------------------------
  README.md : Kinvara-LDPC overview, build and results
  ---------------------------------------------------------------------------
-->

# Kinvara-LDPC

This repository holds three blocks of one test chip, each with its own top,
file list, documents and make targets, and each usable without the others:
the Kinvara-LDPC decoder, described first, the carrier recovery block
Kinvara-BPS and the transport framer Kinvara-FRM, each described in its own
section at the end. They share only the RAM and clock-gate wrappers and the
bus-functional models of the testbenches.

Kinvara-LDPC is a layered weighted min-sum LDPC decoder IP in SystemVerilog.
It decodes quasi-cyclic codes that are loaded at run time, with a learned
weight and offset for every base-graph edge and every iteration, on 128 lanes
at a target clock of 320 MHz on ASAP7.

```
              AXI4-Lite                                         irq_o
                  |                                               ^
        +---------v-----------------------------------------------+---+
        |                           kvr_csr                           |
        +----+----------------+-----------------+---------------^-----+
             | jobs           | edges           | weights       | retire
             v                v                 v               |
        +------------+   +-----------+     +----------+         |
s_axis->| kvr_ingest |-->| kvr_sched |---->| kvr_wram |         |
        +------------+   +-----------+     +----------+         |
             |             |       |            |               |
             | copy        | reads | steps      | weights       |
             v             v       +-------+    |               |
        +-------------------+              v    v               |
        |    APP memory     |  +---------+  +---------+         |
        |    (kvr_top)      |->| kvr_rot |->| kvr_cnu |         |
        +-------------------+  +---------+  +---------+         |
                  ^                 |            |              |
                  |                 v            |              |
                  |          +------------+      |              |
                  |          | kvr_egress |------|--------------+
                  |          +------------+      |
                  |                 |            |
                  |                 v m_axis     |
                  +------------------------------+
                             write-back
```

## Features

- Codes of up to 12 layers by 48 columns, lifting size Z any multiple of 8
  from 16 to ZMax (128 by default), for codewords of up to 6,144 bits.
- Up to 512 circulants of row degree up to 32 in one edge table, shared by up
  to eight loaded profiles.
- A weight (6 bits in steps of 1/32 by default) and a 3-bit offset per edge
  and per iteration. A weight of 1.0 with offset 0 gives plain min-sum.
- Up to 32 iterations per job, with optional early termination.
- A queue of eight tagged jobs. Every accepted job returns its decided
  information bits and one status beat (tag, iterations, converged, bits
  changed, error flags) in submission order.
- Hitless reloads. Writes that would change a profile in use are refused and
  counted, and every other profile can be reloaded while decoding runs.
- 32-bit AXI4-Lite control, 64-bit AXI4-Stream input and output, one
  interrupt.
- One configuration struct. ZMax, AppWidth (7 to 9) and WeightWidth (4 to 8)
  are build parameters.

The Kinvara-LDPC Interface Specification describes the ports, registers and
decoding rules, and the Kinvara-LDPC Architecture describes the design. The
register header for software is in `sw/`.

## Release 1.0

Release 1.0 has every feature of the specification, and no data corruption
or hang is known. It misses one figure of the specification, the standard
cells per lane, which the known issues list with its best value. `make pnr`
lays out the `kvr_cnu` block at ZMax 32 with every net routed, no router
DRC violation and no negative slack at either corner, and Kinvara-BPS and
Kinvara-FRM likewise. The layout of `kvr_top` with the block passes global
routing with no overflow and no negative slack, and its detailed routing
has not been run to its end, so the layout criteria of a release are not
confirmed for the top (known issues).

## Build and test

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Icarus Verilog, lcov 2, gcc and Python 3.11 with NumPy. `make elab`,
`make equivalence`, `make synth`, `make pnr` and the gate-level checks also
need the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME`, whose
libraries give the macros and cells as black boxes. `.ci/run` installs lcov
and ccache, imports NumPy or installs it (from Debian's packages first, and
into a virtual environment under `build/` where the system Python refuses
pip), and runs `make ci`.

| Command            | What it runs                                                        |
|--------------------|---------------------------------------------------------------------|
| `make lint`        | Verilator `-Wall` and slang on the default and layout builds        |
| `make elab`        | Yosys check for latches, loops, undriven and multiply driven nets   |
| `make test`        | Register header check, model self-tests, unit and top-level tests   |
| `make formal`      | SymbiYosys proofs of the scoreboard, the edge stream and their link |
| `make coverage`    | Line and branch coverage by `verilator_coverage` and lcov, and the test plan's cover points, then `bps-coverage` |
| `make mutants`     | The 30 one-line RTL faults of `dv/mutants/mutants.tsv`              |
| `make params`      | Parameter builds, each with multi-frame bit-exact cases, the weighting and ingest sweeps and the register map |
| `make ci`          | `lint`, `elab`, `test`, `formal`, `coverage`, `mutants` and `params`, with the unit and top-level tests run in the coverage builds, the Kinvara-BPS targets `bps-lint`, `bps-elab`, `bps-coverage`, `bps-params`, `bps-formal` and `bps-mutants`, and the Kinvara-FRM targets `frm-lint`, `frm-elab` and `frm-test`, as run by `.ci/run` |
| `make perf`        | Throughput case, cycles per back-to-back frame                      |
| `make accuracy`    | Frame error rate against the floating-point model                   |
| `make equivalence` | eqy and Yosys proofs of the mutants that no test can kill           |
| `make synth`       | Flat synthesis at ZMax 128 and a hierarchical run for cells per unit, then `bps-synth` and `frm-synth` |
| `make pnr`         | Layout of the `kvr_cnu` block and of `kvr_top` at ZMax 32 from the same config and SDC, then `bps-pnr` and `frm-pnr` |
| `make gate-smoke`  | Smoke case on the synthesized ZMax 32 netlist (after `make pnr`)    |
| `make gate-xcheck` | Control outputs known after reset, netlist started from X in Icarus |

Both gate-level checks take the routed netlist instead with `NETLIST=routed`
(for example `make -C dv/gate smoke NETLIST=routed`).

Build products go to `build/`. `make ci` needs about 10 GB of free disk for
its simulator builds. The runs outside CI are `perf`, `accuracy`,
`equivalence`, `synth`, `pnr`, `gate-smoke` and `gate-xcheck`.

`make ci` runs the unit and top-level tests once, in the coverage builds, and
runs the proofs beside the simulations. Every simulator build compiles through
ccache, with its cache in `build/ccache`, so an object whose generated C++ has
not changed is taken from the cache. The mutation check gains most from this,
because each of its copies differs from the RTL in one line.

The following table gives the processor time (user and system) of each CI
target, measured with `JOBS=4` on an eight-core machine that other builds
kept at a load average of 20 to 55. The wall-clock times of
that machine do not represent an idle one and are not given.

| Target                       | Processor time |
|------------------------------|----------------|
| `lint`                       | 5 s            |
| `elab`                       | 12 s           |
| `sw-check` and `model-tests` | 2 s            |
| `formal`                     | 518 s          |
| `coverage`                   | 1,810 s        |
| `mutants`                    | 3,020 s        |
| `params`                     | 542 s          |
| Total                        | 5,909 s        |

`.ci/run` took 109 minutes of wall time on four cores of the eight-core
machine (`taskset -c 4-7`, so `JOBS=4`), on a clean clone with an empty
HOME, with 216 minutes of user and 13 minutes of system time, while layouts
ran on the other cores. Every target passed, `frm-test` with 76 of 76
top-level runs. An earlier run on all eight cores with little else running
took 35 minutes.

`.ci/run` with every Kinvara-BPS target took 4,805 s (80 minutes) on two
cores of the eight-core machine (`taskset -c 0,1`, so `JOBS=2`), on a clean
clone with an empty HOME, against the limit of 100 minutes. It used 144
minutes of user and 11 minutes of system time. A layout ran on the other six
cores during its first 57 minutes. The mutant runs of
Kinvara-BPS build each copy anew but share the generated cases, which do not
depend on the RTL, and a copy stops at its first failed case.

### Layout setup

`make synth` and `make pnr` take every block of the repository, one after
another. A block that fails does not stop the others, and the target fails
when any block failed, naming it. The decoder at ZMax 32 synthesizes to
about 54,000 cells. A design past 40,000 cells may be laid out unit by
unit, and `make pnr` lays the decoder out in two parts from one config and
one SDC. `kvr_cnu` (the lanes and the record
memories) is laid out first as a hard block through the flow's `BLOCKS`
rules, with its own abstract and per-corner timing libraries. `kvr_top`
follows at ZMax 32 with every other unit (`kvr_rot`, `kvr_csr`,
`kvr_ingest`, `kvr_egress`, `kvr_sched` and `kvr_wram`) and the block as a
macro. Every unit is thus in one of the two layouts, and the top times the
paths across the block's boundary with the block's libraries at both
corners. A block whose LEF is older than its sources or flow settings is
laid out again. Kinvara-BPS and Kinvara-FRM are laid out whole.

Every layout takes its flow settings from `syn/flow.mk`, and the configs
(`syn/config.mk`, `syn/kvr_cnu/config.mk`, `syn/bps_config.mk` and
`syn/frm_config.mk`) give only the design, sources, macros and floorplan.
The following table gives the floorplan of each layout.

| Layout        | Utilization | Macro halo | Signal layers | Power grid pins |
|---------------|-------------|------------|---------------|-----------------|
| `kvr_cnu`     | 40%         | 4 um       | M2 to M6      | M6              |
| `kvr_top`     | 50%, the block counted as used | 4 um | M2 to M7 | M7       |
| `kvr_bps_top` | 45%         | 2 um       | M2 to M7      | M6              |
| `kvr_frm_top` | 45%         | 2 um       | M2 to M7      | M6              |

The register-file macros hold M1 to M4 and have every pin on one edge. The
block's signals therefore route up to M6, which gives a horizontal layer
over the macros, and its grid ends on M6, which the top's M7 stripes reach
from above. The placer sets the block's macros side by side along its
edges, and a 4 um halo leaves 8 um channels between them, in which the rows
beside the pins take the clock and hold buffers. The clock tree gives
macros more than 5 um apart leaf buffers of their own, because a leaf
shared by a row of macros reached their clock pins through several hundred
picoseconds of wire after global routing. The block's clock pin is placed
on its top edge between the macro columns (`syn/kvr_cnu/pins.tcl`). Its
port delays are taken from the clock arrival at one of its ungated flops
(`KVR_PORT_REFERENCE`), so after clock tree synthesis each corner assumes
that the top's clock arrives with that flop's insertion delay at that
corner. Hold is repaired to a margin of 20 ps (known issues of
Kinvara-BPS). The hold repair of the top may add buffers up to 40% of its
instances (`syn/repair.tcl`) instead of the repair's default of 20%,
because the clock tree of the top matches the insertion delay inside the
block, which leaves every input port several hundred picoseconds short of
its minimum delay before repair. Spare macro data columns repeat the data
bits rather than taking tie cells, and the register-file write masks are
tied to 1.

The flow runs on as many threads as the machine has cores (`CORES` in
`syn/Makefile`). Each layout ends with a report of routed and unrouted
nets, router DRC violations, worst and total negative setup and hold slack
at the WC and BC corners, cells, macros and core area. It fails on any
unrouted net, router DRC violation or negative setup or hold slack at
either corner, on a port that starts or ends no path of the minimum or the
maximum delay at either corner, on a warning of the timing checks
(unconstrained endpoints, ports without input or output delay, unclocked
registers, combinational loops), and on a clock other than the 320 MHz of
the specification. The synthesis report of each block fails on negative
setup slack. `make -C syn pnr-drc` counts the router's DRC markers by rule,
nearest cell type and distance to a macro, and
`make -C syn pnr-clock BUILD=../build/pnr ZMAX=32 CLOCK_BLOCK=kvr_cnu`
reports the block's clock tree after clock tree synthesis (buffer levels,
buffers and insertion delay at WC and BC of each branch), and without
`CLOCK_BLOCK` that of the top.

## Measured results

The following table lists the targets and the make target that measured each.

| Result                                                               | Target           | Measured                                            | Measured by                           |
|----------------------------------------------------------------------|------------------|-----------------------------------------------------|---------------------------------------|
| Cycles per frame, 8 x 40 profile, Z = 128, ten iterations            | at most 1,800    | 1,510 mean, 1,510 worst                             | `make perf`                           |
| Frame errors where floating point fails 5% of 4,000 frames           | at most 7.5%     | 5.90%                                               | `make accuracy`                       |
| Standard cells per lane at ZMax 128, macros apart                    | at most 700      | 1,111 (missed)                                      | `make synth`                          |
| Worst setup slack at 320 MHz, ZMax 128, before placement             | at least 0       | +118 ps                                             | `make synth`                          |
| Layout of `kvr_cnu` at ZMax 32: unrouted nets, router DRC violations | 0 and 0        | 0 and 0 of 37,131 nets                              | `make pnr`                            |
| Layout of `kvr_cnu`: worst setup and hold slack at WC and at BC      | at least 0       | +855.5 and +31.1 ps, +1,695.0 and +11.8 ps          | `make pnr`                            |
| Layout of `kvr_top` with `kvr_cnu`: unrouted nets, router DRC violations | 0 and 0      | no global routing overflow; detailed routing not finished (missed) | `make pnr`                            |
| Layout of `kvr_top` with `kvr_cnu`: worst setup and hold slack at WC and at BC | at least 0 | +354.7 and +20.5 ps at the worst corner after global routing; routed figures not measured (missed) | `make pnr`                    |
| Gate-level checks on the routed netlist of the top                   | pass             | not run (missed)                                    | `make gate-smoke`, `make gate-xcheck` |

The floating-point model fails 5.00% of the 4,000 frames at Eb/N0 2.99 dB,
and the RTL fails 5.90% of them, counted from its output beats. The
throughput figures are the mean and the worst of six intervals between the
status beats of eight back-to-back frames, with the first interval left out
and early termination off, and `make perf` fails when any interval is above
the target.

The synthesis at ZMax 128 has 142,259 standard cells and 183 macros. The
hierarchical run of the same configuration splits the cells by unit as the
following table shows. It keeps every unit boundary, so its total is higher
than the flat figure.

| Unit                       | Cells   | Per lane |
|----------------------------|---------|----------|
| kvr_cnu_lanes              | 120,381 |    940.5 |
| kvr_cnu outside the lanes  |     987 |      7.7 |
| kvr_rot                    |  14,424 |    112.7 |
| kvr_csr                    |   5,042 |     39.4 |
| kvr_ingest                 |   5,046 |     39.4 |
| kvr_egress                 |   2,880 |     22.5 |
| kvr_sched                  |     464 |      3.6 |
| kvr_sched_fetch            |     952 |      7.4 |
| kvr_sched_issue            |   2,701 |     21.1 |
| kvr_sched_wback            |     505 |      3.9 |
| kvr_sched_verdict          |     418 |      3.3 |
| kvr_wram                   |   2,367 |     18.5 |
| kvr_top own logic          |   1,397 |     10.9 |
| Total, hierarchical        | 157,564 |   1231.0 |
| Flat run                   | 142,259 |   1111.4 |

## Known issues

Every item below has a line and a reason. None is a known data corruption or
hang.

- Area is 1,111 standard cells per lane against 700 (`make synth`, ZMax 128).
  Three-way select levels in the rotator, clock-gated registers in the
  register block, ingest, egress and sequencer, and the write-order lists in
  a register file brought it down from 1,206. The lanes hold 940 cells per
  lane (per-unit table of `make synth`), and the two weighting circuits of
  each lane are the largest part of them. Restricted-column arrays, a per-weight
  saturation limit and a plain multiplier were tried on copies of the lane,
  and none was smaller in the flat synthesis. The only change found that
  comes near 700 stores the weighted C2V magnitude, which the compressed
  message storage of the specification rules out.
- The register block is split into its bus, profile table, job queue and
  counter modules. The flat ZMax 32 synthesis gave 53,779 cells after the
  split against 51,983 just before it, while the netlists before technology
  mapping differ by three gates. Logic-neutral changes of the source (the
  order of two sections, the name of one wire) move the mapped figure by
  several hundred cells, so the difference is taken as mapping noise. At
  ZMax 128 the lanes, whose RTL is unchanged, went from 117,230 to 120,381
  cells between two runs of `make synth` with changes elsewhere only.
- A one-stage rotator fed straight from the APP memory, with the APP read
  moved two cycles later, was smaller only with each rotation level kept as
  its own module, because flat synthesis grows that network. It also changes
  the pipeline, so it has not been taken.
- The layout of `kvr_top` with `kvr_cnu` has not been routed to its end.
  Its run (41,029 cells and 18 macros, the block among them, in a core of
  71,970 square micrometres) passed global routing with no overflow, +354.7
  ps of setup and +20.5 ps of hold slack at the worst corner. Its detailed
  routing was stopped at 80% of the first pass, after 21 minutes on eight
  threads and at 17.7 GB, so that the machine could take the CI run, and its
  routed figures and the gate-level checks of its routed netlist were not
  measured. That run was placed against the abstract of the block taken
  after the block's global routing, so that the two runs overlapped. The
  abstract written after the block's final step has the same LEF, line by
  line, and its WC and BC timing libraries replaced the earlier ones before
  the top's clock tree synthesis, while the top's synthesis and placement
  used the earlier ones. `make pnr` from a clean checkout runs the block and
  then the top, and that order has not been run whole for the present
  settings. The router's memory (17.7 GB part way through its first pass)
  leaves little room for other jobs on a 24 GB machine.
- The clock tree of `kvr_top` gives its flops 580 ps (BC) to 880 ps (WC) of
  insertion delay at the register block, most of it a chain of delay buffers
  that matches the insertion delay inside `kvr_cnu`. Every input port, whose
  minimum input delay is 94 ps from the clock port, then needs several
  hundred picoseconds of hold delay. After global routing the hold repair
  had fixed every path (+20.5 ps at the worst corner, 1,473 buffers in that
  step). Balancing the top's tree without the block's insertion delay would
  move that hold delay to the inputs of the block, and it was not tried.
- Technology mapping runs without a delay target for both blocks, because the
  flow looks for the clock period in the SDC with a pattern that does not match
  its `create_clock` line, which takes the period from a variable. Both
  blocks meet setup before placement (+118 ps at ZMax 128 and +1,712 ps for
  Kinvara-BPS), and the mapping was not repeated with a target.
- The gate-level checks ran on synthesized ZMax 32 netlists, not on a routed
  one. `make gate-xcheck` passed on the netlist of the current RTL (53,779
  cells), with every listed control output known for 400 cycles after reset
  and every clock-gate test enable tied to 0. `make gate-smoke` passed its
  case on the netlist of the earlier RTL (52,591 cells) and was not repeated. The smoke build uses simple models of
  three sequential cells (`DFFHQx4`, `DFFASRHQNx1`, `ICGx1`), because Verilator
  passes data through two of the library's flop models on one clock edge. The
  Icarus check uses the library models.
- The scoreboard proof of `make formal` holds in every state of a decode and
  after its end (k-induction of length 2 with helper invariants), and a second
  proof shows that the prefetch queue of `kvr_sched_fetch` presents the edge
  stream that the first one assumes. A third proof links them. It shows by
  k-induction, for any inputs of `kvr_sched`, that an entry is popped only
  while the queue presents one and that no two of pop, start and flush fall
  in one cycle. Beyond these rules the frame control of `kvr_sched` (frame
  accept, copy, final pass, back-to-back decodes) is outside the proofs and is
  checked by the `sched` unit testbench and the top-level cases. The second
  proof also assumes that the held frame fields change only after a start,
  which is checked in simulation only.
- Mutants 17, 21 and 22 (eqy) and 24 (a Yosys equivalence script) of
  `dv/mutants/mutants.tsv` survive every test and are proved equivalent by
  `make equivalence` at ZMax 16 only. The proof of mutant 24 rests on the
  slang frontend dropping a write past the end of an array, as IEEE 1800
  requires, so both netlists come out identical.
- The coverage figures count as a branch every coverage point on a line that
  holds more than one, which is looser than a count of decisions, so the 90%
  gate of `make coverage` is easy to meet.
- The record memories at ZMax 128 use 12 and 3 of the 32 rows of their 109
  `fakeregfile_32x46` macros. No macro of the platform with a read and a
  write port is smaller per bit of width (the Kinvara-LDPC Architecture,
  section 7).
- Three top-level checks rest on more than the Interface Specification
  states. The interrupt timing check watches only `irq_o`, so it is sharp only
  where the raised bit is the only one enabled, as in `test_irq_sources` and
  `test_both_errors`. `test_irq_sources` assumes that a register write takes
  effect by its write response. `test_queue_hold` takes its bound of at most
  three frames accepted behind a held output from the release of a channel
  slot at the end of its frame's final pass (the Kinvara-LDPC Architecture,
  section 6.3), because the interface fixes only the lower bound.
- The CI takes 80 of its 100 minutes on two cores (build and test above).
  `coverage` and `mutants` take most of it, and the top-level cases run about
  twice as slowly in the coverage build as in the plain one.
- No top-level case reaches a counter wrap at 2^32, because the counters
  are read-only and about 10^10 bus cycles would be needed.
- `test_access_timing` checks the one-cycle bound on host accesses to the
  edge table for decodes that meet one, two, three and 51 to 60 accesses,
  with input and output traffic running and the output stalled part of the
  time. These decode times are taken from the start and end of decoding
  inside `kvr_sched`, because the span at the ports also holds stream
  stalls. The densest decode has an access open in under half of its cycles,
  not back to back. The bound is far from tight on the current RTL. The
  densest decodes took at most 7 cycles more and two or three accesses at
  most one, so a bound one cycle tighter still passes, and only a design that
  costs more than one cycle per access fails the check. No cycle bound is
  checked for host weight accesses, for which the specification gives none.

# Kinvara-BPS

Kinvara-BPS is the carrier recovery companion of the decoder and is usable
without it. It recovers the carrier phase of dual-polarization 64-QAM symbols
by blind phase search, detects and corrects cycle slips with pilot symbols and
flags likely slip positions. It has its own top (`kvr_bps_top`), file list
(`rtl/kvr_bps_top.f`) and make targets, and it shares only the RAM and
clock-gate wrappers with the decoder.

```
           s_axil                                              irq_o
             |                                                   ^
   +---------v---------------------------------------------------+----+
   |                           kvr_bps_csr                            |
   +------+----------------------------------^---------------^--------+
          | registers                        | activity      | checks
          v                                  |               |
   +----------------+  slots   +----------------+   +----------------+
   | kvr_bps_ingest |--------->| kvr_bps_metric |   |                |
   +----------------+    |     +----------------+   |                |
     ^        ^          |             | distances  |                |
     |        |          |             v            |                |
 s_axis       |          |     +----------------+   |                |
              |          |     | kvr_bps_window |   | kvr_bps_derot  |
              |          |     +----------------+   |                |
              |          |             | estimates  |                |
              |          |             v            |                |
              |          |     +----------------+   |                |
              |          |     | kvr_bps_track  |-->|                |
              |          |     +----------------+   |                |
              |          +------------------------->|                |
              |            symbols                  +----------------+
              |                                             | beats
              |  credits   +----------------+               |
              +------------| kvr_bps_egress |<--------------+
                           +----------------+
                                   |
                                   v m_axis
```

## Features

- Blind phase search over B = 32 test phases in one quadrant (16 or 64 by
  build), G = 8 of them per cycle, so one DP symbol is taken every B / G
  cycles (80 MSym/s at 320 MHz in the default build).
- Each polarization is estimated on its own, so an arbitrary phase between X
  and Y costs nothing.
- Window of 2N + 1 symbols with N from 1 to 31 at run time, truncated at the
  ends of a burst and never spanning two bursts.
- Unwrapping with a jump flag against a run-time threshold, and pilots every K
  symbols from two 15-bit LFSRs for acquisition of the absolute quadrant and
  for cycle-slip correction, with an event FIFO and per-polarization slip
  counters.
- Output of the derotated symbol, its 64-QAM decisions, its phase index and
  its flags, with the burst marks of the input.
- 32-bit AXI4-Lite control, 64-bit AXI4-Stream input and output, one
  interrupt. Registers written during a burst take effect at the next burst.
- One configuration struct. TestPhases, PhasesPerCycle, SampleWidth (8 to 10),
  DistWidth (5 to 7) and MaxHalfWindow are build parameters.

The Kinvara-BPS Interface Specification describes the ports, registers and
arithmetic, the Kinvara-BPS Architecture the design, the Kinvara-BPS Design
Review the review findings and the Kinvara-BPS Test Plan the tests.

## Build and test

The block's targets are listed below. `make ci` runs `bps-lint`, `bps-elab`,
`bps-coverage` (which holds every run of `bps-test`), `bps-params`,
`bps-mutants` and, beside the simulations, `bps-formal`.

| Command                | What it runs                                                        |
|------------------------|---------------------------------------------------------------------|
| `make bps-lint`        | Verilator `-Wall` and slang on the default build                    |
| `make bps-elab`        | Yosys check for latches, loops, undriven and multiply driven nets   |
| `make bps-test`        | Unit testbenches of the metric and window, model self-tests and the top-level cases |
| `make bps-coverage`    | `bps-test` in coverage builds, line and branch figures with a 90% gate, and the test plan's cover points |
| `make bps-params`      | Six parameter builds that hold every legal value of each build parameter, each bit-exact on a short case list |
| `make bps-formal`      | k-induction proofs of the symbol flow and of the register block's same-cycle rules, their deliberate test bugs and the register properties under random traffic |
| `make bps-mutants`     | The one-line RTL faults of `dv/mutants/bps_mutants.tsv`             |
| `make bps-equivalence` | eqy proofs of the mutants that no test can kill, and a control on a killed one each |
| `make bps-perf`        | Cycles per back-to-back 4,096-symbol burst                          |
| `make bps-accuracy`    | Symbol error ratio against the floating-point BPS                   |
| `make bps-synth`       | Flat synthesis and timing of the default build, and cells per unit  |
| `make bps-pnr`         | Place and route of the default build from the shared flow settings and SDC |
| `make bps-gate-smoke`  | A top-level case bit-exact on the routed netlist (after `make bps-pnr`) |
| `make bps-gate-xcheck` | Control outputs known for 400 cycles after reset, routed netlist started from X in Icarus |

## Release 1.0

Release 1.0 of Kinvara-BPS has every feature of the Kinvara-BPS Interface
Specification and meets its throughput, accuracy and cell targets and every
release criterion of the specification. Its layout routes every net with no
router DRC violation and no negative setup or hold slack at WC and BC, and
both gate-level checks pass on the routed netlist.

## Measured results

The following table lists the targets and the make target that measured each.

| Result                                                        | Target          | Measured        | Measured by         |
|---------------------------------------------------------------|-----------------|-----------------|---------------------|
| Cycles per back-to-back 4,096-symbol burst, N = 15, K = 32    | at most 16,460  | 16,444          | `make bps-perf`     |
| Symbol error ratio at the float model's 1e-2 (22.55 dB Es/N0) | at most 1.100e-2 | 1.020e-2       | `make bps-accuracy` |
| Standard cells in the default build, macros apart             | at most 30,000  | 28,072          | `make bps-pnr` (synthesis step) |
| Worst setup slack at 320 MHz before placement                 | at least 0      | +1,712 ps       | `make bps-pnr` (synthesis step) |
| Lines and branches of the block's RTL after exclusions        | at least 90%    | 100% and 100%   | `make bps-coverage` |
| Cover points of the Kinvara-BPS Test Plan hit                 | all             | all             | `make bps-coverage`, `make bps-test` |
| Flow and register properties proved by k-induction            | all             | 14 of 14 tasks  | `make bps-formal`   |
| Mutants killed, proved equivalent or waived                   | all             | 42 of 42        | `make bps-mutants`  |
| Router DRC violations and unrouted nets after routing         | 0 and 0         | 0 and 0 of 29,975 | `make bps-pnr`   |
| Worst setup and hold slack after routing at WC                | at least 0      | +1,333.7 ps and +55.9 ps | `make bps-pnr` |
| Worst setup and hold slack after routing at BC                | at least 0      | +2,128.1 ps and +11.4 ps | `make bps-pnr` |
| Top-level cases bit-exact on the routed netlist               | pass            | 2 of 2          | `make bps-gate-smoke` |
| Control outputs known for 400 cycles after reset              | pass            | pass            | `make bps-gate-xcheck` |

The floating-point BPS fails 9.998e-3 of the 524,288 single-polarization
symbols (both polarizations of the 262,144 symbols of 64 bursts) at
22.55 dB with a linewidth-symbol-time product of 2e-5, and the RTL fails
1.020e-2 of them, bit-exact with the fixed-point model. The ratio was measured again on the released RTL, with the
same result. The synthesis
has six register-file macros (four `fakeregfile_128x64` for the distance
history and two `fakeregfile_64x64` for the symbol store and the output FIFO).
The registered input ready with its hold added 352 cells to the ingest unit
(865 to 1,217 in the hierarchical run) and 799 to the flat figure, part of
which is run-to-run variation of the metric unit with unchanged RTL. The
hierarchical figures of the other units are of the RTL before that change.

| Unit                | Cells  |
|---------------------|--------|
| kvr_bps_metric      | 13,438 |
| kvr_bps_derot       |  6,519 |
| kvr_bps_window      |  5,794 |
| kvr_bps_csr         |  3,231 |
| kvr_bps_ingest      |  1,217 |
| kvr_bps_egress      |    853 |
| kvr_bps_track       |    367 |

## Known issues

Every item below has a line and a reason. None is a known data corruption or
hang.

- The layout holds 31,115 cells in a core of 11,693 square micrometres, and
  its router took 49 minutes and 9.1 GB on three threads. The flow adds
  1,464 hold buffers, because it repairs hold to a margin of 20 ps. A run on
  an earlier RTL without that margin routed every net with no DRC violation
  but ended with -3.8 ps of hold slack at BC (-42.2 ps in all) on paths into
  register-file macro pins, where the extraction after detailed routing took
  a few picoseconds from the estimate after global routing. The BC hold
  slack of +11.4 ps is the smallest margin of the layout.
- The gate-level smoke build replaces the sequential cells of the netlist by
  the simple models of `dv/gate/asap7_seq_cells.v`, because Verilator passes
  data through two of the library's flop models on one clock edge, and fails
  when a sequential cell has no such model. The Icarus check uses the
  library models.
- The flow proofs of `make bps-formal` hold at two builds with G = 8 and
  MaxHalfWindow = 3, B = 16 (C = 2) and B = 32 (C = 4). The input bound is
  proved there as 2C - 1 cycles (3 and 7), and it is exact. The same
  properties run as assertions in every simulator build of the block with
  the bound 2C - 1, which is checked only in simulation for other values of C
  and MaxHalfWindow. Two cut points free the
  window's estimate and the derotator's products in the flow proof, which can
  only add behaviours. The flow proof and the register proof name internal
  signals of the units in their helper invariants.
- The counter wrap at 2^32 is reached only in the induction step of the
  register proof on `kvr_bps_csr`, where the counters are free, and its
  deliberate test bug is caught from a free start rather than from reset. No
  case reaches a wrap, because it needs 2^32 events.
- The same-cycle cases find the cycle of an internal event (a slip, a pilot,
  a count or a STATUS set) through the ports of `kvr_bps_csr`, because the
  top ports do not show it. Only the first-beat writes and the counts of
  first beats take their cycle from the ports.
- A start mark that arrives in an open burst while every credit is taken
  waits at the port until a credit returns, because the ready is computed a
  cycle ahead without the mark. The flush of the open burst starts only then.
  Nothing is lost, and `restart_credit` runs the case.
- Mutant rows 24 and 38 of `dv/mutants/bps_mutants.tsv` survive every test
  and are waived. Row 24 changes the reset value of the derotator's
  acquisition flag, which the first centre of every burst rewrites before it
  is read. Row 38 changes the reset value of the held beat's `tlast`, which is
  written in the cycle the hold is filled and read only while it issues. Rows
  16, 29 and 37 survive as well and are proved equivalent by
  `make bps-equivalence`. The proof of row 16 leaves the argmin tree's
  scratch array out of the matching, because the mutant writes an entry of it
  that no later level reads. Rows 32 to 43 were drawn after the input hold
  was added, rows 38 to 43 with `draw.py --changed` on the lines of that
  change.
- The two expression points of the output FIFO's skid register that need
  read data and a full skid register together are never hit.
  `make bps-formal` proves them unreachable on `kvr_bps_egress`.
- Coverage is measured at the default build and in the unit builds. The other
  parameter builds run their short case lists bit-exact but are not measured.
- The output decisions are taken from the full-precision derotation, so a
  LEVEL field can differ from the level of the rounded output symbol within
  half a unit of a decision boundary. Deciding the rounded point gave a symbol
  error ratio of 1.139e-2, above the limit of 1.100e-2 (`make bps-accuracy`).

# Kinvara-FRM

Kinvara-FRM is the transport framer companion of the decoder and is usable
without it. Its transmitter maps a constant-rate client stream into frames
spread over L lanes of 32-bit words, with room in every frame for the parity
rows of an external FEC code. Its receiver finds the frame on every lane of
the uncorrected line, removes the skew between the lanes, restores their
order and delivers the client stream. The FEC mode can be switched while
traffic runs, in either direction, with no client beat lost, repeated or
reordered. It has its own top (`kvr_frm_top`), file list
(`rtl/kvr_frm_top.f`) and make targets, and it shares only the RAM and
clock-gate wrappers with the other blocks.

```
  s_axil ---------------------> kvr_frm_csr -------------------------> irq_o
                                 |  ^   ^ table, protection, counters
                 table, enables  v  |   |
  s_axis --> kvr_frm_tx <--- kvr_frm_switch <---------------+
                 |      fields        | schedule            | read overheads
                 v                    v                     |
             line_tx_*    line_rx_* --> kvr_frm_lane (x L) --> kvr_frm_deskew
                                                                    |
                                                                    v
                          m_axis <-- kvr_frm_egress <-- kvr_frm_deframe
```

## Features

- L = 4 lanes by default (2 to 8 by build), lane frames of M = 1,024 words
  (256 to 4,096), a deskew store of 128 words per lane in a register-file
  macro, for a skew of up to 64 words.
- Frame with an alignment word, a lane marker with the lane number and the
  BIP-8 of the previous frame, an overhead protected by a CRC-8, and data
  rows split evenly between payload rows and FEC rows. The transmitter marks
  every row's kind and the frame's mode on a side band for an external
  encoder, and leaves the FEC rows at zero.
- Lock from any bit offset at the uncorrected line: an exact search at all 32
  offsets, then a tolerance of 3 bit errors at the expected position, and
  modes or countdowns taken only when two lanes agree.
- Delivery of the payload rows alone, or of every data row with its kind and
  mode for a decoder placed after the receiver. Frame, loss and last marks.
- Hitless switching between eight loaded modes with a request, an answer and
  a countdown of 1 to 7 frames in each direction, a timeout, and protection
  of every mode table entry in use. Every other entry can be reloaded while
  traffic runs.
- 32-bit AXI4-Lite control, AXI4-Stream client input and output of L x 32
  bits, one interrupt.

The Kinvara-FRM Interface Specification describes the ports, registers, frame
format and protocol, the Kinvara-FRM Architecture the design, the Kinvara-FRM
Design Review the review and model findings and the Kinvara-FRM Test Plan the
tests. The register header for software is `sw/kvr_frm_regs.h`.

## Build and test

The block's targets are listed below. `make ci` runs `frm-lint`, `frm-elab`
and `frm-test`.

| Command              | What it runs                                                        |
|----------------------|---------------------------------------------------------------------|
| `make frm-lint`      | Verilator `-Wall` and slang on three builds (L = 4, 2 and 8)        |
| `make frm-elab`      | Yosys check for latches, loops, undriven and multiply driven nets   |
| `make frm-test`      | Register header check, unit testbenches of the lane, the deskew unit and the deframer, model self-tests, every top-level case checked by the reference model, and the lock time |
| `make frm-params`    | Builds with L = 2, L = 8 and M = 4,096, each on two cases           |
| `make frm-perf`      | Rate, idle rows and latency at L = 4, M = 1,024 for P = 1,020, 765 and 127 |
| `make frm-mutants`   | The one-line RTL faults of `dv/mutants/frm_mutants.tsv`             |
| `make frm-synth`     | Flat synthesis and timing of the default build, and cells per unit  |
| `make frm-pnr`       | Place and route of the default build from the shared flow settings and SDC |
| `make model`         | The two Murphi models of the switching protocol, with rumur        |

`make model` needs the Debian package `rumur`, which `.ci/run` does not
install, because the models run outside CI.

## Measured results

The following table lists the targets and the make target that measured each.

| Result                                                        | Target          | Measured        | Measured by         |
|---------------------------------------------------------------|-----------------|-----------------|---------------------|
| Standard cells in the default build, macros apart             | at most 25,000  | 23,952          | `make frm-synth`    |
| Worst setup slack at 320 MHz before placement                 | at least 0      | +1,742 ps       | `make frm-synth`    |
| Router DRC violations and unrouted nets after routing         | 0 and 0         | 0 and 0 of 28,764 | `make frm-pnr`    |
| Worst setup and hold slack after routing at WC                | at least 0      | +1,311.0 ps and +62.6 ps | `make frm-pnr` |
| Worst setup and hold slack after routing at BC                | at least 0      | +1,861.9 ps and +19.2 ps | `make frm-pnr` |
| Top-level runs passing, each checked by the reference model   | all             | 76 of 76        | `make frm-test`     |
| First payload beat after the lanes start, worst of 36 runs    | at most 5 frame periods | 3.17 | `make frm-test` |
| Frames at a bit error ratio of 1e-2 with no lock, alignment or frame lost | 1,000 | 4,000 of 4,000 over four seeds | `make frm-test` (`line_error_rate`) |
| Switches between random modes, both ways at once, no loss or idle row | 200 | 200 each way | `make frm-test` (`switch_many`) |
| Beats delivered and taken per frame, idle rows, P = 1,020, 765, 127 | P, P and 0 | P, P and 0 over 11 frames each | `make frm-perf` |
| Latency from the latest lane's word to `m_axis`               | at most 16 cycles | 8 cycles        | `make frm-perf`     |
| Protocol models, states and time                              | pass            | 13,247,253 and 6,644,105 states, 125 s and 201 s | `make model` |

The hierarchical synthesis of `make frm-synth` splits the cells as below. The transmitter and
the output FIFO give every FIFO entry its own clock gate in place of a hold
multiplexer per bit.

| Unit                  | Cells  |
|-----------------------|--------|
| kvr_frm_lane (4)      |  6,527 |
| kvr_frm_tx            |  4,651 |
| kvr_frm_deframe       |  4,571 |
| kvr_frm_csr           |  3,623 |
| kvr_frm_egress        |  3,569 |
| kvr_frm_deskew        |  1,355 |
| kvr_frm_switch        |    773 |

## Known issues

Every item below has a line and a reason.

- The layout holds 29,938 cells in a core of 10,219 square micrometres, and
  its router took 103 minutes and 8.4 GB on two threads. It was run before
  the clock tree setting of `syn/flow.mk` that gives distant macros leaf
  buffers of their own, and was not run again after that change.
- The synthesized and routed netlists of Kinvara-FRM have not been
  simulated. The block has no gate-level targets yet.
- The formal proofs named by the architecture plan (ordering and exactly-once
  delivery, the countdown, table protection and alignment at L = 2, M = 32)
  are not written, and no coverage figure of the block's RTL is measured.
- The 30 mutant rows of `dv/mutants/frm_mutants.tsv` were drawn and
  committed, and their test (the short case list `make -C dv/frm quick`)
  passed on the unchanged RTL in 536 s, but no row has been run to its end,
  because each copy rebuilds the testbench. `make frm-mutants` is therefore
  not part of `make ci` yet, and no survivor is known or waived.
- At a bit error ratio of 1e-2 a frame can still be lost in two ways, whose
  figures are computed, not measured. The row-0 check, with its tolerance of
  6 bits, drops a frame with a probability of 1.1e-7 at L = 4 (5.4e-8 at
  L = 2, 2.2e-7 at L = 8), from the binomial tail of more than 6 errors in a
  32-bit word. A frame also gets an unknown mode (rule 4 of section 6.5 of
  the Kinvara-FRM Interface Specification) when every lane but one fails its
  overhead CRC and the one good overhead carries errors that pass the CRC and
  change MODE or ROWS, so that it confirms no mode. The undetected error
  patterns of the CRC-8 over the 64 overhead bits that touch MODE or ROWS,
  counted by weight (4, 6 and above), occur with a probability of 1.9e-5 per
  overhead. With a CRC failure probability of 0.47 for each other lane, the
  loss is 8.0e-6 per frame at L = 4 (0.008 frames in 1,000), 1.8e-5 at
  L = 2 (0.018 frames in 1,000, a loss in about one run of 1,000 frames in
  56) and 8.1e-7 at L = 8. The `line_error_rate` runs, four seeds of 1,000
  frames at L = 4, lost none.
- The round trip of the link is not checked by the block. A request made
  after TX_EN is set or after a reset is protected from an answer to an
  older request only when SWITCH_CFG.TIMEOUT covers the round trip, as the
  Interface Specification requires of the host.
- A request that starts while the far end sends a stale answer equal to the
  one it will give this request ignores that answer and runs to its timeout.
- The checker takes a frame as clean when the BIP-8 of every lane checked
  good in the next frame, and then requires its delivered rows to equal the
  sent rows. A synthetic trace of `kvr_frm_synth.py` (kind `errors`, L = 2,
  M = 128, DeskewDepth 32, bit error ratio 1e-2, seed 7) delivered a beat
  one bit away from its sent row in a frame marked clean, and the checker
  failed it. Whether the BIP-8 missed the error or the frame was paired with
  the wrong BIP was not found. The top-level runs at 1e-2 passed.
- When a request ends on a refuse and this end is reset before the row 0
  of the next frame, the reference model does not expect the FAILED_SWITCH
  increment, because it takes the end of a request from the next frame
  sent. `reset_stale_refuse` waits one frame after the refuse before its
  reset, so no case reaches this.
- The `reset_one_edge` case cannot detect a property that looks back over
  several edges across a reset, because a reset at the top also clears the
  receive enable on which those properties depend. The lane and deskew unit
  testbenches run one-edge resets with the enable held.
- The `late_accept` case sets a timeout of one frame, so the accept arrives
  after the timeout in most runs but not in every one. Which case the seed
  gives is not asserted.
- The same-cycle cases see the cycle of an internal event (a comparison of a
  table entry, a counter increment) only through the ports, so they sweep
  the access across a window and accept both outcomes where the order is
  free.
- The testbench build compiles one C++ file of about 11 MB for the cases,
  which takes several minutes and cannot be split by Verilator, because the
  case tasks use variables of the testbench module.
