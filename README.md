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

- 256 ray slots, four of them reserved for the first ray of each epoch, up
  to 8 candidate instances per ray, eight box-bound lanes and four trilinear
  sampler lanes, one pass per cycle.
- 64 KB brick cache in eight parity banks of eight ways, each sub-bank kept
  in two copies so that two lanes can read it at once, 16 MSHRs with merged
  secondary misses, hit-under-miss, filled lines pinned until their waiters
  have looked them up, reservations for rays that find the MSHR file full,
  and error lines for failed fills.
- Four live scene epochs with reference counts, commit by copy tokens that
  flow through the pipeline, per-epoch invalidate lists and an indirection
  range invalidate, retirement reports in sequence order and job abort. The
  first ray of a job waiting for a new epoch is read ahead, so it is
  admitted a few cycles after the COMMIT.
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
eight seeds of the scene-change stress test among them, closing with a line
`N passed, N failed`) and `make elab` (Yosys through read_slang: no latch,
combinational loop, undriven or multiply driven net). `.ci/run` installs what
it needs and runs the same command.

Other targets: `make top TEST=<name> SEED=<n> BUILD=<build>` runs one
top-level test, `make perf` the long performance runs, `make soak` sixteen
long seeds of the stress test, `make coverage` the regression with line and
branch coverage and its report per unit, `make model` the Murphi models
(needs the Debian package rumur), `make formal` the SymbiYosys proofs of the
formal build, `make synth-unit UNIT=<unit>` one unit through ASAP7 synthesis
and timing, `make synth` and `make pnr` the full design and the layout build.
Synthesis keeps the unit hierarchy and reports the worst path of every unit.

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, Python 3 with
NumPy, and for the flow targets OpenROAD with the ASAP7 platform.

## Measured results

The figures below were measured in this repository. Each names the target
that produced it.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Ray-steps per cycle, 8-candidate lists, 200-cycle memory latency, at most one candidate selected per step | at least 0.8 | 1.00 (252 rays in flight, hit rate 1.00, 1.00 passes per step) | `make perf`, test `perf` |
| Same, on `overlap.scene`, where a typical step selects two to four candidates and 3% select five or more, steady window | at least 0.8 | 0.936 (252 slots occupied, hit rate 1.00, 1.07 passes per step, 0.04 lanes per step replayed for sub-bank conflicts), equal from the counters and from a probe on the write-back | `make perf`, test `overlap_perf` |
| Same, on the baked scene `perf.scene` over the whole run (cold misses and the tail included) | none | 0.87, 1.01 passes per step, 0.01 replays per step, hit rate 0.99 | `make perf`, test `scene` with `+measure` |
| First new-epoch ray admitted after a commit, free slots | at most 16 cycles | 4 cycles (COMMIT_WAIT) | `make perf`, test `commit_perf` |
| Same, every slot occupied and the older job still admitting, from the COMMIT write's response | at most 16 cycles | 6 cycles (COMMIT_WAIT 4) | `make perf`, test `overlap_commit` |
| Step throughput over the 4,000 cycles around a commit | within 10% of steady state | 0.996 (`commit_perf`), 0.993 under the overlap load (`overlap_commit`) | `make perf` |
| Rays within 2 LSB of the NumPy float64 model | at least 99% | 99.56% of 4,096 rays (`mixed.scene` and `mixed_blend.scene`, every shape kind, rotated and scaled instances, blend on and off); 99.6% of 800 rays (`visibility.scene`) | `make test`, test `scene` seeds 6, 7 and 4 |
| Results equal to the bit-exact models | every ray | every ray of every baked scene and every top-level test | `make test` |
| Worst setup slack per unit, 2.5 ns, ASAP7 slow corner, after synthesis, default memory limit | not negative | +296 ps (chf_bcache) to +1,471 ps (chf_regs); chf_box +545, chf_xform +783, chf_trilin +735, chf_bcache +296, chf_rayq +862, chf_epoch +1,060, chf_mem +1,075, chf_result +1,174, chf_cone +660, chf_fold +713 | `make synth-unit UNIT=<unit>`, each run on its unit before the final merge |
Both builds pass `make lint`, `make test` and `make elab`. `make ci` took
about twelve minutes on eight cores from a clean clone. The Murphi models pass
`make model` in about four minutes.

## Known issues

Each line is a missed target, a check not yet run, or a known weakness.

- The two-copy sub-banks and their rotated row mapping change the cache
  architecture and have not had the review that the plan had. The pipeline
  model and rule 10 of the protocol models document still describe fill
  beats that wait for an idle way, and the models were not rerun. The copies
  double the bank macros (128 in the full build, 32 in the layout build).
- Four of the 256 ray slots are reserved, one per epoch slot, for the first
  ray of each epoch. A run with one live epoch therefore holds at most 253
  rays, against the 256 of the step-rate target's condition.
- The 16-cycle admission bound after a commit holds only for a job that is
  among the four oldest jobs not completed and whose first ray has been read
  ahead. A job further back in the ring waits until it is fetched.
- With smooth blending, unselected candidates enter the blend as one box
  floor, so two unselected instances within the blend radius of each other
  give a step distance above the true blended one, and a ray can pass
  through the fillet between them.
- A ray waiting for a cache way can lose the way to a new miss on the same
  set any number of times, so one ray can starve while the unit makes
  progress. A lane that hit its pinned line but replayed for a bank conflict
  or a fill beat loses the pin.
- The testbench's scene builder gives instances a margin wider than their
  grid's clearance around the geometry, which the specification no longer
  allows. Results stay defined and are checked bit for bit, but such scenes
  do not show the rendering that a legal scene would. The baked scenes
  obey the rule except the deliberately tight capsule of the shapes cases.
- `make synth` on the full-size design has not finished at the default
  memory limit. With the hierarchy kept and the limit raised, an earlier
  tree took 90 minutes (843,743 cells, 173,413 µm², 106 macros, worst setup
  slack +350 ps) against an aim of well under an hour. The time went to an
  optimisation pass that, in a flat run, removed a constant bit of the
  cone's d·d side-band one stage per pass, and to ABC on the waiter masks,
  the pass FIFO and the register file's staging bank, which was 8,192 flops
  read through a 256-way select. The divider and multiplier registers now
  carry no bit that is zero by construction, and the instance records sit
  on a RAM in chf_regs, but chf_epoch still keeps a flop copy of them (16
  records of 505 bits) because the copy tokens take their record one cycle
  after the index, without a valid bit. `make synth` has not been rerun
  since.
- The per-unit timing figures above were taken on each unit's tree before
  the final merge.
- `make pnr` has not been run. The netlist reset check in Icarus has not
  been run.
- The mutant target is not yet part of the build. `make coverage` has not
  yet finished a complete run, so its figures are not known.
- `make formal` proves its properties per unit under assumptions on the
  unit's inputs. The t property of chf_cone is a bounded proof (BMC, 64
  cycles), monotonic t and aperture are proved for each step and not across
  the cone RAM, and no cover trace checks the assumptions for vacuity. The
  top-level tests have not yet been run with the new properties.
- On `shapes_small.scene`, 3 of 96 rays differ from the float64 model by 3 or
  4 LSB (96.9%). The two models part at t of about 0.1, with d / (2 d_prev)
  between 0.32 and 0.49, through a small difference in d, not at the y and h
  rule's discontinuity.
- No test has yet been seen to reach 32 reads outstanding (cover
  `c_reads_full`, 21 seen), or an abort in the cycle in which a job closes
  its admission. The tests `reads_full` and `abort_close` target them but
  have not yet been run.
- The directed tests of the protocol model cases (`proto_c1` to `proto_c5`)
  have only been run against the fixed design. The pipeline model does not
  include pinned lines.
- chf_bcache meets three rules of the protocol models in a delayed form: a
  freed or released MSHR is reserved for a full-file waiter one to two cycles
  later from a registered pick (no ray without a reservation may allocate
  meanwhile), and a pass group issued before a grant can use the
  reservation. The models were not rerun with that timing.
- The 64-ray layout build's step rate has not been measured since the loop
  was shortened.
