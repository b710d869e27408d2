# Crabapple-DFE

Crabapple-DFE is the transmit digital front end of a 4T4R 5G NR TDD radio unit, written in SystemVerilog. Each of its four chains takes up to four 122.88 Msps carriers, upconverts and combines them into one 737.28 Msps composite stream, reduces its crest factor, predistorts it and conditions it for the DAC. One shared adaptation engine captures each chain in turn through the observation receiver and rebuilds that chain's predistortion tables in hardware. The whole block runs on one 368.64 MHz clock and moves exactly two samples per clock per chain.

```
 carrier ports (4 per chain)                                                per chain, x4
 ──────────► crb_duc ──► crb_cfr_stage x3 ──► crb_band_split ──► crb_dpd_actuator ──► crb_out_cond ──► crb_dac_port ──► DAC port
               │  ▲            │  ▲              u, u_A, u_B      │  ▲  ▲              ▲  │
               │  │ plan       │  │ pulse shadow                  │  │  │ LUT writes   │  │ gate open
               │  │            │  │                               │  │  │ and swaps    │ trip
               ▼  │            ▼  │                               ▼  │  │              │  ▼
            crb_stats (CCDF, peaks, saturations)                  crb_protect (power, ratio) ──► bypass, trip
                                                                  │  │
 observation port ──► crb_capture ──► crb_align ──► crb_corr_accum ──► crb_solver ──► crb_lut_synth
 o_obs_chain_sel ◄──  crb_adapt_seq (round robin, acceptance, ownership, swap requests)
 APB4 ──► crb_regs (chain blocks, external blocks 0x8000-0xFFFF)   AXI4 ──► crb_axi_mem (LUT, pulse, capture)
 i_symbol_strobe, i_tdd_dl_en ──► crb_timing
```

## Features

- Four transmit chains, each with four carrier ports (AXI4-Stream, 16-bit I/Q at 122.88 Msps, 8-entry FIFO per port) and one 64-bit DAC port at two samples per clock.
- Carrier upconverter: per-carrier gain, 47-tap half-band and x3 polyphase interpolation, 32-bit NCO with a quarter-wave table and first-order correction, combiner. Carrier plans are shadowed, armed by software and applied at a symbol strobe with no output gap. Every saturation point reports events.
- Crest factor reduction: three peak-cancellation stages with x2 interpolated peak search, a grouping window of 2 to 16 samples, eight pulse generators per stage, 128-tap pulses from shadowed pulse banks, dropped-peak counters and a 16-entry drop log. The last stage clips its output to its threshold and counts the clipped samples, so the CFR output never exceeds that threshold.
- DPD actuator: twelve LUT branches with memory depth 4 and lag/lead -2 to +2, ping-pong banks swapped at a symbol marker together with their branch delays, an engine write port of one entry of every branch per clock, bypass.
- Concurrent dual-band predistortion datapath: a band splitter per chain (fixed 43-tap Hilbert filter, the other half at least 60 dB down outside guard bands of ±34.32 MHz around 0 and ±fs/2, u_A + u_B equal to u exactly) feeds the actuator u, u_A and u_B. Each branch takes its signal from u, u_A or u_B and its table index from the magnitude of u, u_A, u_B or the joint magnitude of both bands, set with its delays in the shadow and active branch settings, so a change between one-band and two-band tables is an ordinary LUT swap at a symbol marker. The adaptation engine still fits one-band tables (two-band adaptation is not built yet, see the known issues).
- Output conditioner: integer and 1/64-sample Farrow delay, gain, IQ-imbalance matrix, DC offset, raised-cosine TDD ramps of 1 to 1024 samples, protection trip, saturation counters.
- Adaptation engine, indirect learning over up to 24 GMP basis functions: capture of 16,384 samples of the DPD output and the observation with switch-settling holdoff and lead-in, coarse lag by cross-correlation, fine delay, inverse loop gain and quality, correlation accumulation in block floating point on 64 complex MAC lanes, damped Cholesky in a 36-bit floating-point format with an ill-conditioning flag, LUT synthesis held above the fitted peak, round robin over the enabled chains with ten rejection reasons and a programmable lead-in time-out, LUT ownership by handshake, an adaptation reset of its own, and capture-only mode for software.
- Statistics on one selectable chain and tap (CCDF over sixteen thresholds, power, peak), per-stage peak counts and upconverter saturation counts; per-chain power and power-ratio protection with alarms.
- Control: APB4 register file with counters, sticky interrupt status, per-chain resets and external register blocks; AXI4 subordinate (INCR, WRAP, FIXED, up to 256 beats) for the LUT, pulse and capture memories, with reads and writes served fairly; C register header `sw/crb_dfe_regs.h`.
- End-to-end latency from symbol strobe to DAC port: 314 clocks.

## Documents

The specification is written in reStructuredText in `doc/`. It consists of the interface specification (ports, registers, memory map, resets and ordering rules), one chapter for each of the upconverter, crest factor reduction, DPD actuator, output conditioner, adaptation engine, capture and alignment engines, correlation accumulator, regularized solver, and statistics and protection, the verification chapter with the test plan and results, and the design review. Software sees the block through `sw/crb_dfe_regs.h`. The synthesis and layout flow is described in `syn/README.md`, and the testbench, the reference model and the coverage flow in the READMEs of their folders under `dv/`.

CRB_VERSION reads 0x00010000 (version 1.0), with the major version in bits 31:16 and the minor version in bits 15:0.

## Build and test

The test command, which `.ci/run` also calls:

```
make -k lint elab test coverage formal mutants
```

With `-k` one failing target does not hide the others. `coverage` reads the data that `test` leaves, so it runs only when `test` passed.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build; waivers, each with its reason, are in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys (`read_slang`) elaborates the whole shipped design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every self-checking suite, the target measurements included, ending with one `N passed, N failed` line; the reduced top-level and unit suites run on builds that carry the coverage hook, and the units that hold memories and part of the reduced top level run again on builds with simulation models of the ASAP7 macros (`dv/macros`) |
| `make formal` | SymbiYosys proofs of the saturating counter, LUT bank ownership, the engine's ownership handshake and the memory port's order, each with a simulation twin and deliberate test bugs that must fail |
| `make mutants` | applies each deliberate fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the suite or the single test (`suite:test`) that must catch it, or proves it equivalent with eqy |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, from the data that `make test` leaves, with the exclusions of `dv/coverage/exclusions.txt`; fails under 90 %, on missing data, or on a cover point that is neither reached nor listed as a known issue |
| `make synth` | outside CI: bottom-up synthesis of the shipped design for ASAP7 with the OpenROAD flow scripts, every unique module mapped once, timed before placement at the slow and fast corners |
| `make equiv` | outside CI: every unit of the tree whose elaborated text differs from the units that `make synth` last mapped is proved equivalent to them with yosys, unit by unit |
| `make pnr` | outside CI: the OpenROAD flow on every unit, from the synthesis netlists, to routing and post-route timing at the slow and fast corners; a unit of at most 40,000 standard cells with the units below it is laid out whole, and a larger one from its own netlist with its child units as blocks from their own layouts; fails on any run that is not routed clean with positive slack and on any unit that no run lays out |
| `make gls` | outside CI: the synthesized netlists of seven units in Icarus Verilog with the ASAP7 cell models, every flip-flop starting at X, against vectors recorded from their RTL; the reduced top's netlist under the top-level harness in Verilator (`make gls-top`, about two hours); and the reduced top's netlist from X through reset in Icarus (`make gls-top-x`) |

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys with yices and bitwuzla, eqy, g++, ccache and Python 3 with NumPy; `make synth`, `make pnr` and `make gls` also need the OpenROAD flow scripts in `FLOW_HOME`, and `make gls` needs Icarus Verilog as well. Most tests run on a reduced build (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches, the adaptation engine at full size); lint, elaboration, the smoke tests with a few register, memory port and capture tests, the throughput runs, the closed-loop runs and the crest-factor run use the shipped sizes.

## Measured results

Measured on this repository's own testbenches. Each figure names the make target that measured it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| samples per clock per chain over 10^6 clocks, shipped build, engine adapting every chain, plan changes and TDD transitions every few thousand clocks | exactly 2 | exactly 2 on all four chains, 1,000,851 clocks, 4,110,492 DAC beats bit-exact with the model | `make tb-throughput` |
| samples per clock per chain over 10^6 clocks, shipped build, LUT swaps alternating between one-band and two-band branch settings every few thousand clocks, plan changes and TDD transitions | exactly 2 | exactly 2 on all four chains, 1,003,084 clocks, 84 swaps each way, every DAC beat bit-exact with the model | `make tb-throughput` (throughput_dualband) |
| band splitter: level of the other half outside guard bands of ±34.32 MHz around 0 and ±fs/2 | at least 60 dB down | 69.24 dB with the rounded coefficients (ripple 0.0056 dB per half); 69.38 dB on RTL tones; 71.2 dB at the DAC on eleven tone pairs | `make tables-check`, `make band-unit`, `make tb-test` (dualband_split_response) |
| ACLR of the PA model output after five adaptation iterations, two-carrier 100+100 MHz 256QAM, PA at about 33 dBc uncorrected | at least 48 dBc | 58.0 / 58.8 / 60.1 / 59.0 dBc on chains 0 to 3 | `make adapt-target` |
| the same on the carrier data of a second seed | at least 48 dBc | 59.6 / 59.2 / 56.8 / 57.6 dBc | `make adapt-target-seed2` |
| the same through a second PA model (Wiener-Hammerstein, stronger memory), 33.0 dBc uncorrected | at least 48 dBc | 53.4 / 54.5 / 54.3 / 54.5 dBc | `make adapt-target-wiener` |
| NMSE of the PA model output after five iterations, after the best delay (to 1/64 sample) and complex gain | at most -38 dB | -48.6 / -50.4 / -47.5 / -57.4 dB; second seed -48.7 / -50.5 / -47.4 / -57.4 dB; second PA -45.3 / -46.1 / -44.7 / -47.7 dB. After the best whole-sample delay the first PA gives -35.0 / -36.6 / -38.8 / -36.3 dB, because its own group delay of 0.027 sample then counts as error | `make adapt-target`, `make adapt-target-seed2`, `make adapt-target-wiener` |
| clocks from capture start to LUT swap, every chain | at most 150,000 | at most 89,755 in all three runs | `make adapt-target` and its two variants |
| PAPR at 0.01 % CCDF and CFR-added EVM per carrier | 7.5 dB and 2.0 % | 7.49 dB and 2.59 % / 2.58 %, **missed** (ACLR 59.3 dB, 498 samples clipped by the last stage) | `make cfr-target` |
| lowest EVM at 7.5 dB PAPR of an ideal CFR whose correction stays on the occupied subcarriers, same signal | (bound, no target) | 2.36 % / 2.36 %, so no in-band CFR reaches 2.0 % on this signal; peak cancellation reaches 2.07 % only at a CFR-added ACLR of 45.4 dB | `make cfr-sweep` |
| CFR output above the last stage's threshold by more than 1 LSB, other than at a counted, dropped peak | no sample | none of 737,284 at the operating point and none of 8,847,372 in three further seeds of eight slots (no peak dropped); the unit bench's clip build, none of 222,594; at the DAC port, none of 61,724 on the shipped build (one carrier, thresholds 9500 / 9000 / 8500) and none of 38,062 per seed on the reduced build with 20 to 28 dropped peaks | `make cfr-target`, `make cfr-bound`, `make cfr-unit`, `make tb-smoke` (shipped_cfr_clip), `make tb-test` (cfr_clip_drops) |
| upconverter images and NCO spurs, RTL output | 70 dB and 90 dB below the carrier | -86.5 dBc and -113.5 dBc | `make duc-spectrum` |
| accumulator and solver durations | 52,000 and 8,000 clocks | 49,828 and 4,933 | `make accum-unit`, `make solver-unit` |
| alignment estimate, start to estimates | 22,000 clocks | 21,118 | `make tb-test` (assertion a_estimation_clocks) |
| self-checking tests, unit and top level, targets included | all pass | 698 passed, 0 failed in the `.ci/run` of revision `45365a0`; the crest-factor miss and cfr-unit:clip_marker_burst_g2 are listed, not counted | `make test` |
| proofs and their test bugs | all pass | 34 passed, 0 failed (five proofs, their simulation twins and test bugs), revision `45365a0` | `make formal` |
| deliberate one-line RTL faults (mutant table) caught | every row, at most two waived | 100 rows in one run of revision `45365a0`: 96 killed by their tests, 2 proved equivalent with eqy (M18, M21) and 2 waived with their reasons: M43, and M94 (the reset value of the clip's bypass register), whose eqy proof was stopped at the runner's limit of 1,800 s per step; the same proof passed in the runner with `--limit 5400` in 3,017 s with two jobs | `make mutants` |
| line and branch coverage of the RTL, and the test plan's cover points | 90 % each, every cover point | 99.1 % lines (5,360 of 5,407), 98.3 % branches (1,878 of 1,910); 66 of 66 cover points, revision `45365a0` | `make coverage` |
| gate-level simulation from X of seven unit netlists (crb_timing, crb_dac_port, crb_axi_mem, crb_adapt_seq, crb_regs_adapt, crb_protect, crb_out_cond) | no X on any output after reset, every output equal to the RTL | 7 of 7 units, 0 mismatches and 0 X outputs | `make gls` |
| the reduced top's synthesized netlist (2,709,095 cells, 73 macros, synthesized from the RTL of revision `441fc24`; the verification chapter lists every RTL change since, none of them in this netlist) under the top-level harness, bit-exact with the model | one top-level test with a LUT swap and one adaptation iteration from capture to swap | 4 of 4 tests pass: smoke_changes, lut_swap, cfr_active, capture_checks (414,566 clocks at 96 to 145 clocks/s) | `make gls-top` |
| the reduced top's netlist from X in Icarus through reset, then APB reads, an AXI read and carrier beats | every control output known after reset | every control output known and every answer as specified, in three runs of 0.70 to 0.87 million cells, because the whole netlist needs about 25 GB to compile; the second chain is in no run | `make gls-top-x` |
| setup slack before placement, whole shipped design, slow corner, 2712.67 ps clock | positive | at least +487.5 ps in every unit (`crb_align_gain_sum`), +584.2 ps in `crb_stats`; 7,495,078 cells and 337 macros over 67 units, from an empty build folder on revision `0df9920`, whose RTL is that of `9949c8d` and current | `make synth` |
| style changes outside the two-band units (upconverter saturation in one function, named enumeration and pipeline widths), against the synthesized units of revision `ea60c42` | every changed unit proved equivalent | 54 units: 28 unchanged, the other 26 (the top included) proved equivalent, none failed, on revision `66e60f2`; the alignment unit's radicand and 27 nets of the solver's complex MAC are left out of the matching, and every port is proved. The synthesis figures above were later taken on the current RTL, so no unit depends on this proof for its figures | `make equiv` |
| hold slack before placement, slow and fast corners, and the budgets between the top's units | positive | at least +2.6 ps at WC and +10.8 ps at BC in every unit, with a hold buffer on every memory macro input pin but the clocks; registered unit outputs reach the next unit's inputs by 499.6 ps against the 813.8 ps budget at WC, and the 18 outputs that inputs reach without a register go to block outputs only; `make synth` passes, in the same run as the setup figures above | `make synth` |
| layout of every unit, whole up to 40,000 cells with the units below it and otherwise with its child units as blocks (61 runs on the current tree): routed, DRC, setup and hold slack after routing at WC and BC, 2712.67 ps clock | every run routed, no violation, positive slack | `crb_protect_chain`, `crb_solver_newton`, `crb_regs_chain` and `crb_sat_counter` routed clean from their current netlists, and `crb_regs_chain` with twenty `crb_sat_counter` blocks routed clean in a test at a lower threshold; the other runs, among them every parent up to `crb_dfe_top`, were not made, **failing** (known issues, synthesis folder's README) | `make pnr` |

Revision `45365a0` passed every target of the test command with `.ci/run` from a fresh clone with an empty HOME on eight cores in 70 min 26 s. The runner stopped M94's eqy proof at its limit of 1,800 s, and the last 21 minutes, the final mutant rows, shared the machine with a `make synth` of two jobs. On two cores (`taskset -c 0,1`) `.ci/run` passed in 114 min 31 s on revision `b97e378` (the RTL and tests of `02df3cd`), of which the last 29.5 min were M94's proof until its limit; this is inside the two-hour limit and above the 100-minute aim (known issues). The current tree has not been timed on two cores.

## Known issues

Failing tests that stay in the suite, missed targets, features not yet built and known weaknesses of the design and its verification are listed in `dv/tests/known_issues.txt`, one line and a reason each.
