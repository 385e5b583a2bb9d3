<!--
  ---------------------------------------------------------------------------
  README.md : Kinvara-LDPC overview, build and results
  ---------------------------------------------------------------------------
-->

# Kinvara-LDPC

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

## Build and test

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Icarus Verilog, gcc and Python 3.11 with NumPy. `make elab`,
`make equivalence`, `make synth` and `make pnr` also need the OpenROAD flow
with the ASAP7 platform in `$FLOW_HOME`, whose libraries give the macros and
cells as black boxes.

| Command         | What it runs                                                      |
|-----------------|-------------------------------------------------------------------|
| `make lint`     | Verilator `-Wall` and slang on the default and layout builds      |
| `make elab`     | Yosys check for latches, loops, undriven and multiply driven nets |
| `make test`     | Register header check, model self-tests, unit and top-level tests |
| `make ci`       | `lint`, `elab`, `test`, `formal`, `coverage` and `mutants`, as run by `.ci/run` |
| `make perf`     | Throughput case, cycles per back-to-back frame                    |
| `make params`   | Parameter builds, each with a bit-exact smoke run                 |
| `make accuracy` | Frame error rate against the floating-point model                 |
| `make formal`   | SymbiYosys proof of the scoreboard, bounded at 22 cycles          |
| `make coverage` | Line, branch and cover-point coverage of the unit and top tests   |
| `make mutants`  | The 30 one-line RTL faults of `dv/mutants/mutants.tsv`            |
| `make equivalence` | eqy proofs of the mutants that no test can kill               |
| `make synth`    | Synthesis at ZMax 128                                             |
| `make pnr`      | Place and route at ZMax 32 from the same config and SDC           |

Build products go to `build/`. `make ci` needs about 10 GB of free disk
for its simulator builds.

## Measured results

The following table lists the targets and the make target that measures each.

| Result                                                     | Target        | Measured         | Measured by     |
|------------------------------------------------------------|---------------|------------------|-----------------|
| Cycles per frame, 8 x 40 profile, Z = 128, ten iterations  | at most 1,800 | 1,510            | `make perf`     |
| Frame errors where floating point fails 5% of 4,000 frames | at most 7.5%  | 5.90%            | `make accuracy` |
| Standard cells per lane at ZMax 128, macros apart          | at most 700   | 1,206 (missed)   | `make synth`    |
| Worst setup slack at 320 MHz, ZMax 128, before placement   | at least 0    | +118 ps          | `make synth`    |
| Routed at ZMax 32, router DRC and slack at both corners    | clean         | not run          | `make pnr`      |

The floating-point model fails 5.00% of the 4,000 frames at Eb/N0 2.99 dB,
and every RTL frame is bit-exact against the fixed-point model. The synthesis
at ZMax 128 has 154,337 standard cells and 182 macros. The
throughput figure is the steady-state interval between status beats of six
back-to-back frames with early termination off.

## Known issues

- Area is 1,206 standard cells per lane against 700 (`make synth`). Two
  reduction passes took it from 1,384. The two weighting circuits of each
  lane (old C2V rebuild and new C2V) and the two-minimum update dominate, and
  the compressed message storage needs the read-side rebuild.
- The scoreboard proof of `make formal` is bounded at 22 cycles. k-induction
  and abc pdr did not converge on the harness, so no unbounded proof exists.
  The proof covers the issue, write-back and verdict logic of `kvr_sched`,
  not its edge fetch or frame control, which only the unit testbench checks.
- `make pnr` (layout at ZMax 32) and the gate-level Icarus run of the
  synthesized netlist from unknown state have not been run.
- Mutant 24 of `dv/mutants/mutants.tsv` survives and is waived without a
  proof. Its extra loop pass writes past the end of two arrays, which is
  equivalent by inspection. The eqy setup for `kvr_cnu` at ZMax 16
  (`dv/mutants/eqy/cnu.eqy`) splits into tens of thousands of partitions and
  proved about 2,200 of them in 25 minutes before it was stopped.
- The record memories at ZMax 128 tile into 109 `fakeregfile_32x46` macros,
  most of whose rows are unused. Macro area is counted apart from the cell
  target but is larger than it needs to be.
