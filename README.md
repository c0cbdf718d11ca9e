# Hoverfly-BSI

Hoverfly-BSI is a burst spectral-index estimator for the search back end of a multi-beam fast-radio-burst survey. It keeps a ring of spectra per beam in external DRAM, queues burst candidates from a dedispersion search, integrates the dedispersed fluence of each candidate in subbands, masks bad channels and fits a power law or a running power law in fixed point. It serves 32 beams of up to 8,192 channels of 8-bit power on one clock (425 MHz target, ASAP7).

This is release 1.0. Every unit and feature of the specification is built, the full-traffic random tests pass on every seed, the sign-off figures below were measured on this RTL, and the known issues at the end hold no data corruption and no hang.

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

which runs `make lint` (Verilator `-Wall` and slang on every build), `make test` (unit and top-level tests in the simulator), `make elab` (synthesis lint of every build), `make formal` (SymbiYosys proofs of bank isolation and the retention check, with the same properties as assertions in the simulator) and the planted faults of `make mutants`, and ends with a line `N passed, N failed`. `.ci/run` installs what a fresh machine lacks and calls it. `make model` runs the protocol models (needs the Debian package rumur), `make top-long` the throughput and 2,000-burst accuracy runs at the survey configuration (4,096 channels in 16 subbands of 256) and the long full-traffic seeds, and `make synth` synthesis at the slow corner. `make pnr`, which runs outside `make ci`, lays out the default build unit by unit, because the whole block is about 500,000 cells. Every unit is placed and routed from one flow configuration and one constraint file, timed at the slow and fast corners, and its routed netlist proved equal to its RTL, and the synthesized top then runs one top-level test and a reset from unknown values ([doc/layout.rst](doc/layout.rst), [doc/gate_level.rst](doc/gate_level.rst)). Further targets are listed by `make help` and in [doc/verification.rst](doc/verification.rst). The tools that run each step, their versions and settings are in [tools/README.rst](tools/README.rst).

## Measured results

Figures are measured on the default build unless the test says otherwise. The target column gives the figure the block must meet, and the last column the make target that measured it.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| read-data use at the survey configuration (4,096 channels in 16 subbands of 256), 200-cycle memory, 64 candidates at the largest DM and window of a 4,096-row ring | 0.999999 | at least 0.85 | `make top-long` (top-throughput) |
| read-data use, survey configuration, 128-row ring, window entry (32, 32, 32, 4) | 0.99998 | at least 0.85 | `make top-long` (top-throughput-full) |
| read-data use, 512 channels in 16 subbands of 32, 64-row ring, window entry (8, 8, 8, 2) | 0.907 | at least 0.85 | `make top-throughput-16x32` |
| integrator stalls of the fetch | 0 cycles | 0 | `make top-throughput-16x32`, `make top-long` (top-throughput) |
| spectra lost at full ingest rate | 0 rows (default, narrow, wide) | 0 | `make test-tb_hvf_ingest`, `make top-throughput-16x32`, `make top-long` (top-throughput) |
| log2 worst error | 0.28 x 2^-15 | 2^-15 | `make test-tb_hvf_log2` |
| log2 worst error of the 20-fraction-bit output that forms y | 0.053 x 2^-15 | 2^-19 | `make test-tb_hvf_log2` |
| exp2 worst relative error | 0.25 x 2^-16 | 2^-16 | `make test-tb_hvf_exp2` |
| index against the float64 fit, 2,000 injected bursts at the survey configuration, both fit modes | 1.4e-5 worst | 0.005 | `make top-long` (top-accuracy) |
| index error against the float64 fit, the same 2,000 bursts | 9.2e-5 worst relative | 2% | `make top-long` (top-accuracy) |
| lowest per-subband S/N of those bursts, measured by the reference model | 5.0003 | 5 or more | `make top-long` (top-accuracy) |
| index, fit unit at the worst accepted case of the y-error bound (2 GHz reference, index -10, curvature +20, S/N 5) | 0.0038 worst | 0.005 | `make test-tb_hvf_fit` |
| full-traffic random runs of `make test` (seven seeds on the three builds, one with a reset in mid-traffic): records checked, epochs matched | 15,377 and 15,377 | every record | `make top-traffic-NAME` for `mixed`, `reset`, `reset-b`, `stall`, `bump`, `narrow`, `wide` |
| the same runs: subbands compared exactly with the model | 24,091 | every unflagged subband | the same |
| the same runs: accepted rows lost | 0 | 0 | the same |
| the same runs: switch completion after the last old-epoch record, upper bound from the host's STATUS reads | 68 cycles worst | 2,000 cycles | the same |
| the same runs: read bursts outstanding | 32 worst | at most 32 | the same |
| long full-traffic runs (two seeds): records checked and epochs matched, rows lost, worst switch completion | 37,325 and 37,325, 0, 69 cycles | every record, 0, 2,000 cycles | `make top-long` (top-traffic-long-a, top-traffic-long-b) |
| switch-done after the last old-epoch record | 7 cycles | 2,000 cycles | `make top-switch` |
| admission hold at a generation bump, bumps back to back under a flood of 3-beat packets | 52 cycles | at most 80 cycles | `make test-tb_hvf_ingest` |
| candidate intake interval | 4 cycles | 4 cycles | `make test-tb_hvf_cand` |
| line and branch coverage of the RTL, default build | 99.9% lines, 99.5% branches | 90% | `make coverage` |
| worst setup slack at the slow corner, whole design before placement | +16.1 ps at 2.353 ns | 0 or more | `make synth` |
| worst setup slack after routing, every unit, slow (WC) and fast (BC) corners | +102 ps WC (hvf_cand), +303 ps BC (hvf_cand) | 0 or more | `make pnr` |
| worst hold slack after routing, every unit, both corners | +4.0 ps (hvf_fetch, BC) | 0 or more | `make pnr` |
| router violations and open nets after routing, every unit | 0 and 0 | 0 | `make pnr` |
| routed unit netlists proved equal to their RTL | 10 of 10 | 10 of 10 | `make pnr` |
| synthesized top, top-level test `basic` without timing | records equal to the reference model | pass | `make pnr` (gate-test) |
| synthesized top started from unknown values, control outputs unknown in or after reset | 0 of 315 cycles | 0 | `make pnr` (gate-reset) |

The synthesis figure is the synthesis tool's estimate before placement ([doc/synthesis.rst](doc/synthesis.rst)). The layout figures are for the ten units laid out one by one. The top level, which holds the reset synchronizer and the wiring between units, and the narrow and wide builds were not laid out.

## Known issues

Each line is a missed target, a weakness or a feature not yet built, with its reason. Tests and mutants listed in `dv/known_issues.txt` still run in `make ci` and are reported there without failing it.

- One planted fault survives (`mutant-m27`, the reset value of the fit's solver results). It cannot change the block's ports as far as reasoning shows, because the first job start clears it and it shows only while `fit_res_valid` is low. The mutant runner now masks a payload by its valid, but the proof on `hvf_fit` leaves the moments pipeline unmatched and is undecided at the 1,800 s limit. See [doc/mutants.rst](doc/mutants.rst).
- Read-data use for back-to-back DM 0 jobs with the shortest window is 0.19 (`make top-throughput-short`), below the 0.85 target, which is met at the largest DM and window (0.999999 at the survey configuration, 0.907 with 32-channel subbands). Short jobs are limited by the delay unit (four channels per cycle, 1,024 cycles for a 4,096-channel job) and by the mask's per-subband passes.
- The index stays within 0.005 of the float64 fit against the log2 error and the rounding of y (bound 0.0040) for bursts whose weights follow their spectrum on the tested tables. A running power law referenced far outside its band with a curvature above 20 (0.0083 at 2 GHz with curvature 30), or weights concentrated on a few adjacent subbands, can exceed it ([doc/fixed_point.rst](doc/fixed_point.rst)).
- The retention proof of the fetch reorder buffer is bounded at 11 cycles, and the limit of 32 outstanding read bursts is checked only by simulation assertions and the full-traffic scoreboard (`make formal`, [doc/formal.rst](doc/formal.rst)).
- The layout is signed off unit by unit. The top level as a whole, the narrow and wide builds, KLayout DRC and LVS of the merged GDS and IR drop were not run, and the gate-level run covers one top-level test without timing ([doc/layout.rst](doc/layout.rst)).
- The top-level tests run in Verilator only inside `make coverage` or with `TOP_SIM=verilator`. `make coverage` runs the default build without the random-initial-state test and the long runs. Of the full-traffic seeds it runs the five short seeds of the default build, and the narrow and wide seeds only with `COVERAGE_ALL=1`.
- The specification does not yet say from which cycle a beam that has just received its first packet counts as started for admission, or how late an invalid range may enter the table after the event that records it. The full-traffic scoreboard accepts every outcome within 80 cycles for both, and `top-traffic-bump` produces no results, so it does not exercise the read checks around a bump.
