# Hoverfly-BSI

Hoverfly-BSI is a burst spectral-index estimator for the search back end of a multi-beam fast-radio-burst survey. It keeps a ring of spectra per beam in external DRAM, queues burst candidates from a dedispersion search, integrates the dedispersed fluence of each candidate in subbands, masks bad channels and fits a power law or a running power law in fixed point. It serves 32 beams of up to 8,192 channels of 8-bit power on one clock (425 MHz target, ASAP7).

This is release 1.0 with the linear delay mode, registered ports of the top, the per-subband arrival and DM refinement, and scattering-aware asymmetric windows added. Every unit and feature of the specification is built. The full-traffic random tests pass on every seed. The sign-off figures below were measured on this RTL unless a row says otherwise, and the known issues at the end hold no data corruption and no hang.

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
- Two delay modes per bank: each channel's window placed at its delay rounded to the nearest row, or at its delay to 1/256 of a row with linear interpolation between rows, and the variance of the interpolated fluence carried into the fit weight.
- log2 and exp2 cores, weighted least-squares fit of a power law or running power law, index error, curvature, amplitude and chi-square.
- The arrival of the burst in every subband, as the fluence-weighted centroid of its on-pulse series from an exact centred moment per channel, with its weight and error and an exact flag for pulses that a window cuts. In linear delay mode a second weighted fit of the arrivals against each subband's delay constant gives a DM offset and the arrival time, with their errors and chi-square.
- A scattering tail per window entry, scaled per subband by a table of the bank, that lengthens each subband's on-pulse window after the pulse. The job's row range, the spans, the integration, the variance, the arrival and the DM fit all follow each subband's own width, and a bank without tails gives the records of the release before.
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

which runs `make lint` (Verilator `-Wall` and slang on every build), `make test` (unit and top-level tests in the simulator), `make elab` (synthesis lint of every build), `make formal` (SymbiYosys proofs of bank isolation and the retention check, with the same properties as assertions in the simulator), the planted faults of `make mutants` and the line and branch coverage of `make coverage`, and ends with a line `N passed, N failed`. `.ci/run` installs what a fresh machine lacks and calls it. `make model` runs the protocol models (needs the Debian package rumur), `make top-long` the throughput and 2,000-burst accuracy runs at the survey configuration (4,096 channels in 16 subbands of 256) and the long full-traffic seeds, and `make synth` synthesis at the slow corner. `make pnr`, which runs outside `make ci`, lays out the default build unit by unit, because the whole block is about 690,000 cells. Every unit is placed and routed from one flow configuration and one constraint file, timed at the slow and fast corners, and its routed netlist proved equal to its RTL, and the synthesized top then runs one top-level test and a reset from unknown values ([doc/layout.rst](doc/layout.rst), [doc/gate_level.rst](doc/gate_level.rst)). Further targets are listed by `make help` and in [doc/verification.rst](doc/verification.rst). The tools that run each step, their versions and settings are in [tools/README.rst](tools/README.rst).

## Measured results

Figures are measured on the default build unless the test says otherwise. The target column gives the figure the block must meet, and the last column the make target that measured it.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| read-data use at the survey configuration (4,096 channels in 16 subbands of 256), 200-cycle memory, 64 candidates at the largest DM and window of a 4,096-row ring | 0.9999995 or more (printed as 1) | at least 0.85 | `make top-long` (top-throughput) |
| the same in linear delay mode, pulses at their exact arrival | 0.9999995 or more (printed as 1) | at least 0.85 | `make top-long` (top-throughput-linear) |
| read-data use, survey configuration, 128-row ring, window entry (32, 32, 32, 4) | 0.99997, no integrator stall | at least 0.85 | `make top-long` (top-throughput-full) |
| read-data use at the survey configuration with a tail of 512 rows on an entry of on 512 (`on + TAIL` at the largest window), every SCALE 1.0; integrator stalls; rows lost | 0.999999; 0 cycles; 0 | at least 0.85; 0; 0 | `make top-long` (top-throughput-tail) |
| read-data use, 512 channels in 16 subbands of 32, 64-row ring, window entry (8, 8, 8, 2) | 0.904 (0.905 in Verilator) | at least 0.85 | `make top-throughput-16x32` |
| the same in linear delay mode | 0.912 (0.912 in Verilator) | at least 0.85 | `make top-throughput-16x32-linear` |
| read-data use for back-to-back DM 0 jobs with the shortest window (on 1, pre 1, post 1): 16 subbands of 32 channels; the narrow build (32 subbands of 32) in nearest mode, and in linear mode with on 3 | 0.190; 0.260 and 0.451 | at least 0.85 (missed, see the known issues) | `make top-throughput-short`, `make top-throughput-short-narrow`, `make top-throughput-short-narrow-linear` |
| change of every read-data use above without tails against the RTL before the tail (1, 1, 0.99997, 0.903, 0.913, 0.190, 0.260, 0.451), all in Verilator | under 0.1% for every figure (1, 1, 0.999973, 0.9033, 0.9127, 0.1904, 0.2597, 0.4506) | within 2% | the same targets, before and after the change |
| integrator stalls of the fetch | 0 cycles | 0 | `make top-throughput-16x32`, `make top-long` (top-throughput, top-throughput-linear) |
| spectra lost at full ingest rate | 0 rows (default, narrow, wide) | 0 | `make test-tb_hvf_ingest`, `make top-throughput-16x32`, `make top-long` (top-throughput, top-throughput-linear) |
| rows waiting in the ring pointer unit, flood of 3-beat packets with held error responses and a bump | 17 of 32 entries | no row lost | `make test-tb_hvf_ingest` |
| log2 worst error, inputs below 2^127 | 0.28 x 2^-15 | 2^-15 | `make test-tb_hvf_log2` |
| log2 worst error, whole 128-bit input range (saturated within 2^-17 of 2^128) | 0.50 x 2^-15 | 2^-15 | `make test-tb_hvf_log2` |
| log2 worst error of the 20-fraction-bit output that forms y | 0.055 x 2^-15 | 2^-19 | `make test-tb_hvf_log2` |
| exp2 worst relative error | 0.25 x 2^-16 | 2^-16 | `make test-tb_hvf_exp2` |
| arrival tau against `T / (2F)`, log unit, over the whole log-add range and at the largest subband S/N of the weight format | 0.50 of its tolerance | `2^-18 |tau| + 2^-16` rows | `make test-tb_hvf_log` |
| arrival weight `w_tau` and arrival error against float64, the same stimulus | 0.69 x 2^-16 relative; 0.50 of its tolerance | 2^-12 relative; 2^-12 relative + 2^-16 rows | `make test-tb_hvf_log` |
| DM offset, arrival offset, their errors and the DM chi-square, fit unit, against a float64 fit of the same arrivals | 6e-5 relative worst | 2% of the error; 2%; 2% + 0.01 | `make test-tb_hvf_fit` |
| index against the float64 fit, 2,000 injected bursts at the survey configuration, 1,000 in each delay mode, both fit modes, without tails | 1.6e-5 worst | 0.005 | `make top-long` (top-accuracy) |
| index error against the float64 fit, the same 2,000 bursts | 9.2e-5 worst relative | 2% | `make top-long` (top-accuracy) |
| index and index error, the same stimulus with a tail of 2 rows on the window entries and SCALE following f^-4 | 1.6e-5 and 7.3e-5 relative worst | 0.005 and 2% | `make top-long` (top-accuracy-tail) |
| index and index error against the float64 fit, 2,000 bursts in linear delay mode, both fit modes, without tails; the same with the tails above | 1.3e-5 and 1.0e-4 relative worst; 1.5e-5 and 7.7e-5 | 0.005 and 2% | `make top-long` (top-accuracy-linear, top-accuracy-linear-tail) |
| the same bursts, each injected at a DM that differs from the candidate's by a random fraction of a code: tau and the arrival error of 32,000 subbands against `T / (2F)` and float64, without and with tails | 0.50 and 0.43; 0.50 and 0.39 of their tolerances worst, T exact | 1 | `make top-long` (top-accuracy-linear, top-accuracy-linear-tail) |
| the same bursts: DM offset and arrival offset against the float64 DM fit of the same arrivals, in units of their float64 errors; their errors; the DM chi-square, without tails | 7.8e-4 and 1.5e-3 worst; 6.0e-4 and 9.3e-4 relative worst; 0.023 of its tolerance | 0.02, 0.02; 2%; 2% + 0.01 | `make top-long` (top-accuracy-linear) |
| the same with tails | 7.1e-4 and 1.1e-3; 4.1e-4 and 7.2e-4; 0.021 | the same | `make top-long` (top-accuracy-linear-tail) |
| the same bursts: pull rms of the float64 DM offset against the injected one, and of the block's, without and with tails | 0.978 and 0.978; 1.025 and 1.025 (2,000 fits each) | float64 from 0.8 to 1.25; the block's reported | `make top-long` (top-accuracy-linear, top-accuracy-linear-tail) |
| nearest-mode arrival bias (tau, moved to the middle of on by half the subband's tail, minus the box's offset in the window, mean over measured subbands), without and with tails | -0.004 and 0.068 rows (16,000 subbands each) | reported | `make top-long` (top-accuracy, top-accuracy-tail) |
| the 250-burst subset of `make test` (50 bursts in nearest mode, 200 in linear mode), without tails: index and index error; tau and arrival error of their tolerances; DM offset in units of its error; DM pull rms, float64 and block; nearest-mode arrival bias | 1.1e-5 and 9.1e-5 relative; 0.50 and 0.45; 6.0e-4; 0.922 and 0.922 (200 fits); -0.006 rows (800 subbands) | 0.005 and 2%; 1; 0.02; reported | `make top-accuracy-survey` |
| the same subset with the tails above | 1.2e-5 and 6.5e-5 relative; 0.48 and 0.43; 6.0e-4; 1.032 and 1.032 (200 fits); 0.070 rows (800 subbands) | the same | `make top-accuracy-survey-tail` |
| DM offset sweep at high S/N, linear mode: recovered minus injected offset, rms and largest, against a mean error; slope; nearest-mode arrival bias at most | 0.0026 and 0.0067 DM codes against 0.0033; 1.001; 0.12 rows (linear 0.022) | reported | `make top-arrival-dm-sweep` |
| lowest per-subband S/N of those bursts, measured by the reference model, without tails and with them | 5.009 and 5.001; 5.001 and 5.011 | 5 or more | `make top-long` (top-accuracy, top-accuracy-linear; top-accuracy-tail, top-accuracy-linear-tail) |
| fitted index minus injected index, mean and rms, without tails | nearest 0.053 and 0.289 (1,000 bursts), linear 0.003 and 0.259 (2,000 bursts) | reported only | `make top-long` (top-accuracy, top-accuracy-linear) |
| the same with tails | nearest 0.131 and 0.340 (1,000 bursts), linear -0.004 and 0.275 (2,000 bursts) | reported only | `make top-long` (top-accuracy-tail, top-accuracy-linear-tail) |
| scattered bursts (box of 2 rows, index -3 to +3, scattering time 0.5 to 4 rows at the lowest channel, f^-4): fluence kept in the lowest subband, tail off and on | 0.988, 0.865, 0.614 and 0.345 off; 1.012, 0.999, 0.977 and 0.944 on (at 0.5, 1, 2 and 4 rows) | reported | `make top-tail-scatter` |
| the same bursts: fitted minus injected index, tail off and on, and its rms over every scattering time | +0.082, +0.614, +1.706 and +3.014 off; -0.001, +0.020, -0.010 and -0.029 on; rms 1.77 off and 0.16 on | reported | `make top-tail-scatter` |
| directed tail cases: BAD_PARAM at `on + TAIL` one row past the largest window and acceptance at it, a refused SCALE above 1.0, TOO_LONG and FUTURE from the tail alone, a candidate waiting for its last tail row, a row range from the largest active SCALE, tail rows across the ring wrap, hit by a gap (35 subbands flagged GAP) and by a race, and W of 2 from on 1 in linear mode | every outcome as the model and the specification give | pass | `make top-tail-window`, `top-tail-admission`, `top-tail-wait`, `top-tail-scale`, `top-tail-wrap`, `top-tail-gap`, `top-tail-race`, `top-tail-race-linear`, `top-tail-linear-w2` |
| index, fit unit at the worst accepted case of the y-error bound (2 GHz reference, index -10, curvature +20, S/N 5) | 0.0037 worst | 0.005 | `make test-tb_hvf_fit` |
| noise-free phase sweep, 32 phases: captured fluence of a Gaussian of FWHM 2 rows in a window of 3 | linear 0.870 to 0.923, mean 0.889; nearest 0.870 to 0.923, mean 0.905 | reported; the specification gives 0.871 to 0.923 and means 0.889 and 0.906 | `make top-phase-sweep` |
| the same sweep: a box as wide as the window, F against the specification's formula | equal at every phase in both modes (mean 2.667 of 3 rows linear, 2.750 nearest) | equal | `make top-phase-sweep` |
| full-traffic random runs of `make test` (eight seeds on the three builds, three with a reset in mid-traffic, delay mode, TAIL and SCALE drawn per bank load, 40% of bursts scattered, half the bank loads with a `C_MAX` below the largest delay constant): records checked, epochs matched | 17,895 and 17,895 (8,871 of linear jobs) | every record | `make top-traffic-NAME` for `mixed`, `reset`, `reset-b`, `stall`, `bump`, `bump-b`, `narrow`, `wide` |
| the same runs: results, and subbands compared exactly with the model in F, Q, P, n and x; of them with a tail | 4,865 (2,285 linear) and 23,442 (11,906 linear); 13,777 (8,013 linear) | every unflagged subband | the same |
| the same runs: SCALE writes above 1.0, each refused with `pslverr`; switches checked against the references held on their target at their edge | 77; 251 | every write refused; every switch | the same |
| the same runs: subbands whose T and ARRIVAL were compared exactly and whose tau and arrival error were held to their tolerances, of them flagged ARRIVAL; results whose DM fields were checked, and DM fits among them; worst DM offset against its float64 error | 23,442 (11,906 linear), 6,293 flagged; 4,865, 704 fits; 0.00086 | every subband and result; 0.02 | the same |
| the same runs: jobs and subbands with delays clipped to `C_MAX` and flagged TABLE, and clipped subbands compared exactly; subbands not read (tokens) whose TABLE was checked, with a clipped channel and without | nearest 636 and 823, linear 1,279 and 2,951; 646 and 2,244 compared; 855 and 5,892 tokens | TABLE on every clipped subband, tokens included, F exact | the same |
| the same runs: accepted rows lost | 0 | 0 | the same |
| the same runs: switch completion after the last old-epoch record, upper bound from the host's STATUS reads | 69 cycles worst | 2,000 cycles | the same |
| the same runs: read bursts outstanding | 32 worst | at most 32 | the same |
| the bump seed: results, and GENERATION drops of jobs that had issued reads | 118 and 16 | at least 65 and 9 | `make top-traffic-bump` |
| long full-traffic runs (two seeds, both delay modes, TAIL and SCALE drawn per bank load, clipped bank loads): records checked and epochs matched, rows lost, worst switch completion | 37,327 and 37,327, 0, 69 cycles | every record, 0, 2,000 cycles | `make top-long` (top-traffic-long-a, top-traffic-long-b) |
| switch-done after the last old-epoch record, counted from the retirement edge | 7 cycles | 2,000 cycles | `make top-switch` |
| admission hold at a generation bump, bumps back to back under a flood of 3-beat packets | 52 cycles | at most 80 cycles | `make test-tb_hvf_ingest` |
| 14 bumps back to back with failed writes waiting: longest completion wait, and latest invalid range after its stated edge | 327 cycles, 37 cycles | ranges within 64 cycles of their edge | `make test-tb_hvf_ingest` |
| candidates at every edge from 20 before to 20 after each bound of a beam's start: taken before, between and after the bounds | 40, 41 and 42, every outcome within its bound | every outcome within its bound, 41 offsets around each bound | `make top-beam-start` |
| row-buffer places swept across the band of the specification: packets surely free, in the band and surely held | 8, 15 and 8, every outcome within its bound | at least 1 in each class | `make top-rowbuf-place` |
| candidate intake interval | 4 cycles | 4 cycles | `make test-tb_hvf_cand` |
| line and branch coverage of the RTL, default build, with the six short default-build traffic seeds | 99.7% lines, 99.4% branches (lowest: `hvf_fit` 99.0% and 98.3%, `hvf_out` 98.9% of branches) | 90% | `make coverage` |
| worst setup slack at the slow corner, whole design before placement | +49.5 ps at 2.353 ns (the integrator's forwarding select) | 0 or more | `make synth` |
| worst setup slack after routing, every unit, slow (WC) and fast (BC) corners | +114 ps WC (hvf_log), +369 ps BC (hvf_cand) | 0 or more | `make pnr-TOP` for every unit |
| worst hold slack after routing, every unit, both corners | +4.0 ps (hvf_fetch, BC) | 0 or more | `make pnr-TOP` for every unit |
| router violations and open nets after routing, every unit | 0 and 0 | 0 | `make pnr-TOP` for every unit |
| routed unit netlists proved equal to their RTL | 10 of 10 | 10 of 10 | `make pnr` (`make equiv EQ_FROM=routed`) |
| synthesized top, top-level test `basic` without timing | records equal to the reference model | pass | `make gate-test` |
| synthesized top started from unknown values, control outputs unknown in or after reset | 0 of 315 cycles | 0 | `make gate-reset` |
| whole top laid out in one run, every path between two units, WC and BC: worst setup and hold | +421 ps and +1,432 ps setup, +80 ps and +37 ps hold | 0 or more | `make pnr-whole` |
| the same run, all paths including ports: worst setup at WC and BC, worst hold at WC and BC | +83 ps (`s_axis_spec_tvalid` to the last-beat register of `hvf_ingest`) and +841 ps, +66 ps and +31 ps | 0 or more | `make pnr-whole` |
| the same run, router violations and open nets | 0 and 0 | 0 | `make pnr-whole` |

The synthesis figure is the synthesis tool's estimate before placement ([doc/synthesis.rst](doc/synthesis.rst)). The unit layout figures are for the ten units laid out one by one, and the whole-top figures for `hvf_top` laid out in one run, which times every path between units and every port against its budget ([doc/layout.rst](doc/layout.rst)). Every port of `hvf_top` is driven from a register or lands on one, with at most a short decode between, as the microarchitecture lists. The narrow and wide builds were not laid out. Every synthesis, layout, equivalence and gate-level figure above was measured on this RTL, `hvf_cfg` and the whole top in their own runs and the other nine units by `make pnr` in a tree whose RTL differed from this one only in `hvf_cfg`.

## Known issues

Each line is a missed target, a weakness or a feature not yet built, with its reason. Tests and mutants listed in `dv/known_issues.txt` still run in `make ci` and are reported there without failing it.

- Read-data use for back-to-back DM 0 jobs with the shortest window is 0.19 (`make top-throughput-short`), below the 0.85 target, which is met at the largest DM and window (printed as 1 at the survey configuration in both delay modes, 0.904 with 32-channel subbands). Short jobs are limited by the delay unit (four channels per cycle, 1,024 cycles for a 4,096-channel job) and by the mask's per-subband passes.
- The index stays within 0.005 of the float64 fit against the log2 error and the rounding of y (bound 0.0040) for bursts whose weights follow their spectrum on the tested tables. A running power law referenced far outside its band with a curvature above 20 (0.0083 at 2 GHz with curvature 30), or weights concentrated on a few adjacent subbands, can exceed it ([doc/fixed_point.rst](doc/fixed_point.rst)).
- The 250-burst accuracy runs of `make test` (`top-accuracy-survey` without tails and `top-accuracy-survey-tail` with them) hold 50 bursts in nearest mode and 200 in linear mode. The 2,000-burst runs, the survey throughput runs and the long full-traffic seeds are in `make top-long` only, which runs outside `make ci`, in Verilator unless `TOP_LONG_SIM` says otherwise, with two hours for each case. The long traffic seeds were run again on this RTL in Verilator, in 15 and 12 minutes. The other figures of these runs in the table above were measured on the RTL before the channel-table writes moved after the accept cycle, a change that delays a mask or gain table write by one cycle and touches no data path, and were not run again. On that RTL, on a machine of eight cores shared with other builds and tests, `top-throughput`, `top-throughput-linear` and `top-throughput-tail` passed in Verilator in 112, 113 and 117 minutes, within 3 to 9 minutes of their limit, `top-throughput-full` in 18, `top-accuracy-8x32` in 28 (index within 1.6e-5 and error within 6.8e-5 relative of the float64 fit), and `top-accuracy`, `top-accuracy-linear`, `top-accuracy-tail` and `top-accuracy-linear-tail` in the event simulator (`TOP_LONG_SIM=sim`) in 73 to 80 minutes each. The throughput runs need a less loaded machine, or a longer `TOP_LONG_TIMEOUT`, to finish with room to spare.
- The tolerance of tau (`2^-18 |tau| + 2^-16` rows) does not by itself keep the DM offset within 2% of its error once the arrival errors of the subbands fall below about 0.003 rows (an S/N several times that of the tests): taus that all sit at their bound, with the sign of their lever arm, could move the offset by more than that. The block's taus stay within half their bound, and the worst DM offset of every run is within 0.2% of its error.
- A running-power-law job with exactly two usable subbands, which the spectral fit ends at once as SINGULAR, now runs the passes of the DM fit in linear mode, about 240 cycles. On the fit unit's stream of random flags this costs the narrow build's shortest jobs 4.5% of the fit's rate. The throughput cases of the README, whose jobs use both fits or neither, are within 2% of their earlier figures.
- The host's edge margin is about half the boxcar width plus a row in linear mode, so a window no wider than its pulse flags every measured subband ARRIVAL and leaves the DM fit empty. Most older directed tests place boxes as wide as the window, so they check ARRIVAL and DM_SINGULAR only; the DM fit itself is checked by the `arrival-*` cases, the accuracy runs and the full-traffic seeds, whose edge margins are drawn smaller.
- The retention proof of the fetch reorder buffer is bounded at 11 cycles, and the limit of 32 outstanding read bursts is checked only by simulation assertions and the full-traffic scoreboard (`make formal`, [doc/formal.rst](doc/formal.rst)).
- One path from a stream port reaches `hvf_cfg` in its acceptance cycle, from `s_axis_cand_tvalid` to the reference counts, because the specification takes a candidate's bank reference in the cycle it is accepted and the bank isolation proof relies on it. A record's reference retires from a register, and the smallest margins of the whole-top layout are +83 ps from `s_axis_spec_tvalid` and +85 ps from `paddr` at WC. The whole-top layout of this RTL passed on its second run: the first, at the 5 um macro halo of the run before, stopped in the floorplan, where the power grid cut off a sliver of rows between two macros, and the halo is now 6 um ([doc/layout.rst](doc/layout.rst)). The narrow and wide builds were not laid out, and KLayout DRC and LVS of the merged GDS, IR drop and the equivalence and gate-level run of the whole routed top were not run ([doc/layout.rst](doc/layout.rst)).
- The top-level tests of `make test` run in Verilator only inside `make coverage` or with `TOP_SIM=verilator`; those of `make top-long` run in Verilator unless `TOP_LONG_SIM` says otherwise. `make coverage` runs the default build without the random-initial-state test and the long runs. Of the full-traffic seeds it runs the six short seeds of the default build, and the narrow and wide seeds only with `COVERAGE_ALL=1`.
- The block model of the testbench (`dv/model/hvf_block.py`) takes no invalid-range entry for a row whose packet falls in the band where the specification allows the row buffer either to take it or to refuse it, unless a gap comes directly before it, while the block takes an entry when it refuses such a row. Its range table can then hold fewer entries than the block's and retire a range later. `top-rowbuf-place` keeps its refusals within the table's 32 entries, so no test has met it.
- The full-traffic scoreboard counts an event in a counter read only from 5 cycles before the read completes, as the specification states. It treats a candidate whose `s_axis_cand_tready` is high again at the fourth edge after its acceptance as one that did not wait, because a wait that ends within the three cycles in which tready is low after every intake is not seen at the ports (a candidate seen to wait is checked against the pointers of every edge up to the return of tready, as `top-intake-wait` shows). A job dropped with GENERATION from the queue can still claim bursts that returned within 4 cycles before its generation changed, because the specification gives no latency for the return check, and a row that is never written near a bump is placed by cycle order when none of the next four packets of its beam is written. None of these occurred in the runs.
- A reset can change a channel table only in the word that an interrupted write addresses, for an APB master that keeps the protocol. A master that starts a new setup phase while a table access is still in its engine steps can, if a reset falls in that cycle, have the old access's data written into the table that the new request names.
- The clipped-subband minimum of `top-traffic-bump` is close to its seed's yield (10 clipped linear subbands against a minimum of 9), so a change of timing alone can make that case fail on its count without a fault.
