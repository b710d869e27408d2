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

FEATURES

## Documents

The specification is in `doc/` (reStructuredText): `interface.rst` (ports, registers, memory map, resets and ordering rules), the unit chapters `duc.rst`, `cfr.rst`, `dpd.rst` and `out_cond.rst`, and `design_review.rst`. Software sees the block through `sw/crb_dfe_regs.h`.

## Build and test

The test command, which `.ci/run` also calls:

```
make lint elab test
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build; waivers, each with its reason, are in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys (`read_slang`) elaborates the whole shipped design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every self-checking suite, ending with one `N passed, N failed` line |

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, g++ and Python 3 with NumPy.

## Measured results

RESULTS

## Known issues

Failing tests that stay in the suite, missed targets and features not yet built are listed in `dv/tests/known_issues.txt`, one line and a reason each.
