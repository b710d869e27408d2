# Crabapple-DFE

Crabapple-DFE is the transmit digital front end of a 4T4R 5G NR TDD radio unit, written in SystemVerilog. Each of its four chains takes up to four 122.88 Msps carriers, upconverts and combines them into one 737.28 Msps composite stream, reduces its crest factor, predistorts it and conditions it for the DAC. The whole block runs on one 368.64 MHz clock and moves exactly two samples per clock per chain.

```
 carrier ports (4 per chain)                      per chain, x4
 ──────────► crb_duc ──► crb_cfr_stage x3 ──► crb_dpd_actuator ──► crb_out_cond ──► crb_dac_port ──► DAC port
               ▲  │            ▲  │                 ▲  │                 ▲
               │  │ events     │  │ pulse shadow    │  │ LUT shadow      │
 i_symbol_strobe  ▼            │  ▼                 │  ▼                 │
 i_tdd_dl_en ► crb_timing   crb_regs (APB4) ◄── status, counters, drop log
                            crb_axi_mem (AXI4) ──► LUT and pulse shadow banks
 observation port ──► held ready (capture engine not built)
```

## Features

- Four transmit chains, each with four carrier ports (AXI4-Stream, 16-bit I/Q at 122.88 Msps, 8-entry FIFO per port) and one 64-bit DAC port at two samples per clock.
- Carrier upconverter: per-carrier gain, 47-tap half-band and x3 polyphase interpolation, 32-bit NCO with a quarter-wave table and first-order correction, combiner with saturation count. Carrier plans are shadowed, armed by software and applied at a symbol strobe with no output gap, and stay locked until the last unit has taken them.
- Crest factor reduction: three peak-cancellation stages with x2 interpolated peak search, a grouping window of 2 to 16 samples, eight pulse generators per stage, 128-tap pulses from shadowed pulse banks, dropped-peak counters and a 16-entry drop log.
- DPD actuator: twelve LUT branches with memory depth 4 and lag/lead -2 to +2, ping-pong banks swapped at a symbol marker together with their branch delays, bypass.
- Output conditioner: integer and 1/64-sample Farrow delay, gain, IQ-imbalance matrix, DC offset, raised-cosine TDD ramps of 1 to 1024 samples, saturation counters.
- Control: APB4 register file with counters, sticky interrupt status and per-chain resets; AXI4 subordinate (INCR, WRAP, FIXED, up to 256 beats) for the LUT and pulse shadow banks; C register header `sw/crb_dfe_regs.h`.
- End-to-end latency from symbol strobe to DAC port: 283 clocks in the shipped build.

Not built yet: the capture, alignment, correlation, solver and LUT synthesis units and the adaptation sequencer, the statistics and the protection unit. Until they are, the observation port holds `tready` high outside reset and ignores its data, `o_obs_chain_sel` comes from a register, the capture regions of the memory map answer DECERR, and LUT banks are loaded by software.

## Documents

The specification is in `doc/` (reStructuredText, index in `index.rst`): `interface.rst` (ports, registers, memory map, resets and ordering rules), the unit chapters `duc.rst`, `cfr.rst`, `dpd.rst` and `out_cond.rst`, the rules fixed ahead of the adaptation engine in `adaptation.rst`, the test plan and results in `verification.rst`, and `design_review.rst`. Software sees the block through `sw/crb_dfe_regs.h`.

## Build and test

The test command, which `.ci/run` also calls:

```
make lint elab test mutants
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build; waivers, each with its reason, are in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys (`read_slang`) elaborates the whole shipped design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every self-checking suite, the target measurements included, ending with one `N passed, N failed` line |
| `make mutants` | applies each deliberate fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the suite that must catch it, or proves it equivalent with eqy |
| `make synth` | outside CI: synthesizes each unit at the shipped size with the OpenROAD flow scripts for ASAP7 and times it at the slow and fast corners before placement |

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, eqy, g++, ccache (optional, speeds up the mutant builds) and Python 3 with NumPy; `make synth` also needs the OpenROAD flow scripts in `FLOW_HOME`. Most tests run on a reduced build (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches); lint, elaboration, the smoke tests, the throughput run and the crest-factor run use the shipped sizes.

## Measured results

Measured on this repository's own testbenches. Each figure names the make target that measured it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| samples per clock per chain over 10^6 clocks, shipped build, LUT swaps, plan changes and TDD transitions every few thousand clocks | exactly 2 | exactly 2 on all four chains, 4,167,908 DAC beats bit-exact with the model | `make tb-throughput` |
| PAPR at 0.01 % CCDF and CFR-added EVM per carrier, two-carrier 100+100 MHz 256QAM | 7.5 dB and 2.0 % | 7.50 dB and 2.59 % / 2.58 %, **missed** (ACLR 59.4 dB) | `make cfr-target` |
| upconverter images and NCO spurs, RTL output | 70 dB and 90 dB below the carrier | -86.5 dBc and -113.5 dBc | `make duc-spectrum` |
| upconverter filter images and NCO spurs, quantized tables | 70 dB and 90 dB below the carrier | -79.3 dBc and -102.1 dBc | `make duc-tables-check` |
| self-checking tests, unit and top level, targets included | all pass | 193 passed, 0 failed; the crest-factor miss is listed, not counted | `make test` |
| deliberate one-line RTL faults (mutant table) caught | 30 of 30, at most two waived | 28 killed by their suites, 2 proved equivalent with eqy, none waived | `make mutants` |
| worst setup slack per unit at the slow corner (ASAP7, shipped size, after buffering, before placement, 2.713 ns clock) | positive | crb_out_cond 491 ps, crb_duc 980 ps, crb_regs 1225 ps, crb_axi_mem 1499 ps, crb_dac_port 1739 ps, crb_timing 1794 ps; crb_cfr_stage and crb_dpd_actuator not finished in the last run | `make synth` |

Linearization (ACLR and NMSE after adaptation) and the adaptation cycle budget are not measured, because the adaptation engine is not built. Coverage, formal proofs and layout (`make pnr`) are not run yet.

## Known issues

Failing tests that stay in the suite, missed targets and features not yet built are listed in `dv/tests/known_issues.txt`, one line and a reason each.
