# Hoverfly-BSI

Hoverfly-BSI is a burst spectral-index estimator for the search back end of a multi-beam fast-radio-burst survey. It keeps a ring of spectra per beam in external DRAM, queues burst candidates from a dedispersion search, integrates the dedispersed fluence of each candidate in subbands, masks bad channels and fits a power law or a running power law in fixed point. It serves 32 beams of up to 8,192 channels of 8-bit power on one clock (425 MHz target, ASAP7).

```
 s_axis_spec --> hvf_ingest ==== AXI write ====+
                    | ring pointers            |   external DRAM
 s_axis_cand --> hvf_cand --> hvf_delay --> hvf_fetch == AXI read
                    | drops                     | beats in issue order
                    v                           v
 m_axis_rec <-- hvf_out <-- hvf_fit <-- hvf_log <-- hvf_mask <-- hvf_integ
 irq        <-----+
 APB4 ---------> hvf_cfg (registers, two table banks, epochs)
```

## Features

- 32-bit spectrum stream that is never stalled, with sequence gaps, short, long and refused packets recorded as invalid rows, and a beam restart that needs two agreeing packets.
- Subband-major rings in DRAM written through a 256-bit AXI4 master with up to 64 write bursts outstanding.
- A 64-entry candidate queue ordered by S/N with aging, eviction, expiry and a time limit, and a drop record with its reason for every candidate that is not measured.
- Per-channel dispersion delays, four channels per cycle, and a 256-bit AXI4 read master with 32 bursts outstanding on four IDs, reordered in a buffer, with retention checks at issue and return.
- Exact on-pulse and off-pulse sums per channel, static and median-based dynamic masking, per-beam gains, exact subband fluence and variance.
- log2 and exp2 cores, weighted least-squares fit of a power law or running power law, index error, curvature, amplitude and chi-square.
- APB4 registers, two table banks with epochs and reference counts, a generation for every ring layout change, counters and a coalesced interrupt.

The specification is [doc/interface.rst](doc/interface.rst), the unit boundaries are in [doc/microarchitecture.rst](doc/microarchitecture.rst), the review findings in [doc/design_review.rst](doc/design_review.rst), the fixed-point sizing in [doc/fixed_point.rst](doc/fixed_point.rst) and the protocol models in [doc/protocol_models.rst](doc/protocol_models.rst). The register header for software is [sw/hvf_regs.h](sw/hvf_regs.h).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, with `hvf.f` (default build), `hvf_narrow.f` and `hvf_wide.f` |
| `dv/` | checkers, unit tests, top-level testbench, reference model, protocol models, test cases |
| `doc/` | specification and design documents |
| `syn/` | timing constraints and the flow configuration |
| `sw/` | C register header |
| `tools/` | settings and commands of the team's synthesis, layout, simulation and equivalence tools, with their versions |

## Builds

| build | channels | subbands | window | file list |
| --- | --- | --- | --- | --- |
| default | 4,096 | 16 | 1,024 | `rtl/hvf.f` |
| narrow | 1,024 | 32 | 32 | `rtl/hvf_narrow.f` |
| wide | 8,192 | 8 | 1,024 | `rtl/hvf_wide.f` |

## Running the tests

The test command is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on every build), `make test` (unit and top-level tests in the simulator), `make elab` (synthesis lint of every build), `make formal` (SymbiYosys proofs of bank isolation and the retention check, with the same properties as assertions in the simulator) and the planted faults of `make mutants`, and ends with a line `N passed, N failed`. `.ci/run` installs what a fresh machine lacks and calls it. `make model` runs the protocol models (needs the Debian package rumur), `make top-long` the full-rate throughput and 2,000-burst accuracy runs, and `make synth` synthesis at the slow corner. `make pnr`, which runs outside `make ci`, lays out the default build unit by unit, because the whole block is about 500,000 cells. Every unit is placed and routed from one flow configuration and one constraint file, timed at the slow and fast corners, and its routed netlist proved equal to its RTL, and the synthesized top then runs one top-level test and a reset from unknown values ([doc/layout.rst](doc/layout.rst), [doc/gate_level.rst](doc/gate_level.rst)). Further targets are listed by `make help` and in [doc/verification.rst](doc/verification.rst). The tools that run each step, their versions and settings are in [tools/README.rst](tools/README.rst).

## Measured results

Figures are measured on the default build unless the test says otherwise. The target column gives the figure the block must meet, and the last column the make target that measured it.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| read-data use, 200-cycle memory, 64 candidates at the largest DM and window | 0.906 | at least 0.85 | `make top-throughput` |
| read-data use, full-rate case | 0.99999 | at least 0.85 | `make top-long` (top-throughput-full) |
| integrator stalls of the fetch | 0 cycles | 0 | `make top-throughput` |
| spectra lost at full ingest rate | 0 rows (default, narrow, wide) | 0 | `make test-tb_hvf_ingest`, `make top-throughput` |
| log2 worst error | 0.28 x 2^-15 | 2^-15 | `make test-tb_hvf_log2` |
| exp2 worst relative error | 0.25 x 2^-16 | 2^-16 | `make test-tb_hvf_exp2` |
| index against the float64 fit, 2,000 injected bursts | 8e-5 worst | 0.005 | `make top-long` (top-accuracy) |
| index error against the float64 fit, 2,000 bursts | 6.8e-5 worst relative | 2% | `make top-long` (top-accuracy) |
| index, fit unit on indices -10 to +10, both modes | 0.0034 worst | 0.005 | `make test-tb_hvf_fit` |
| switch-done after the last old-epoch record | 7 cycles | 2,000 cycles | `make top-switch` |
| admission hold at a generation bump, bumps back to back under a flood of 3-beat packets | 52 cycles | at most 80 cycles | `make test-tb_hvf_ingest` |
| candidate intake interval | 4 cycles | 4 cycles | `make test-tb_hvf_cand` |
| line and branch coverage of the RTL, default build | 99.9% lines, 99.5% branches | 90% | `make coverage` |
| worst setup slack at the slow corner, whole design before placement | +5.7 ps at 2.353 ns | 0 or more | `make synth` |
| worst setup slack after routing, every unit, slow (WC) and fast (BC) corners | +124 ps WC (hvf_cand), +303 ps BC | 0 or more | `make pnr-TOP` |
| worst hold slack after routing, every unit, both corners | +4 ps (hvf_mask, BC) | 0 or more | `make pnr-TOP` |
| router violations and open nets after routing, every unit | 0 and 0 | 0 | `make pnr-TOP` |
| routed unit netlists proved equal to their RTL | 10 of 10 | 10 of 10 | `make equiv-TOP EQ_FROM=routed` |
| synthesized top, top-level test `basic` without timing | records equal to the reference model | pass | `make gate-test` |
| synthesized top started from unknown values, control outputs unknown in or after reset | 0 of 315 cycles | 0 | `make gate-reset` |

The synthesis figure is the synthesis tool's estimate before placement ([doc/synthesis.rst](doc/synthesis.rst)). The layout figures are for the ten units laid out one by one. The top level, which holds the reset synchronizer and the wiring between units, and the narrow and wide builds were not laid out.

## Known issues

Each line is a missed target, a weakness or a feature not yet built, with its reason. Tests and mutants listed in `dv/known_issues.txt` still run in `make ci` and are reported there without failing it.

- Two planted faults survive (`mutant-m15`, `mutant-m27`). Neither can change the block's ports as far as reasoning shows, but the equivalence proofs that would show it need the AXI read rules (m15) or a result payload masked by its valid and a proof of the fit's moments pipeline (m27), which the mutant runner does not make. See [doc/mutants.rst](doc/mutants.rst).
- Read-data use for back-to-back DM 0 jobs with the shortest window is 0.19 (`make top-throughput-short`), below the 0.85 target, which is met at the largest DM and window (0.906). Short jobs are limited by the delay unit (four channels per cycle, 1,024 cycles for a 4,096-channel job) and by the mask's per-subband passes.
- The retention proof of the fetch reorder buffer is bounded at 11 cycles, and the limit of 32 outstanding read bursts is checked only by simulation assertions (`make formal`, [doc/formal.rst](doc/formal.rst)).
- The layout is signed off unit by unit. The top level as a whole, the narrow and wide builds, KLayout DRC and LVS of the merged GDS and IR drop were not run, and the gate-level run covers one top-level test without timing. `make pnr` was run step by step rather than as one command ([doc/layout.rst](doc/layout.rst)).
- In the running power law, rounding y to 16 fraction bits moves the index by up to about 0.003 when the index error is near 2, so a fit with a larger index error could exceed the 0.005 tolerance. No test has seen it.
- A job in flight while its beam's 8-bit generation wraps (256 restarts or bumps) would compare equal to the new generation.
- The top-level tests run in Verilator only inside `make coverage`, on the default build, without the random-initial-state test and the long runs.
