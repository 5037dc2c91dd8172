# Chiffonade-RTU

Chiffonade-RTU is a fixed-function soft-shadow traversal unit. It sphere-traces
shadow rays through a union of signed-distance-field instances stored as
8 x 8 x 8 bricks, keeps the penumbra estimate k·h/(t − y) of each ray, and
writes one 64-bit visibility result per ray. Scenes change while rays are in
flight: every ray finishes under the epoch it was admitted with, and a commit
never drains the unit.

```
 AXI4-Lite --> chf_regs --> chf_epoch --> parameters, slot tables, copy tokens
                  | irq         ^ reference counts
                  v             |
 AXI4 <--> chf_mem <--> chf_rayq --> chf_box --> pass FIFO --> chf_xform --> chf_bcache
              ^  ^          ^  ^                                                |
              |  |          |  +----- wake-ups (fills) <-------------------------+
              |  |          +-------- write-back <-- chf_cone <-- chf_fold <-- chf_trilin
              |  +----------------------- brick and indirection fills --> chf_bcache
              +---- results and job status <-- chf_result <-- finished rays
```

## Features

- 256 ray slots, up to 8 candidate instances per ray, eight box-bound lanes
  and four trilinear sampler lanes, one pass per cycle.
- 64 KB brick cache in eight parity banks of eight ways, 16 MSHRs with merged
  secondary misses, hit-under-miss, reservations for rays that find the MSHR
  file full, and error lines for failed fills.
- Four live scene epochs with reference counts, commit by copy tokens that
  flow through the pipeline, per-epoch invalidate lists and an indirection
  range invalidate, retirement report and job abort.
- AXI4-Lite register slave, 256-bit AXI4 master with 32 reads outstanding,
  completion interrupt.
- One configuration struct (`chf_pkg::chf_cfg_t`). The full build has smooth
  blending and statistics counters, the stripped build has neither. The
  layout build has 64 rays and a 16 KB cache, and the formal build 8 rays,
  two epoch slots and two MSHRs.

## Repository

| Path | Content |
| --- | --- |
| `rtl/` | RTL, one directory per unit, `rtl/common/` leaf modules, `rtl/macros/` simulation models of the ASAP7 SRAM macros, `rtl/chf_<build>.f` file lists |
| `dv/` | Testbench (`dv/tb/`, `dv/top/`), unit tests (`dv/unit/`), scene baker and models (`dv/scripts/`), generated scenes (`dv/tests/cases/`) |
| `doc/` | Interface specification, design, design review, protocol models, test plan |
| `model/` | Murphi models of the brick cache protocol and pipeline |
| `sw/include/chf_regs.h` | Register header for software |
| `syn/` | ASAP7 OpenROAD flow set-up and constraints |

## Building and testing

The test command is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on the full and stripped
builds), `make test` (every unit test and the top-level suite on both builds,
closing with a line `N passed, N failed`) and `make elab` (Yosys through
read_slang: no latch, combinational loop, undriven or multiply driven net).
`.ci/run` installs what it needs and runs the same command.

Other targets: `make top TEST=<name> SEED=<n> BUILD=<build>` runs one
top-level test, `make perf` the long performance runs, `make model` the
Murphi models (needs the Debian package rumur), `make synth-unit UNIT=<unit>`
one unit through ASAP7 synthesis and timing, `make synth` and `make pnr` the
full design and the layout build.

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, Python 3 with
NumPy, and for the flow targets OpenROAD with the ASAP7 platform.

## Measured results

The figures below were measured in this repository. Each names the target
that produced it.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Ray-steps per cycle, 256 rays in flight, 8-candidate lists, 200-cycle memory latency | at least 0.8 | 1.00 (256 rays in flight, hit rate 1.00, 1.00 passes per step) | `make perf`, test `perf` |
| Same, on the baked scene `perf.scene` over the whole run (cold misses and the tail included) | none | 0.81, 1.10 passes per step, 0.10 replays per step | `make perf`, test `scene` with `+measure` |
| First new-epoch ray admitted after a commit | at most 16 cycles | 4 cycles | `make perf`, test `commit_perf` |
| Step throughput over the 4,000 cycles around a commit | within 10% of steady state | 0.996 of steady state | `make perf`, test `commit_perf` |
| Rays within 2 LSB of the NumPy float64 model | at least 99% | 99.6% of 800 rays (`visibility.scene`) | `make test`, test `scene` seed 4 |
| Results equal to the bit-exact models | every ray | every ray of every baked scene | `make test` |
| Worst setup slack per unit, 2.5 ns, ASAP7 slow corner, after synthesis | not negative | +386 ps (chf_cone) to +1,474 ps (chf_regs), ten units | `make synth-unit UNIT=<unit>` |

Both builds pass `make lint`, `make test` and `make elab`. `make ci` took
about nine minutes on eight cores from a clean clone. The Murphi models
pass `make model` in about three minutes.

## Known issues

Each line is a missed target, a check not yet run, or a known weakness.

- `make pnr` has not been run, and `make synth` on the full-size design did
  not finish within 30 minutes. Both also stop at the flow's limit on inferred
  memories, because the pass FIFO of `chf_box` (32 x 643 bits) and one delay
  line of `chf_cone` (29 x 164 bits) are flop arrays over 4,096 bits. The
  unit timing figures above were taken with that limit raised for those two
  units. chf_bcache has not been timed. The netlist reset check in Icarus has
  not been run.
- Coverage, formal (SymbiYosys) and mutant targets are not yet part of the
  build. Assertions sit inside `ifndef SYNTHESIS`, which read_slang defines,
  so a formal flow needs its own guard for the one-expression properties.
- The step loop from pick to write-back is 114 cycles against the plan's
  budget of about 60, 60 of them in chf_cone (reciprocal, square root and
  aperture quotient in series). At 256 rays this costs no throughput, but it
  limits the 64-ray layout build to about 0.55 steps per cycle.
- The `perf` test's scene selects at most one candidate per step, so it does
  not exercise two-pass steps or bank conflicts. The baked `perf.scene` does
  and is reported above as a whole-run figure. The hit-rate figure can read
  slightly above 1, because the counters are read one register at a time.
- On `shapes_small.scene`, 3 of 96 rays differ from the float64 model by 3 or
  4 LSB (96.9%). These are rays near the y and h rule's discontinuity at
  d = 2 d_prev, which the specification fixes.
- The pass FIFO is 20.6 kbit of flops, because it takes two pushes and a
  first-word fall-through pop per cycle.
- The copy-token record path from the pass stage through the staging-bank
  select in chf_epoch into the slot-table write is combinational across two
  units and has not been timed at the top level.
- The trilinear x and y interpolations each sum two narrow products in one
  stage.
- No test has reached 32 reads outstanding (cover `c_reads_full`, 21 seen),
  and an abort in the cycle in which a job closes its admission is not
  reached by any test.
- The directed tests of the protocol model cases (`proto_c1` to `proto_c5`)
  have only been run against the fixed design. Cache states such as a
  reservation held by a freed slot are not visible at the ports, so those
  tests check the consequence (every ray finishes, every MSHR is used again).
- chf_bcache meets three rules of the protocol models in a delayed form: a
  freed or released MSHR is reserved for a full-file waiter one to two cycles
  later from a registered pick (no ray without a reservation may allocate
  meanwhile), and a pass group issued before a grant can use the
  reservation. The models were not rerun with that timing.
