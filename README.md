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

- 256 general ray slots and, after them, one reserved slot per epoch slot
  for the first ray of each epoch (260 slots in all), up to 8 candidate
  instances per ray, eight box-bound lanes and four trilinear
  sampler lanes, one pass per cycle.
- 64 KB brick cache in eight parity banks of eight ways, each sub-bank kept
  in two copies so that two lanes can read it at once, 16 MSHRs with merged
  secondary misses, hit-under-miss, filled lines pinned until their waiters
  have looked them up, reservations for rays that find the MSHR file full,
  a priority turn that serves one starved ray at a time with a stated bound
  on every ray's wait, and error lines for failed fills. A write that moves
  the atlas (ATLAS_BASE) removes every cached brick.
- Four live scene epochs with reference counts, commit by copy tokens that
  flow through the pipeline, per-epoch invalidate lists and an indirection
  range invalidate, retirement reports in sequence order and job abort. The
  first ray of a job waiting for a new epoch is read ahead, so it is
  admitted a few cycles after the COMMIT. A waiting job whose epoch can no
  longer take a slot fails with EPOCH_STALLED, and writes that would move
  a running ring or the atlas are refused, so no register sequence or ring
  content stops the unit. The rules that the unit cannot check are listed
  as the software contract.
- Four job slots, each released when its job's last ray is admitted, and a
  completion table of 32 jobs that keeps completion in ring order, with
  status writes issued back to back.
- AXI4-Lite register slave, 256-bit AXI4 master with 32 reads outstanding,
  completion interrupt.
- One configuration struct (`chf_pkg::chf_cfg_t`). The full build has smooth
  blending and statistics counters, the stripped build has neither. The
  layout build has 64 rays (68 slots), a 16 KB cache and a completion
  table of 16 jobs, and the formal build 8 rays (10 slots), two epoch
  slots, two MSHRs and 8 completion entries.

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

which runs, in this order:

| Target | Checks |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and stripped builds |
| `make elab` | Yosys through read_slang: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Every test of `make test` (every unit test and the top-level suite on both builds, eight seeds of the scene-change stress test among them), built with Verilator line and user coverage, the run-time code at -O1. It fails on any failing test not listed in `dv/known_failures.list`, then merges the data and fails on a missing data file, tool or report section, an unparsed line, an exclusion that matches nothing, a unit below 90% of its lines or branches, or a cover point of the test plan not reached, unless `dv/coverage/known_misses.list` lists it with its reason. The report is `build/cov/report.txt` |
| `make formal` | The SymbiYosys proofs of the formal build (8 rays, two epoch slots, two MSHRs), one job per file in `formal/`. Any status but PASS fails |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy of the tree and run against its test, and the one equivalent mutant proved equal with eqy. It prints the killed, equivalent, waived, survived and error counts, and a survivor, a build error, a time-out, an undecided proof or a failing unmutated run fails. Under `make ci` a bench whose killing tests passed in the coverage step just before is not run again unmutated, and a bench with one mutant is built only mutated (test plan, section 12.2) |

`make coverage` runs the same tests as `make test`, so CI runs it in place
of `make test`, which stays the quicker target for a change. A test listed
in `dv/known_failures.list` is reported as KNOWN with its reason and does
not fail either target. A line names a bench, a build or `*`, and a test,
or a test and one seed as `<test>:<seed>`. `make ci` prints the wall and
CPU time of each step, and the regression and mutant scripts print them for
every build and run.
`.ci/run` installs what it needs, checks that the tools are present and runs
the same command.

Other targets: `make test` the regression without coverage, `make top
TEST=<name> SEED=<n> BUILD=<build>` one top-level test, `make perf` the
long performance runs, `make soak` sixteen long seeds of the stress test,
`make model` the Murphi models (needs the Debian package rumur), `make
synth-unit UNIT=<unit>` one unit through ASAP7 synthesis
and timing, `make synth` and `make pnr` the full design and the layout build.
Synthesis keeps the unit hierarchy and reports the worst path of every unit.

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, Python 3 with
NumPy, and for the flow targets OpenROAD with the ASAP7 platform.

## Measured results

The figures below were measured in this repository. Each names the target
that produced it. The step-rate, commit and visibility figures were measured
on the present RTL and scenes, and a missed target fails its test. A step
that selects five or more candidates takes two passes, so the rate in steps
is the pass rate divided by passes per step.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Ray-steps per cycle, 8-candidate lists, 200-cycle memory latency, at most one candidate selected per step | at least 0.8, with the mean occupancy of the steady window at least 255 of 256 | 0.933 (mean occupancy 255.7 of 256 general slots, hit rate 1.00, 1.00 passes per step, no turn) | `make perf`, test `perf`; the short form runs in `make test` |
| Same, on `overlap.scene`, where a typical step selects two to four candidates and 3.4% select five or more, steady window | at least 0.8, occupancy as above | 0.895 (mean occupancy 255.7, hit rate 1.00, 1.06 passes per step, 0.026 lanes per step replayed for sub-bank conflicts, 10 turns), equal from the counters and from a probe on the write-back | `make perf`, test `overlap_perf`; the short form runs in `make test` |
| Same, on the baked scene `perf.scene` over the whole run (cold misses and the tail included) | none | 0.823, 1.01 passes per step, 0.013 replays per step, hit rate 0.992, 17 turns | `make perf`, test `scene` with `+measure` |
| Same, layout build (64 rays, 16 KB cache), test `perf` | none for 64 rays in flight, occupancy at least 63 of 64 | 0.584 (mean occupancy 63.8 of 64, hit rate 1.00) | `make perf BUILD=layout` |
| First new-epoch ray admitted after a commit, free slots | at most 16 cycles | 4 cycles (COMMIT_WAIT) on the full and the layout build | `make perf`, test `commit_perf` |
| Same, every slot occupied and the older job still admitting, from the COMMIT write's response | at most 16 cycles | 6 cycles (COMMIT_WAIT 4, 256 of 256 general slots occupied; 64 of 64 in the layout build) | `make perf` and `make test`, test `overlap_commit` |
| Same, every general slot busy, with 1 to 16 older jobs and up to three of them not closed, so that the new job's job slot lies below the oldest open job's | at most 16 cycles | 6 cycles from the COMMIT write's response (COMMIT_WAIT 4) on every seed of the sweep, full, stripped and layout builds | `make test`, test `commit_window_wrap` (seeds 1 to 12 run by hand, 1, 4, 5 and 12 in `make test`) |
| Same, every slot busy with rays of 16 small admitted jobs of the old epoch, with and without an abort of one of them | at most 16 cycles | 6 cycles on the full and the stripped build, completion reports and interrupts in ring order | `make test` and `make perf`, tests `commit_many_jobs` and `commit_many_jobs_abort` (seed 1 in `make perf`) |
| Step throughput over the 4,000 cycles around a commit | within 10% of steady state | 0.996 (`commit_perf`), 1.004 under the overlap load (`overlap_commit`); layout build 1.006 and 1.094 | `make perf` and `make perf BUILD=layout` |
| Status write of a stalled job after the latest of its events (interface specification, section 3.3.1) | at most 256 cycles | 6 cycles with the completing COMMIT before the lookup and 21 with it after, full build; 21 on the stripped and layout builds | `make test`, tests `stall_held_commit`, `stall_ahead`, `stall_free_slot` |
| Rays within 2 LSB of the NumPy float64 model | at least 99% | 99.73% of 4,096 rays in the full build and 99.71% in the stripped build (`mixed.scene` and `mixed_blend.scene`, every shape kind, rotated and scaled instances, blend on and off, 11 and 12 misses printed by the test); 99.75% of 800 rays (`visibility.scene`) | `make test`, test `scene` seeds 6, 7 and 4 |
| Results equal to the bit-exact models | every ray | every ray of every baked scene and every top-level test | `make test` |
| Line and branch coverage per unit, merged over the unit and top-level suites on both builds | at least 90% | 94.3% (chf_regs branches) to 100%, 99.3% of all lines and 99.0% of all branches, every cover group bin, cover property and `stress` counter of the test plan but one reached (known issues), 14 points of constant functions excluded | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 29 killed, 1 proved equivalent with eqy, none waived | `make mutants` |
| Formal proofs of the formal build | every proof passes | 12 of 12 pass, eleven unbounded (k-induction, and abc pdr for `fold`) and one by BMC to 64 cycles, and each has a cover job that reaches every cover | `make formal` |
| Worst setup slack per unit, full build, 2.5 ns, ASAP7 slow corner, after synthesis with the hierarchy kept, default memory limit | not negative | chf_bcache -695.2 ps (missed, known issues, from `finish_o` of chf_cone through the write-back input and the priority turn into the wait counts of chf_bcache_waiters), every other unit positive: chf_rayq +493.2, chf_xform +870.3, chf_regs +924.3, chf_cone +976.7, chf_fold +1,014.9, chf_trilin +1,041.3, chf_box +1,116.1, chf_result +1,200.2, chf_mem +1,333.6, chf_top +1,457.9, chf_epoch +1,712.6 | `make synth` |
| Full-size design (full build, 256 general ray slots, 64 KB) after synthesis | none | 742,868 cells, 193,482.4 µm², 205 macros, worst setup slack -695.2 ps (chf_bcache); 66 minutes of wall time, 3,842 CPU-seconds and 2.9 GB of peak memory on one core of a loaded machine | `make synth` |
| chf_bcache on the present tree, full build, 2.5 ns, slow corner, 500 ps port delays | not negative | -1,197.8 ps, 226,686 cells, 81,521.9 µm², 132 macros (missed, known issues) | `make synth-unit UNIT=chf_bcache BUILD=full` |
| Units changed by the registered fill head, token index and statistics events and the done queue RAM, on the tree before the priority turn, full build, 2.5 ns, slow corner, 500 ps port delays | not negative | chf_bcache 206,715 cells, 79,236.9 µm², 132 macros, +54.8 ps; chf_xform 141,354 cells, 26,178.4 µm², +838.0 ps; chf_box 77,819 cells, 30,069.4 µm², +742.3 ps; chf_result 27,005 cells, 5,538.0 µm², 6 macros, +1,426.4 ps; chf_epoch 5,907 cells, 2,797.1 µm², 8 macros, +1,094.9 ps | `make synth-unit UNIT=<unit> BUILD=full` |
| Layout build, after synthesis with the unit hierarchy, 2.5 ns, slow corner | not negative | 673,988 cells, 144,433.8 µm², 84 macros, +76.8 ps worst setup slack (chf_bcache), no negative path; 79 minutes of wall time, 2.6 GB peak | `make netlist`, on the tree before the epoch copy macros and the result record macro |
| Layout build netlist from X in Icarus | every control output known after reset | all 11 handshake and interrupt outputs known for the 64 cycles after reset, on the netlist of 611,315 cells of the tree before the priority turn | `make netlist-check` |
| Layout build netlist, one top-level test | passes | `single_job` passes on that netlist, every result equal to the model | `make netlist-check` |
| chf_fold laid out on its own, 2.5 ns | routed, no DRC, no negative slack at either corner | 16,765 cells, 3,163 µm²; after global route +759.5 ps worst setup slack at the slow corner and no hold violation; detailed routing not finished (2,395 violations in its second pass), with the 1,350 port bits it had before the parameter views | `make pnr UNIT=chf_fold` |
| chf_fold after synthesis, layout build, 2.5 ns | not negative | 17,145 cells, 3,288 µm², +698 ps worst setup slack, 670 port bits | `make synth-unit UNIT=chf_fold BUILD=layout` |

The last run of `.ci/run` on a clean clone of the present tree with an
empty HOME, on an eight-core machine with `make synth` running at low
priority on one core, gave the step times below. Its mutant step had not
ended when these documents were last changed, so the whole run's time is
not known. The run before it, on the tree before the atlas-move drop and
the wrapped-window mend, passed in 2,853 s of wall time and 13,375 s of CPU
time.

| Step | Wall | CPU (user and system) | Result |
| --- | --- | --- | --- |
| `make lint` | 44 s | 45 s | both builds clean |
| `make elab` | 48 s | 49 s | both builds clean |
| `make coverage` | 1,147 s | 7,132 s | 270 passed, 0 failed; 99.3% of lines and 99.0% of branches, one cover point listed as known missed and reached once |
| `make formal` | 380 s | 1,227 s | 23 of 23 jobs pass (12 proofs and 11 cover jobs) |
| `make mutants` | not ended | not ended | 26 killed and 1 proved equivalent when these documents were changed, three cache bench mutants still building; this step also built the cache bench unmutated (888 CPU-seconds) |

From the CPU time of the run before, the whole run needs at least 112
minutes on two cores, close to the 120-minute limit of CI (known issues),
and the present tree adds the tests of the atlas move and the wrapped
window. This is an estimate, not a run on two cores. The largest single
tasks are the instrumented builds of the cache benches and of the two
top-level builds, the instrumented top-level runs, and the rebuild of the
cache bench for each of its seven mutants (about 230 to 300
CPU-seconds each). `make perf` and `make model` are not part of CI. `make
model` runs three message-model runs that must pass (the longest 246 s on
a loaded machine), seven with one part of the priority
turn taken out that must fail on their property, among them the drain run,
and the pipeline model (121 s). The whole target took 16.6 minutes at two
threads on a loaded machine (protocol models, section 4).

### Layout

The layout build goes through `make pnr` one module at a time, from
`syn/layout/config.mk` and `syn/constraints.sdc`. The die is square, and its
side is the larger of the side at 35% utilization and the side whose edges
hold every port bit two tracks apart on two pin layer pairs
(`syn/floorplan.py`, from the module's synthesis report). Pins are placed
on all four edges, on M4 and M6 at the left and right and on M5 and M7 at
the top and bottom. A unit above 40,000 cells is laid out as its
sub-modules, a repeated lane once, and `make pnr UNIT=<module>` lays out
one module. `make pnr-report` prints one row per module and fails on any
missing figure.

A module of the list takes its parameters from its instance in the layout
build. `syn/layout/config.mk` names the instance, and
`scripts/layout_params.py` reads the instance's values with slang, checks
them against the module elaborated as its own top and hands the integer
ones to synthesis. The run stops when the instance is missing or of another
module, when a value cannot be read, or when a type parameter differs from
the module's default, because a flow top cannot take one (the tables of
chf_xform).

Each routed module is timed for the reset release at both corners.
Recovery and removal are checked from the `rst_ni` port, under its 500 ps
input delay, through the buffered reset net to every flop with an
asynchronous reset, and `signoff.txt` gives the worst slack of each check
and the number of reset pins timed. The sign-off fails when a reset flop is
not timed. The path from the reset synchronizer in chf_top to the unit
ports lies in no layout (known issues).

The pin set-up was changed after two runs of chf_mem (10,722 cells, 2,513
port bits), neither an attempt because both were stopped in detailed
routing. On the earlier die, sized by the pins four tracks apart on one
layer pair (120.6 µm, 10.6% utilization), the cells were placed in clumps
with empty space between them, and the first detailed routing pass reached
6.7 GB at 40% of the die after 29 minutes. With the platform's default pin
placement on a die at 35% utilization (68.0 µm) the cells spread evenly,
the first pass ended after 20 minutes at a peak of 4.4 GB, and 3,104
violations were left. Global routing had no overflow in either run, and
worst setup slack after global routing was +818.7 and +934.7 ps. The
router writes its first DRC report only after its fifth pass, so the types,
layers and places of the violations are not yet known.

chf_regs (8,023 cells, 4,102.9 µm² after synthesis) was the first module
run with the present set-up, and it is clean at both corners. Its die is
113.1 µm at 35.2% utilization, with 8,128 pin slots, and global routing had
no overflow (M2 21.5%, M3 22.4%, M4 9.7% used). The first detailed routing
pass left 3,916 violations, most of them on M2 and M3 (end-of-line keep-out,
recheck and shorts where the cells' pins are reached) and 579 recheck on
M4. The next passes left 322, 247, 5 and 0, so the violations were the
ordinary work of the router and not a fault of the floorplan or the pins.
Detailed routing took 59 minutes of wall time over five passes, at a peak
of 5.5 GB, and the whole run from global routing took 64.5 minutes and
6.4 GB (`make pnr UNIT=chf_regs`, with three threads on a loaded machine).

The following table gives the cells, area and worst setup slack of every
unit after synthesis with the hierarchy kept, at 2.5 ns and the slow corner,
for the layout build (`make netlist`, on the tree before the epoch copy
macros and the result record macro) and the full build (`make synth`, on
the present tree), and the modules that cover each unit in `make pnr`. With
those two changes chf_epoch is 5,858 cells in the layout build and
chf_result 21,735 (`make synth-unit UNIT=<unit> BUILD=layout`).

| Unit | Layout cells | Layout area | Layout slack | Full cells | Full area | Full slack | Laid out as |
| --- | --- | --- | --- | --- | --- | --- | --- |
| chf_regs | 7,979 | 4,172.0 µm² | +1,082.6 ps | 8,139 | 4,185.2 µm² | +924.3 ps | chf_regs |
| chf_mem | 10,598 | 1,434.7 µm² | +1,412.3 ps | 10,607 | 1,429.3 µm² | +1,333.6 ps | chf_mem |
| chf_fold | 18,935 | 3,558.4 µm² | +1,035.6 ps | 19,157 | 4,241.9 µm² | +1,014.9 ps | chf_fold |
| chf_result | 35,938 | 5,244.4 µm² | +521.6 ps | 27,006 | 5,542.0 µm² | +1,200.2 ps | chf_result |
| chf_epoch | 49,170 | 6,681.9 µm² | +1,706.8 ps | 5,841 | 2,786.8 µm² | +1,712.6 ps | chf_epoch |
| chf_trilin | 54,782 | 7,371.2 µm² | +1,117.8 ps | 55,119 | 7,401.7 µm² | +1,041.3 ps | chf_trilin_lane |
| chf_rayq | 62,983 | 10,861.2 µm² | +903.5 ps | 69,311 | 13,384.7 µm² | +493.2 ps | chf_rayq_admit, chf_rayq_jobs, chf_rayq_sched, chf_rayq_prefetch |
| chf_box | 80,063 | 30,235.3 µm² | +1,154.1 ps | 75,186 | 29,870.4 µm² | +1,116.1 ps | chf_box_lane, chf_box_floor, chf_box_fifo, chf_box_tables |
| chf_cone | 106,005 | 16,452.6 µm² | +1,053.7 ps | 106,120 | 17,102.3 µm² | +976.7 ps | chf_cone_seed, chf_cone_quotient, chf_cone_recip, chf_cone_sqrt |
| chf_bcache | 106,659 | 32,408.4 µm² | +76.8 ps | 226,037 | 81,451.5 µm² | -695.2 ps | not covered |
| chf_xform | 140,851 | 26,011.1 µm² | +919.7 ps | 140,273 | 26,079.8 µm² | +870.3 ps | chf_xform_lane |

The following table gives every module that has completed `make pnr
UNIT=<module>` on the present RTL of its unit, with the figures of `make
pnr-report`. Each unit port has a 500 ps delay. chf_rayq_admit and chf_epoch
were laid out before the sign-off reported recovery and removal on their
own lines. Their setup and hold figures include those checks, because
OpenSTA enables them by default, but their reset pins were not counted.

| Module | Unit | Cells | Area | Setup WC | Hold WC | Setup BC | Hold BC | Recovery WC | Removal WC | Recovery BC | Removal BC | Reset pins | Unrouted | DRC |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| chf_box_floor | chf_box | 3,659 | 490.6 µm² | +1,442.7 ps | +67.2 ps | +1,761.3 ps | +30.6 ps | +2,140.3 ps | +334.3 ps | +2,070.6 ps | +412.6 ps | 3 | 0 | 0 |
| chf_rayq_jobs | chf_rayq | 6,628 | 925.8 µm² | +808.5 ps | +92.5 ps | +1,187.2 ps | +40.7 ps | +1,828.3 ps | +368.3 ps | +1,925.8 ps | +422.5 ps | 212 | 0 | 0 |
| chf_regs | chf_regs | 10,153 | 4,359.5 µm² | +955.8 ps | +62.9 ps | +1,501.4 ps | +19.2 ps | +1,675.8 ps | +281.5 ps | +1,848.8 ps | +372.0 ps | 709 | 0 | 0 |
| chf_mem | chf_mem | 11,671 | 1,549.8 µm² | +946.7 ps | +85.9 ps | +1,248.9 ps | +38.5 ps | +1,895.2 ps | +343.7 ps | +1,967.4 ps | +410.7 ps | 84 | 0 | 0 |
| chf_cone_seed | chf_cone | 10,288 | 1,369.4 µm² | +780.3 ps | +62.7 ps | +1,421.0 ps | +29.8 ps | +2,104.5 ps | +368.9 ps | +2,059.8 ps | +424.3 ps | 9 | 0 | 0 |
| chf_rayq_admit | chf_rayq | 3,540 | 459.0 µm² | +1,108.4 ps | +58.2 ps | +1,323.9 ps | +23.8 ps | not reported | not reported | not reported | not reported | not reported | 0 | 0 |
| chf_epoch | chf_epoch | 9,815 | 3,084.2 µm² | +835.1 ps | +65.6 ps | +1,200.1 ps | +24.4 ps | not reported | not reported | not reported | not reported | not reported | 0 | 0 |

Every other module is a known issue.

## Known issues

Each line is a missed target, a check not yet run, or a known weakness.

- The reset release is timed only inside each laid-out module. Its
  sign-off checks recovery and removal from the `rst_ni` port, under the
  500 ps input delay of `syn/constraints.sdc`, to every reset flop of the
  module. The path from the reset synchronizer in chf_top to the unit
  ports, whose delay that budget stands for, is timed by no run, because no
  layout contains the synchronizer and its load, and `make synth`, `make
  synth-unit` and `make netlist` leave recovery and removal out while the
  reset net is not buffered (`syn/timing.tcl`). Modules of the layout list
  that have not been laid out on the present RTL are not timed for the
  reset release at all.
- An ABORT whose index is at or above the ring size is a breach of rule C10
  (interface specification, section 10). The unit then compares the index
  modulo the ring size against closed jobs and in full against the other
  jobs, so such an ABORT can abort a closed job at the index modulo the
  ring size. The rule is written down and the unit does not check it.
- The 16-cycle admission bound after a commit holds for a job with at most
  three older jobs not closed and at most 31 older jobs not completed (15 in
  the layout build), interface specification section 5.1. With more jobs
  than that in flight, descriptor fetch waits for a completion and the bound
  does not hold for that job.
- The `stress` cover point `mshr_full_during_tokens` (every MSHR busy
  while a commit's copy tokens are in flight) is met only by chance. No
  run met it after the stress stimulus changed with the stalled-job rule
  and the table access of chf_box and chf_xform grew by one cycle, and one
  run met it once in the last `make coverage`. It stays listed in
  `dv/coverage/known_misses.list` and needs a directed stimulus.
- The 256-cycle bound on a stalled job's status write was measured at the
  top level with COMMIT before and after the lookup (6 and 21 cycles), but
  not with the write channel held by the memory, which the bound leaves
  out. A job for a future epoch that software never commits or aborts
  waits without limit (software contract, interface specification section
  10). Jobs close in ring order, so an aborted job behind a long open job
  keeps its epoch live until that job closes (H2).
- The margin rule of a blending epoch (interface specification, section
  4.6) is checked by `bake_scene.py` for every baked case, and
  `fillet.scene` declares its break with `# allow margin_rule`. The
  reference model does not check it, because the random and stress tests
  break it (rays with TMAX 0xFFFFFFFF, and margins below the blend depth
  plus threshold under the default blend radius of 0.25). `blend_fillet`
  breaks it on purpose.
- The priority turn of chf_bcache bounds the wait of every starved ray by W
  (interface specification, section 5.4), and the bound is proved only in
  part. `make formal` proves by k-induction that a starved ray takes the
  turn within as many turns as there are ray slots, that the holder has at
  most one reservation, that no other ray allocates in the held set, that
  the holder's records and reservation serve one lane, and that the served
  lane is decided at the holder's next pass on the brick side (`decide`)
  and on the indirection side, with an evicted indirection line and the
  indirection write hold (`decide_ind`, `fill`). `turn_end` proves that a
  turn ends within 2,832 cycles on chf_bcache_turn alone, under stated
  bounds on the holder's passes and on each wait, and under the count of
  waits that section 5.4 argues, so T at the build's own figures is not
  proved (test plan, section 10.4). The pin of `decide` and `decide_ind`
  stands for the waiters' pin, and the flag of the served lane's line read
  that the fill harness takes as an input is tied to chf_bcache only by the
  assertion `a_served_read_unmet`. The holder checks `a_holder_out_of_mask`
  and `a_holder_request_served` and the record checks run in simulation
  only. W is 84,329,700 cycles in the full build and 15,388,196 in the
  layout build, longer than any run, so no run can reach it. Every
  top-level test checks each turn against T and one turn for each step of
  a slot, and the cache bench checks T and the round-robin order (test
  plan, section 1.6).
- No simulation drives design review row R4 (a line pinned through one
  replay group after another, which needs a fill beat forced in another
  ray's bank-read cycle in every group, a timing that the cache ports do not
  show), and `make model` covers it. R3 is driven on the layout build only,
  because with eight ways a third entry of one sub-bank cannot occur for two
  rows of one brick. `turn_ind_write` meets the served lane's line read at
  one issue offset on every seed, and `turn_dropped_pick` never drops a
  slot twice in one hand-over. `turn_all_reserved` keeps the holder from
  issuing while the file is full, because the design document does not say
  whether a miss that finds neither a way nor an MSHR sets the holder's
  request (a first form of the case saw the served lane take the MSHR of a
  way given back ahead of a waiter on layout seed 1).
- The cover `c_ind_ready_drop` of chf_bcache_fill (the indirection
  beat-ready dropped at a second hold) is reached by the formal job
  `fill_cover` but by no simulation, because two holds are at least 76
  cycles apart and no run of indirection beats lasts that long (design
  review, row X2). `make coverage` counts the cover properties of the
  testbench and the points of the test plan, not those of the RTL.
- A lane that will replay for a third sub-bank entry still holds off a fill
  beat on its sub-bank, which costs fill latency (design review, B1).
- The brick grid of `proto_c1` to `proto_c5`, `reserve_done` and
  `set_thrash` has a margin above its grid's clearance on purpose, named at
  the call. Every other builder and baked instance box contains the cells of
  its baked field, checked by the scene builder and by `bake_scene.py`.
- A brick fill beat is written two cycles after it arrives at the earliest,
  one later than before the fill FIFO's head entry was registered to meet
  the full build's clock (design document, section 7.5).
- The tag store of chf_bcache's indirection cache is 29,213 cells in the
  layout build against 5,720 for the brick tags, and 29,299 against 21,893
  in the full build. It was not made smaller. Its 27-bit keys and the range
  invalidate, which compares every entry with both ends of the range in one
  cycle, account for it (design document, section 7.6).
- A copy token's index now leaves chf_box and chf_xform from a register of
  chf_epoch_tables, which adds one cycle to the table access of each unit
  (design document, sections 3.7 and 6). The step loop latency of section
  3.9 of the design document is computed and was not measured again.
- `make test` was not run on its own on the present tree. Its tests run
  instrumented in `make coverage` of `.ci/run`. The top-level list was also
  run on the layout build, where `regs`, `commit_full`, `reads_full` and
  `reserve_done` fail their stimulus or size checks on seed 1, because
  they are written for the 256 rays of the full build. `make test` and
  `make coverage` do not run the top-level list on the layout build.
- `make pnr` has completed for seven of the 25 modules of the layout
  list (table above), each with no unrouted net, no DRC violation and no
  negative slack at either corner. chf_rayq_jobs, chf_regs, chf_mem and
  chf_box_floor were laid out on the present RTL with the recovery and
  removal report, and chf_cone_seed for the first time. chf_regs and
  chf_mem gave the same figures as before,
  and chf_box_floor, whose parameters now come from its instance, 3,659
  cells where it had 3,660. With three router threads beside other work
  chf_rayq_jobs took 21 minutes at a peak of 3.2 GB, chf_regs 53 minutes at
  6.1 GB, chf_mem 31 minutes at 4.9 GB, chf_box_floor 12 minutes and
  chf_cone_seed 31 minutes at 4.3 GB.
  The others are misses or were not run:
  - chf_box_tables (chf_epoch_tables with 8 ports, 2,300 cells and 8 RAM
    macros on a die of 197.3 µm) failed global routing in its first
    attempt with 193 overflows, 115 of them on M6 and 44 on M5, all
    horizontal congestion between the macros' read data and the 2,048
    `read_data_o` port bits along the top of the die (36 minutes, 0.9 GB).
  - chf_trilin_lane missed after two attempts. With the present floorplan it
    reached detailed routing with +671 ps worst setup and +26.1 ps worst hold
    slack after global route, and was stopped with 2,265 violations after
    the first pass of its second attempt.
  - chf_box_fifo (chf_box_pass_fifo) was stopped in its first attempt with
    3,334 violations at 8.8 GB, 40 minutes into its first detailed routing
    pass.
  - chf_fold failed detailed routing twice with the 1,350 port bits it had
    before the parameter views (about 2,400 violations after more than two
    hours) and was not run again after its port count fell to 670.
  - chf_result, chf_rayq_sched, chf_rayq_prefetch, chf_box_lane,
    chf_xform_lane, chf_cone_quotient, chf_cone_recip and
    chf_cone_sqrt were not run on the present RTL.
  - chf_bcache (106,659 cells in the layout build, with 36 macros) is
    listed as six of its sub-modules (outcome, fill, waiters, mshr, ind and
    brick), none of them run. chf_bcache_brick, which holds the brick drop
    at an atlas move, is 24,811 cells after synthesis in the layout build.
    chf_xform's tables take a type parameter that the flow cannot set on a
    top, and the glue logic of chf_cone, chf_box, chf_bcache, chf_rayq and
    chf_trilin around their listed sub-modules is not inside any laid-out
    module.
  Each unit port has a 500 ps delay, so data paths between units are timed
  only by `make synth` and `make netlist`, and the reset release between
  them by no run (known issue above).
- No release is made. A release needs every module of the layout list
  through `make pnr`, a top-level test passed on the synthesized netlist,
  every unit positive in `make synth`, and no hang in the known issues.
  None holds on the present tree. `make synth` gives every unit positive
  but chf_bcache, which misses the clock (next item). The layout misses are listed above, and the
  netlist test passed only on the netlist of the tree before the priority
  turn.
- chf_bcache misses 2.5 ns at the slow corner after synthesis of the full
  build: -1,197.8 ps worst setup slack with 226,686 cells on the present
  tree (17 minutes on one core, 1.0 GB), and -991.4 ps with 224,455 cells on
  the tree before the indirection write hold (`make synth-unit
  UNIT=chf_bcache BUILD=full`). The worst path is the same in both, from the write-back input `writeback_i`
  through the turn, the indirection miss logic, the MSHR file and the
  records to the wake mask of chf_bcache_waiters, and it does not pass
  through the fill unit. The priority turn made this path, and it must be
  cut by a register in the RTL. In `make synth` of the whole design the
  same path starts at `finish_o` of chf_cone and misses by 695.2 ps.
- The netlist test and the reset check passed on the layout build's netlist
  of the tree before the priority turn (`make netlist-check`), and not on
  the present chf_bcache. Synthesis with the unit hierarchy gave 611,315
  cells and 137,319.9 µm² in 59 minutes on one core. The Icarus reset check
  found all 11 handshake and interrupt outputs known for the 64 cycles
  after reset. The test `single_job` (one job of 32 rays, the first test of
  `dv/top/tests.list`) then passed on the netlist, with every result equal
  to the model, in 6,493 cycles and 13 seconds. Its Verilator build makes
  one library for each module that chf_top places, with zero-delay cell
  models written by Yosys from the ASAP7 Liberty functions, the C++ split
  into many files and compiled at -O1 with up to three jobs. The build took
  58 minutes of wall time and 4,894 CPU-seconds, with at most 2.5 GB for one
  library (chf_bcache) and 6.4 GB for the whole target, on a machine loaded
  by CI. The whole target took 123 minutes.
- The 64-ray layout build runs 0.584 ray-steps per cycle on the lattice
  scene of test `perf` with a mean occupancy of 63.8 of 64 slots and a hit
  rate of 1.00 (`make perf BUILD=layout`), below the 0.8 that the
  requirements set for 256 rays in flight. Each ray takes about 107 cycles a
  step, so 64 rays cannot fill the loop. On `overlap.scene`, whose 81 bricks
  do not fit the 16 KB cache, it runs 0.106 at a hit rate of 0.78, with
  about 1,900 turns.
- `make formal` proves its properties per unit under assumptions on the
  unit's inputs (test plan, section 10), and every proof has a cover job
  that reaches each of its covers. The t property of chf_cone is a bounded
  proof (BMC, 64 cycles). t is kept in the progress RAM of chf_rayq_sched,
  not in the cone RAM, and `sched_t` proves that t never decreases across
  the write-back and the next read of a slot under the assumption that a
  write-back carries a t at least that of its pass, which `cone_t` proves
  only to its depth. The aperture across the cone RAM and the passes from
  chf_box to chf_fold carrying t unchanged are not proved.
- On `shapes_small.scene`, 3 of 96 rays differ from the float64 model by 3 or
  4 LSB. The cause is the 8-bit trilinear weight, whose bound section 7.6
  of the interface specification gives with this case. A float64 model with
  the same weights is within 1 LSB on every ray.
- The Murphi message model checks the priority turn with two sets of one
  way, two MSHRs and up to four rays, with error fills. The four-ray run is
  searched to the end with its drain check (every ray finishes once
  traffic stops), at one step a slot and without the abort and the
  invalidate, which only the two-ray runs check. rumur's liveness asks only
  that some order of events drains the unit, so a ray starved by an unfair
  order of picks is not caught there. The drain check of the two-ray run
  with every event did not finish in five minutes and is not run. The
  model has one cache, one lane a step and atomic lookups, and the pipeline
  model does not step the turn (protocol models, sections 2 and 4). `make
  model` took 16.6 minutes on a loaded machine. The directed tests
  `proto_c1` to `proto_c5` have only been run against the fixed design.
- The full build runs 0.933 ray-steps per cycle in test `perf` and 0.895
  in `overlap_perf`, where an earlier tree gave 1.00 and 0.931. Every lost
  issue cycle is a wait for pass FIFO credits: a one-pass record holds 34
  credit-cycles from its pick to the pop of its pass, and the pool is 32,
  since the token index register of chf_epoch_tables added a cycle to
  chf_box (design document, section 3.9, and design review, row P1, from
  the issue counts of the perf probe in `make perf`). A pass FIFO of at
  least 34 entries removes the limit (a trial build with 64 ran 1.000 and
  0.933), and was not made, because it changes R of the turn bound and the
  area and layout of the FIFO. Both figures meet the target of 0.8.
- `commit_many_jobs` and `commit_many_jobs_abort` fail their stimulus
  checks in the layout build (`make perf BUILD=layout`), because that build
  fetches a job only while at most 15 older jobs are not completed, so the
  test cannot have 12 jobs and 63 busy slots at the commit. Both pass in the
  full and the stripped build.
- `cache_turns` needs 2,000 turns in the layout build and takes 2,170, so a
  cache change that starves fewer rays can fail it without a fault.
- The mutants' split into control and data lines is a pattern match on the
  line, not a review.
- Verilator 5.052 never counts an arm of an if or case statement whose body
  is a return statement, so such arms in chf_regs, chf_epoch and
  chf_bcache_waiters stay counted as missed, and `scripts/coverage.py`
  judges that a file needs a coverage point from its text, not from the
  elaborated design.
- `.ci/run` takes 13,375 CPU-seconds, so a machine of two cores would
  need at least 112 minutes, close to the 120-minute limit of CI, against a
  target of 7,200 CPU-seconds, which is missed after two attempts. This is
  an estimate from the eight-core run above. The coverage step takes 7,543
  CPU-seconds (the cache benches' instrumented builds, the two instrumented
  top-level builds and the top-level runs), the mutants 4,669 (mostly
  the seven rebuilds of the cache bench, because a one-line change alters
  most of its generated C++ and the shared precompiled header) and the
  23 formal jobs 1,074. The mutant step takes its unmutated runs from the
  coverage step (1,860 CPU-seconds less than the run before). Measured and
  not kept: ccache (no hit in a clean build), split C++ functions, object
  reuse across a mutant rebuild, -O0 mutants, and leaving the testbench out
  of coverage instrumentation (under 2% of the generated C++, no build time
  saved). The eqy proof of M29 runs on the formal build (135
  CPU-seconds).
