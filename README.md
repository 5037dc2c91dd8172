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

RESULTS_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER
