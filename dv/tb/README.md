# Top-level testbench

The testbench is a Verilator C++ harness around `crb_dfe_top`. It drives the RTL and the reference model `DfeModel` (dv/model) in lockstep, one call of `DfeModel::step()` per clock, and compares every output of the top in every clock outside the full reset: each carrier `tready`, each DAC `tdata` and `tvalid`, `o_irq`, `o_obs_chain_sel` and `o_obs_tready`. Every APB response and every AXI response is compared with the model as well. A test fails at the first difference and prints the clock, the port, the expected and the seen value.

## Components

| part | behaviour |
|---|---|
| carrier source | one per carrier port: tone, random, ramp or zero samples; `tvalid` offered with a set probability and paused for a set number of clocks at a set interval, always held until accepted; `tdata` is random while `tvalid` is low |
| DAC sink | `tready` always high, low in single random clocks, or low for a set stretch at a set interval |
| timing generator | `i_symbol_strobe` on a period from a first clock (a period that is a multiple of 3 stays on the slot grid) plus single strobes on or off the grid; `i_tdd_dl_en` high or with a period and duty |
| APB manager | setup and access phases with the three wait states of the register port, random `i_pprot`, random idle clocks; the access goes to the model in its apply clock and the response is compared in the ready clock |
| AXI manager | INCR, WRAP and FIXED bursts of 1 to 256 beats with any ID, queued back to back; W beats may lead AW; `valid` and `ready` throttled with set probabilities; one answer per beat from the model, the write response taken as the worst over the beats |
| PA | one memory polynomial per chain (`PaModel`, dv/model/crb_model_rf.h) on the DAC samples, three taps and powers 0 to 4, tuned to about 33 dBc ACLR on the two-carrier stimulus after CFR |
| observation loop | complex gain and a delay of integer and fractional samples (32-tap Kaiser-windowed sinc) from each PA output toward the observation port, different for every chain |
| RF switch | follows `o_obs_chain_sel` four samples later and settles with a decaying, ringing blend of the old and the new chain (time constant 200 samples), so a capture taken before the holdoff carries both chains |
| observation ADC | gain to codes, Gaussian noise (1.5 LSB), rounding and clipping at full scale; `tvalid` low in a programmed window; a beat not taken is held |
| watchdog | a cycle limit per test and a timeout on every wait; either fails the test |

A write beat is given to the model in the clock after its W handshake, and read beat k in clock H + 2 + k after an AR handshake in clock H, which is when the interface specification has the request reach its unit. With `rready` throttled the read beat is given to the model at its R handshake instead, so tests that read across a bank flip keep `rready` high.

## Checks in every clock

* The model comparison above, with random initial state (`--x-initial unique`, `+verilator+rand+reset+2`) and assertions on. An RTL assertion fails the test.
* In every full reset clock after the first: no carrier `tready`, no AXI `ready`, no `o_pready`, no DAC `tvalid` and no `o_obs_tready`. The first reset clock is exempt, because these outputs are registers and the reset is synchronous.
* `o_dac_tvalid` is high in every clock outside the full reset except the first clock after it, and a DAC beat stays unchanged while `tready` is low.
* `o_pready` is high only in the fourth access clock, and `o_prdata` is zero outside the ready clock of a read without error.
* Bursts are accepted in the order in which their `valid` rose, a write first when both rose in the same clock.
* `rid`, `rlast`, `bid`, the order of responses, zero read data on error beats, a write response only after the last W beat, and stable B and R channels while the manager is not ready.

Bank ownership is checked through what the ports show, with the adaptation engine running as well: every access to a LUT or pulse shadow bank is answered as the model's ownership state decides (SLVERR exactly while the bank is pending a swap, locked or draining), read data come from the model's shadow bank, CRB_CH_STATUS is compared on every read, and the DAC data show which bank the datapath uses.

## Tests

| test | what it covers |
|---|---|
| reg_reset_values | reset value of every register, among them CRB_ID and CRB_VERSION, whose values the model takes from sw/crb_dfe_regs.h; pslverr on every unmapped and misaligned address |
| reg_access | random values and byte strobes on every register, refused out-of-range fields, plan lock and swap refusals, chain reset bits |
| reg_random | 3000 random reads and writes across mapped and unmapped addresses |
| reg_irq | underflow and strobe error interrupts, enables, W1C, counter clear |
| clear_race | counter clears, W1C and drop log clears landing on every phase of a steady stream of events |
| axi_bursts | every shadow word written and read back, INCR of every length 1 to 256, WRAP of 2 to 16 from every start, FIXED, throttled and back to back |
| axi_errors | DECERR for unmapped, capture, missing chains, branches and stages; SLVERR for size, burst type, WRAP length, misaligned start, partial `wstrb`, pending swap and locked plan; per-beat answers across a branch boundary |
| datapath_single, datapath_multi, datapath_saturate | one to four carriers per chain at several frequencies and gains, CFR and DPD bypassed, combiner saturation |
| reset_midtraffic | full reset at a random point of stream, APB and AXI traffic; APB read, AXI read and AXI write in the first clock after the reset |
| chain_reset | chain reset of each chain in mid-traffic, other chains compared throughout, every DAC port at one beat per clock |
| chain_reset_phase | two chains with one plan and constant input stay equal to each other across chain resets of one of them |
| chain_reset_plan | chain reset before, at and after a plan strobe with a swap pending; accesses in the first clock after the chain reset |
| plan_midsymbol | plans armed at random points of a symbol, taken at the next strobe |
| plan_lock | plan register and pulse writes every few clocks while the plan is locked |
| underflow, jitter_no_underflow | pauses longer than the FIFO covers, and jitter and pauses within it |
| duc_random | random plans, strobes on and off the grid, chain resets next to a plan being taken, pausing sources |
| strobe_off_grid | strobes one and two clocks off the slot grid |
| dac_backpressure | DAC `tready` low in single clocks and in stretches; the drop counter equals two samples per low clock |
| pulse_bank_flip | pulse shadow read back across plan flips |
| cfr_stage0, cfr_active | CFR with thresholds under the signal peaks, counters and drop log |
| lut_swap | identity and nonlinear tables with new branch delays swapped under traffic |
| edge_sweep | one LUT or pulse write started from 8 clocks before to 23 clocks after a swap request or a plan arm, so that it meets the request in every clock; both the accepted and the refused side are reached |
| swap_race, pulse_race | single-beat writes back to back around swap requests, plan arms and drains |
| pulse_readback_busy | pulse read-back while the generators are busy, with a bound on the burst time |
| tdd_ramp, out_cond_settings | TDD transitions with every ramp length, delay, gain, IQ and DC settings |
| soak_random | random register writes and reads, memory bursts, plans, swaps, chain resets, off-grid strobes, pausing sources and stalling sinks, all at once |
| smoke, smoke_changes | datapath, and mixed changes over 40,000 clocks, on the shipped build (smoke_changes also on the reduced one) |
| throughput | one beat of two samples per clock on every chain over 10^6 clocks with LUT swaps, plan changes and TDD transitions every few thousand clocks, bit-exact |
| duc_spectrum | capture of a single carrier for dv/scripts/duc_spectrum.py (needs `+capture=FILE`) |
| lut_owned | AXI reads and writes of an engine-owned LUT bank answer SLVERR, CRB_CH_SWAP and CRB_CH_DPD_TAP are refused, ownership returns after the enable clears |
| capture_checks | one single-mode iteration per capture check, each rejected for its own reason (uplink, observation gap, switch moved by software override, ADC clipping, low power, low peak, gate closed), and clean captures that swap |
| capture_readback | capture-only mode: both buffers read back through the memory port and the observation buffer compared with the beats the testbench drove; SLVERR while the capture runs, while the engine aligns and on writes; START refused in HOLD |
| switch_settling | capture-only captures right after the switch moves: with no holdoff the first 256 observation beats differ from a settled switch's output by more than -20 dB, with a holdoff of 2,048 clocks by less than -40 dB |
| zero_capture | an all-zero and an uplink-only capture with the checks off end as ill-conditioned, with no swap and the bank unchanged |
| basis_midway | a basis table write during an iteration gives no coefficient in it and one in the next |
| enable_clear | the enable cleared during synthesis and while the engine's swap is pending: ownership returns, the swap is withdrawn, software's next table and swap work |
| adapt_reset | the adaptation reset in every step of an iteration; an AXI capture read and LUT write reaching their units in the first clock after the reset ends, and the first APB read after it |
| chain_reset_swap | a chain reset while chain 0 has an engine swap pending; every chain keeps adapting |
| adapt_target | closed loop on the two-carrier stimulus at the CFR operating point, recordings for dv/scripts/adapt_target.py (needs `+stimulus=DIR +record=DIR`) |
| throughput_adapt | one beat per clock on every chain over 10^6 clocks while the engine adapts every chain, with plan changes every 1,000 to 3,000 clocks and a TDD period of 15,000 clocks |
| switch_holdoff | software takes the switch over (OBS_OVERRIDE) in SETTLE and in LEAD_IN; each iteration ends at once as switch moved, with no capture figures written |
| synth_waits_swap | a software swap left pending with no strobes keeps the engine in SYNTH_WAIT; strobes again perform it, then the engine's synthesis and swap |
| lut_overflow | a loop gain of 0.04, which the inverse gain limit turns into a table beyond Q2.14: rejected for LUT overflow under SAT_LIMIT 0 with the bank unchanged, swapped under SAT_LIMIT 0xFFF |
| capture_read_reset | capture memory bursts across the setting and the clearing of the adaptation reset, and reads and a write during it |
| lead_in_timeout | lead-in time-out T equal to LEAD_IN and one above it in capture-only mode, then every chain without downlink in continuous mode: select moves every HOLDOFF + T + 3 clocks in round robin, a T written during a wait applies from the next visit, uplink rejections counted |
| lead_in_timeout_reset | one lead-in time-out at the reset value of 2^22 clocks, with HOLDOFF and LEAD_IN at theirs, in capture-only mode: o_irq rises HOLDOFF + T + 3 clocks after the select move, STATE is LEAD_IN in the last clock of the wait, the uplink rejection is counted; then the same with T = 64 |
| swap_pending_enable | a software swap still pending when the engine takes the bank completes with the software branch delays |
| synth_stop_convert | an enable clear, a chain reset and an adaptation reset while the synthesizer converts coefficients; the next iteration's table is compared with the model from its swap |
| drain_readback | a capture-only capture whose chain is reset during the capture; the buffers are read through the memory port from the end of the capture on |
| reset_capture_end | the adaptation reset set from three clocks before to two clocks after the check clock of a capture-only capture; an end inside the reset counts nothing, raises no interrupt and holds no capture |
| align_frac_sweep, align_lag_edges, align_gains | alignment through a PA without memory: 20 fractional loop delays over the whole step with known gains, peak lags on, beyond and just inside the edges of the lag window, and inverse gains over magnitude and phase, judged against the accuracy of the Capture and alignment engines chapter |
| align_frac_sweep_memory, align_lag_edges_memory, align_gains_memory, align_frac_sweep_wiener | the same cases through the polynomial PA and the delay sweep through the Wiener-Hammerstein PA, judged against the loop's delay and gain plus those of the PA's best linear fit |
| stats_regs, stats_ccdf, stats_window, stats_peaks, stats_duc_sat, stats_resets, prot_power, prot_ratio, prot_ratio_full_scale, prot_burst_end, prot_burst_end_long, stats_smoke | statistics, protection and upconverter saturation counts, described in the verification chapter, section Statistics and protection at the top level |
| align_refine_limit, align_refine_hollow | carriers at plus and minus 0.30 and 0.42 of the sample rate, so the correlation beats between integer lags; the delay of every capture equals the chapter's refinement worked out by the testbench from the capture, and at least two captures reach a quotient over 16 (W not positive) |

## Builds and runs

Most tests run on a reduced build (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches). The smoke tests, a few register, memory port and capture tests, the throughput tests and the closed-loop targets run on the shipped build (4, 4, 3, 8, 12), which simulates on `TB_THREADS` threads (one unless set). A third build is the reduced one on the ASAP7 macro models.

| target | what it does |
|---|---|
| `make tb-build` | builds the reduced and the shipped configuration under `$(BUILD)/tb` |
| `make tb-build-macros` | builds the reduced configuration with `CRB_ASAP7_MACROS` and the macro models of dv/macros |
| `make tb-test` | runs dv/tb/tests_reduced.txt on the reduced build, `JOBS` at a time (every core unless set) |
| `make stats-test` | runs dv/tb/tests_stats.txt on the reduced build (dv/tb/stats.mk) |
| `make tb-test-macros` | runs dv/tb/tests_macros.txt on the macro build |
| `make tb-smoke` | runs dv/tb/tests_shipped.txt on the shipped build |
| `make stats-smoke` | runs dv/tb/tests_stats_shipped.txt on the shipped build |
| `make tb-throughput` | runs dv/tb/tests_throughput.txt on the shipped build, with software and with engine swaps |
| `make adapt-target` | runs `adapt_target` on the shipped build and judges ACLR, NMSE and iteration clocks with dv/scripts/adapt_target.py (dv/tb/adapt.mk) |
| `make adapt-target-seed2`, `make adapt-target-wiener` | the same on the carrier data of a second seed, and through the Wiener-Hammerstein PA model |
| `make duc-spectrum` | runs `duc_spectrum` on the reduced build and judges the capture with dv/scripts/duc_spectrum.py (dv/model/model.mk) |

A single test runs as `Vtb +test=NAME +seed=N` and prints one line starting with `RESULT`; `+verbose` also lists every APB and AXI transfer. The runner dv/tb/run_tests.sh counts a test without a RESULT line or past its wall-clock limit as failed, reports tests listed as `test|tb:NAME|reason` in dv/tests/known_issues.txt without failing, and ends with `N passed, N failed`.

## Limits

* The reference model's memories start at zero and the RTL's at random, so every test writes each shadow word it reads and both banks before a table or pulse is used.
* The observation port is idle unless a test sets `obs_on`.
* Tests that need an engine step to be under way wait on the model's sequencer state; the lockstep comparison then checks that the RTL is in the same step.
