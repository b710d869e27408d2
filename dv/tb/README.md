# Top-level testbench

The testbench is a Verilator C++ harness around `crb_dfe_top`. It drives the RTL and the reference model `DfeModel` (dv/model) in lockstep, one call of `DfeModel::step()` per clock, and compares every output of the top in every clock outside the full reset: each carrier `tready`, each DAC `tdata` and `tvalid`, `o_irq`, `o_obs_chain_sel` and `o_obs_tready`. Every APB response and every AXI response is compared with the model as well. A test fails at the first difference and prints the clock, the port, the expected and the seen value.

## Components

| part | behaviour |
|---|---|
| carrier source | one per carrier port: tone, random, ramp or zero samples; `tvalid` offered with a set probability and paused for a set number of clocks at a set interval, always held until accepted; `tdata` is random while `tvalid` is low |
| DAC sink | `tready` always high, low in single random clocks, or low for a set stretch at a set interval |
| timing generator | `i_symbol_strobe` on a period from a first clock (a period that is a multiple of 3 stays on the slot grid) plus single strobes on or off the grid; `i_tdd_dl_en` high or with a period and duty |
| APB manager | setup and access phases with the three wait states of the register port, random `i_pprot`, random idle clocks; the access goes to the model in its apply clock and the response is compared in the ready clock. A transfer is dropped in full reset, unless `apb_hold_in_reset` is set, in which case `psel` and `penable` stay high through the reset and the four access clocks are counted again from the first clock after it |
| AXI manager | INCR, WRAP and FIXED bursts of 1 to 256 beats with any ID, queued back to back; W beats may lead AW; `valid` and `ready` throttled with set probabilities; one answer per beat from the model, the write response taken as the worst over the beats |
| PA | one memory polynomial per chain (`PaModel`, dv/model/crb_model_rf.h) on the DAC samples, three taps and powers 0 to 4, tuned to about 33 dBc ACLR on the two-carrier stimulus after CFR; `adapt_target` with `+pa=wiener` and `align_frac_sweep_wiener` use the Wiener-Hammerstein model (`WienerPaModel`) instead |
| observation loop | complex gain and a delay of integer and fractional samples (32-tap Kaiser-windowed sinc) from each PA output toward the observation port, different for every chain |
| RF switch | follows `o_obs_chain_sel` four samples later and settles with a decaying, ringing blend of the old and the new chain (time constant 200 samples), so a capture taken before the holdoff carries both chains |
| observation ADC | gain to codes, Gaussian noise (1.5 LSB), rounding and clipping at full scale; `tvalid` low in a programmed window; a beat not taken is held |
| watchdog | a cycle limit per test and a timeout on every wait; either fails the test |

A write beat is given to the model in the clock after its W handshake, and read beat k in clock H + 2 + k after an AR handshake in clock H, which is when the interface specification has the request reach its unit. With `rready` throttled the read beat is given to the model at its R handshake instead, so tests that read across a bank flip keep `rready` high.

## Checks in every clock

* The model comparison above, with random initial state (`--x-initial unique`, `+verilator+rand+reset+2`) and assertions on. An RTL assertion fails the test.
* In every full reset clock after the first: no carrier `tready`, no AXI `ready`, `bvalid` or `rvalid`, no `o_pready` or `o_pslverr`, no DAC `tvalid`, no `o_obs_tready` and no `o_irq`, with `o_prdata`, every DAC `tdata` and `o_obs_chain_sel` zero. The first reset clock is exempt, because these outputs are registers and the reset is synchronous. Only DAC `tvalid` is checked there, and it must be high when the clock before was out of reset.
* `o_dac_tvalid` is high in every clock outside the full reset except the first clock after it, where it is low, and a DAC beat stays unchanged while `tready` is low.
* `o_pready` is high only in the fourth access clock, and `o_prdata` is zero outside the ready clock of a read without error.
* Bursts are accepted in the order in which their `valid` rose, a write first when both rose in the same clock.
* `rid`, `rlast`, `bid`, the order of responses, zero read data on error beats, a write response only after the last W beat, and stable B and R channels while the manager is not ready.

Bank ownership is checked through what the ports show, with the adaptation engine running as well: every access to a LUT or pulse shadow bank is answered as the model's ownership state decides (SLVERR exactly while the bank is pending a swap, locked or draining), read data come from the model's shadow bank, CRB_CH_STATUS is compared on every read, and the DAC data show which bank the datapath uses.

## Tests

| test | what it covers |
|---|---|
| reg_reset_values | reset value of every register, among them CRB_ID and CRB_VERSION, whose values the model takes from sw/crb_dfe_regs.h; pslverr on every unmapped and misaligned address; CRB_CH_CNT_CFR_CLIP of every built stage reads 0 and is in the register list that the register tests sweep |
| reg_access | random values and byte strobes on every register, refused out-of-range fields, plan lock and swap refusals, chain reset bits |
| reg_random | 3000 random reads and writes across mapped and unmapped addresses |
| reg_irq | underflow and strobe error interrupts, enables, W1C, counter clear |
| clear_race | counter clears, W1C and drop log clears landing on every phase of a steady stream of events; each read after a clear of the last stage's CRB_CH_CNT_CFR_CLIP equals the samples that the model's last stage clipped from the clock before the clearing edge, and every other stage's counter reads 0 |
| axi_bursts | every shadow word written and read back, INCR of every length 1 to 256, WRAP of 2 to 16 from every start, FIXED, throttled and back to back |
| axi_errors | DECERR for unmapped, capture, missing chains, branches and stages; SLVERR for size, burst type, WRAP length, misaligned start, partial `wstrb`, pending swap and locked plan; per-beat answers across a branch boundary |
| axi_wrap_fixed | WRAP of 2, 4, 8 and 16 beats from every start of its window on a LUT bank, a pulse bank and both capture buffers, FIXED of 1 to 256 beats on each with a partial `wstrb` on the last beat, every ID on accepted, SLVERR and DECERR bursts; every beat is also judged against the memory map and the words the test wrote |
| axi_bank_edges | INCR bursts across every branch, stage and chain boundary inside a 4 KiB page (AXI4 forbids crossing a page, so the 16 KiB LUT chain and region boundaries are not crossed), again with a swap pending on one chain and a plan locked on another; burst-level SLVERR ahead of DECERR ahead of partial `wstrb` on unmapped addresses; OKAY beats of a refused burst written, error beats not |
| axi_arbitration | AR and AW rising in one clock on a free port, reads into a stream of writes, writes into a stream of reads, both streams at once and a throttled mix; every grant, ready, write beat, write response and first read beat checked against the Order and timing rules in every clock, with no path from an input to a ready or valid output in the same clock; a read waits at most 26 clocks behind 16-beat writes and 49 in the mixed stream, and no write is passed by more than one later read |
| axi_stall | `rready` low for 1 to 300 clocks from each of the first twelve beats of a read, `bready` low for up to 316 clocks around the write response, and both at 10 % for long bursts; R fields zero while `rvalid` is low |
| apb_corners | every `i_pstrb` pattern on every RW register, with the merged value checked on five full-width ones; RO writes answered without error and ignored; reserved bits read 0 after a write of ones; W1C and WC under every pattern, WO registers read 0 and act only with `i_pstrb[0]`; write and read with no idle clock; every `i_pprot` value on accepted and refused reads and writes |
| apb_window | every word of 0x0000 to 0xFFFF read, each refused one also written, and misaligned reads and writes in every 4 KiB block; the reserved external blocks and the unbuilt chains answer nothing; CRB_CH_CNT_CFR_CLIP at 0x1AC + 0x10 x s answers exactly for s < NUM_STAGES |
| reset_sweep | full reset in every clock of an APB write and of 8-beat AXI write and read bursts, with the manager dropping its valids in reset and with one holding them through it; a write keeps exactly the beats that reached the bank before the first reset clock, no response follows the reset, and the first APB transfer, AXI read and AXI write after it start in the first clock and are accepted in the second |
| datapath_single, datapath_multi, datapath_saturate | one to four carriers per chain at several frequencies and gains, CFR and DPD bypassed, combiner saturation |
| reset_midtraffic | full reset at a random point of stream, APB and AXI traffic; APB read, AXI read and AXI write in the first clock after the reset |
| chain_reset | chain reset of each chain in mid-traffic, other chains compared throughout, every DAC port at one beat per clock |
| chain_reset_phase | two chains with one plan and constant input stay equal to each other across chain resets of one of them |
| chain_reset_plan | chain reset before, at and after a plan strobe with a swap pending; accesses in the first clock after the chain reset |
| chain_reset_ports | chain reset of chain 0 with the memory port idle and under 256-beat LUT writes or pulse and LUT reads throttled to 30 %, which run through the flush with every beat OKAY; carrier `tready` low from the second clock after the setting write's apply clock to the second clock after the clearing write's, and a held beat taken in the third; DAC `tvalid` and `o_irq` (PLAN_DONE) high throughout, IN_RESET read during and after; an AXI read and write with `valid` from the last flush clock and from the first clock after it, each taken in the next clock |
| adapt_reset_ports | the adaptation reset with chain 0 held by the engine, idle and under a stream of single-beat LUT writes: `o_obs_tready` low exactly from a + 2 to b + 1 with a beat taken in b + 2, every LUT beat that reaches the chain from a + 3 to b + 1 written and every other one refused, STATUS, LUT_SW_OWN, IRQ_STATUS and ENABLE read during it, the coefficients of a finished iteration read as zero, `o_irq` high throughout, and a capture read with `valid` in b + 1 taken in b + 2 and returning the buffer as before |
| adapt_reset_steps | the adaptation reset in SETTLE, LEAD_IN, CAPTURE and HOLD of capture-only captures: every register of block 0x8000 and 0x9000 but CTRL and STATUS reads the same before, during and after it, BUFFERS clear, RELEASE refused afterwards, and the next capture is held |
| reset_capture_ports | full reset at 14 points of a 64-beat capture read with observation beats offered: `o_irq`, `o_obs_chain_sel`, `o_pslverr`, `o_prdata`, `o_rvalid` and `o_bvalid` low in every reset clock after the first, no read beat in the three clocks after the reset, an observation beat taken in the second clock, and a capture read and a CRB_IRQ_STATUS read started in the first clock, the read taken in the second and returning the buffer as before the reset |
| reset_engine_steps | full reset in ALIGN, ACCUM, SOLVE, SYNTH (after the synthesizer's first writes) and SWAP (engine swap pending) of single-mode iterations; a LUT read in the first clock after the reset, taken in the second, returns the shadow bank as the reset left it, STATUS is IDLE with SW_OWN set, the swap is dropped and a LUT write is accepted |
| reset_strobe_held | `i_symbol_strobe` high in the last 1, 2, 3 and 4 clocks of a full reset starts no schedule; the first strobe after the reset starts it and sets the slot grid |
| apb_reset_release_read, apb_reset_release_write | reads and writes of CRB_OBS_CTRL, CRB_CH_OC_GAIN (chain 0) and CRB_ADAPT_LEAD_IN_TIMEOUT held through the end of a full reset of 8 or 2 clocks, with the setup clock in the last reset clock, 2, 3, 4, 5 and 7 clocks before the end, or before the reset so that the first, second or third access clock is the first reset clock. `o_pready` must come in the fourth clock after the reset and in no clock before it, with the apply clock in the second. A read returns the reset value (0, 0x4000 and 0x00400000) after another value was written, and a write is read back |
| plan_midsymbol | plans armed at random points of a symbol, taken at the next strobe |
| plan_lock | plan register and pulse writes every few clocks while the plan is locked |
| underflow, jitter_no_underflow | pauses longer than the FIFO covers, and jitter and pauses within it |
| duc_random | random plans, strobes on and off the grid, chain resets next to a plan being taken, pausing sources |
| strobe_off_grid | strobes one and two clocks off the slot grid |
| duc_nco_edges | frequency word 0 with phase words on both sides of every quadrant edge and at table indices 0 and 255 with fractions 0 and 127 and the dropped bits 0 and all ones, each DAC sample within 4 LSB of the input rotated by the phase; frequency words 1, 0x3FFFFFFF, 0x40000000, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xC0000000 and 0xFFFFFFFF, each sample within 6 LSB of the one before it advanced by the word |
| duc_gain_enable | carrier gains 0, 1, 0x4000, 0x4001 and 0xFFFF on an input of I = 32767, Q = -32768: the DAC samples follow the gain rule of the upconverter chapter (exactly zero at gain 0), gain saturations are counted above unity only, and every beat is taken without underflow; one carrier disabled and enabled again while the other carriers stay enabled (carrier 1 between carriers 0 and 2 on the shipped build, carrier 0 beside carrier 1 on the reduced one), taking no beat and raising `tready` in no clock while disabled, with no underflow on either side |
| duc_sat_points | every carrier of every chain at gain 0xFFFF, in phase, on constant I = Q = -32768, constant +32767 and a square wave between them: gain and combiner saturations in every case, COMB_SAT set, half-band and x3 saturations on the square wave only, since the filters pass a constant exactly |
| plan_back_to_back | a new plan armed as soon as the last one is idle, 20 times per chain with a strobe in every slot and 10 times with the strobe high in every clock (STROBE_ERR set), each taken exactly once and armed for at most 6 clocks; a second arm and a write of 0 before the strobe are refused and the plan is taken once |
| strobe_first_clock | a strobe in the first clock after a full reset starts the schedule (STARTED before the next strobe, a strobe 301 clocks later off the grid); the release of a chain reset from 6 clocks before to 6 clocks after the slot clock of a strobe that finds the plan armed, taken at that strobe exactly for the earlier releases and for the release in the slot clock itself, with one underflow exactly when the release falls in a slot clock; carrier `tvalid` held high through every chain reset with `tready` low |
| fifo_limits | `tvalid` low for 23, 24, 25, 27 and 28 clocks right after the beat that fills the FIFO of each carrier: 0, 0, 1, 1 and 2 underflows read from CRB_CH_CNT_UNDERFLOW, with the UNDERFLOW flag set exactly when one is counted |
| tdd_strobe_edges | `i_tdd_dl_en` rising and falling from 3 clocks before to 3 clocks after a strobe, the `dl` of every `sym` pair equal to the input of its strobe clock; `i_tdd_dl_en` low from one strobe to the next, with every DAC beat of that symbol after the one-sample ramp zero and a plan taken at its strobe |
| dl_edge_latency | One constant carrier per chain, with the CFR stages and the predistorter bypassed, while `i_tdd_dl_en` falls and rises on the slot grid for every ramp code 0 to 10. The DAC beat in clock u + L of an edge in clock u is the first one that the gate changes, with L = 24 + 76 x NUM_STAGES + 18 + 18 + 12 + 1 from the latency table of the interface chapter. Every beat from u + L - 2 to the end of the ramp equals the constant scaled by the raised-cosine gain that the test works out from the formula of the conditioner chapter. It runs on both builds, because the interface chapter gives L for the shipped build |
| lut_read_at_swap | Four 256-beat reads of a LUT shadow bank, each started so that its beats reach the predistorter in every clock around a software swap. The beat that arrives in the clock before `o_swap_done` and every later one return the table of the bank that was active, and the earlier ones the table that the swap brings in, as the memory bus section of the DPD actuator chapter gives |
| prot_identity_windows | Two beating tones per chain through a predistorter with unity on branch 0, zero on the other branches and zero branch delays, so that its output is its input two samples later. OUT_POWER and IN_POWER of 24 windows of 256 samples per chain, both read within one decided window, must be equal, which holds only when the input power is delayed by the 19 clocks of the Windows section of the statistics chapter. With DPD_BYPASS set the output leads by one clock and the two means must differ in at least one window |
| dac_backpressure | DAC `tready` low in single clocks and in stretches; the drop counter equals two samples per low clock |
| pulse_bank_flip | pulse shadow read back across plan flips |
| cfr_stage0, cfr_active | CFR with thresholds under the signal peaks, counters and drop log |
| lut_swap | identity and nonlinear tables with new branch delays swapped under traffic |
| edge_sweep | one LUT or pulse write started from 8 clocks before to 23 clocks after a swap request or a plan arm, so that it meets the request in every clock; both the accepted and the refused side are reached |
| swap_race, pulse_race | single-beat writes back to back around swap requests, plan arms and drains |
| pulse_readback_busy | pulse read-back while the generators are busy, with a bound on the burst time |
| tdd_ramp, out_cond_settings | TDD transitions with every ramp length, delay, gain, IQ and DC settings |
| cfr_window_limits | grouping windows of 2 and 16 samples on the same tones, the window of 2 finding more peaks; windows 0, 1, 17 and 31 refused with the register unchanged |
| cfr_thresh_limits | threshold 0xFFFF on every active stage with a saturated combiner finds no peak; threshold 0 on stage 0 with noise-like carriers fills the drop log past 16 entries (OVERFLOW, every entry from stage 0); every stage bypassed detects nothing and a cleared log stays empty; stage 1 bypassed between two active stages detects nothing while both others do and fill the log again, with no entry from stage 1 |
| cfr_ctrl_toggle | window (2 to 16) and bypass of a random stage rewritten every 5 to 45 clocks under traffic, with thresholds under the peaks on every stage |
| cfr_thresh_exact | a periodic low-level carrier at 0 Hz; the threshold is set to the root of a local maximum whose power is a perfect square, and the test requires local maxima that meet the threshold exactly with no point above it within 8 points, so that a comparison taking P >= T^2 would change the peak count |
| cfr_clip_drops | the output invariant of the CFR chapter on the stimulus of shipped_cfr_clip, with both carriers of the reduced build at +0x18000000 and -0x18000000 and I and Q uniform in ±3677 (the power of one carrier at ±5200), so that the two generators drop peaks; besides the checks of shipped_cfr_clip, every chain must have a dropped peak read back from the drop log |
| pulse_swap_consecutive | a new pulse, new thresholds and a plan arm after every flip, so that the pulse bank and the thresholds change at eight consecutive strobes with CFR active; a pulse write right after each arm is refused |
| dpd_tap_sweep | 20 swaps at consecutive markers that give every branch every data delay 0 to 3 with every lag -2 to +2 on tables that rise with the index; CRB_CH_DPD_TAP_ACTIVE read back after each |
| dpd_swap_extremes | a bank of Q2.14 extremes (0x7FFF and 0x8000) and a bank of unity on every branch, whose sum saturates; a swap at eight consecutive markers with DPD_BYPASS switched while each waits, a second request refused; no saturation counted while bypassed, some with each bank |
| marker_edges | a plan arm applied from 6 clocks before to 6 clocks after clock u + 1 of a strobe in clock u, and a LUT swap request from 6 clocks before to 6 clocks after u + 24 + 76 x (NUM_STAGES - 1) + 89 + 18 + 5, the last clock whose request is pending when the marker reaches the decision stage; the pulse bank or the LUT bank must flip for that strobe exactly when the request is not late |
| tdd_ramp_corners | a one-sample ramp with the downlink changing at every slot; a 1024-sample ramp with a 300-clock TDD period, where the gate never opens fully; the ramp code lowered in a ramp up and raised in a ramp down |
| oc_trip_ramp | a power trip in the middle of a 1024-sample ramp up, cleared in the middle of the ramp down with the downlink on, after which the gate opens in less than a full ramp |
| flush_mid_ramp | chain 0 reset half way up or down a 1024-sample ramp while CFR stage 0 drops peaks and the predistorter runs with leads and lags; the first downlink beat after the reset starts a complete ramp of 512 clocks |
| oc_limits | integer delays 0 and 31 with the output checked sample by sample against the conditioner input D + 1 samples back, fractional delays 1 and 63, gains 0x7FFF and 0x8000, full-scale DC offsets alone on the port and on the signal, IQ matrices at the Q2.14 extremes, swapped and zero, with CRB_CH_CNT_OUT_SAT read for each |
| soak_random | random register writes and reads, memory bursts, plans, swaps, chain resets, off-grid strobes, pausing sources and stalling sinks, all at once |
| smoke, smoke_changes | datapath, and mixed changes over 40,000 clocks, on the shipped build (smoke_changes also on the reduced one) |
| shipped_carriers | shipped build: a different four-carrier plan on every chain. Carriers 2 and 3 of chains 2 and 3 are starved one at a time, and each must be the only carrier of its chain that underflows and, with only its underflow enabled, the only source of `o_irq` and of its chain's bit in CRB_IRQ_STATUS. A plan change on chain 3 sets PLAN_DONE there only and locks no other chain. Chain 3 is reset while the others run, and chain 2 takes a plan as chain 3 restarts, with every DAC port at one beat per clock. Random plans with pausing sources follow on chains 2 and 3, and carrier 3 of chain 3 at gain 0xFFFF must count gain saturations |
| shipped_cfr_generators | shipped build: two tones per chain with thresholds under every envelope peak, CFR windows of 16 and then 2. From the model's peak events the testbench finds at least three generators busy at once with windows of 16 and all eight with windows of 2, never more than eight, and no drop with a generator free (a drop needs eight allocations in the 64 clocks before it). Drop counters, statistics counters, PEAK_DROP and the drop log are read on every chain. A pulse bank flip on chain 3 with its generators busy refuses writes through the lock and the drain and accepts them after it |
| shipped_cfr_clip | shipped build: full reset of three clocks, strobes from clock 10 every 180 clocks, both pulse banks of every stage holding the same real Hamming-windowed sinc (zeros 3 taps apart), then a plan with thresholds 9500, 9000 and 8500 and windows of 16, with carrier 0 of every chain at 0x18000000 and I and Q uniform in ±5200 in every clock, for 12,000 clocks. Every DAC sample from the plan's first sample at the port has a magnitude of at most 8500 + 1 LSB, unless a dropped peak of its chain has its centre within 64 samples, and each such sample is printed with its peak. Each DAC sample must equal the sample of the model's last stage output 49 clocks and one sample earlier (the conditioner's delay at reset), which gives its sample index. CRB_CH_CNT_CFR_CLIP of the last stage must be non-zero and equal to the model's count on every chain, the other stages' counters must read 0 while their outputs pass their thresholds, every dropped peak must be counted in CRB_CH_CNT_PEAK_DROP, and the drop log, read and cleared every 2,000 clocks, must hold the records of the dropped peaks |
| shipped_lut_branches | shipped build: four rounds of twelve distinct non-identity tables and branch delays on chains 2 and 3, reaching every data delay and lag, with branch 11 at data delays 0 and 3 and lags -2 and +2. The shadow tables and DPD_TAP are read back before each swap, and the bank flip, DPD_TAP_ACTIVE and the active tables are checked after it |
| shipped_adapt_subset | shipped build: continuous adaptation enabled on chains 1 and 3 selects 1, 3 and 1. Enabling 0 and 2 instead aborts the iteration on chain 1 and selects 2, then 0. `o_obs_chain_sel` shows the selected chain in every step, and CRB_ADAPT_CNT_DONE, the LUT banks and CRB_ADAPT_LAST_RESULT show completed swaps on chains 1, 2 and 3 and none on chain 0 |
| shipped_chain_map | shipped build, no symbol strobes: every RW register of the four chain blocks written with a legal random value, then read back once every chain is written, with the bits of the field tables of the interface chapter; every other register of each block read, written with all ones and read again without an error, DPD_TAP_ACTIVE unchanged; the first two and the last two words of every LUT branch and pulse stage of every chain written, then read back once all are written; a plan arm and a swap request on one chain at a time set PLAN_ARMED, PLAN_LOCK and SWAP_PENDING of that chain only, PLAN_ARM and SWAP read 0, a plan write to the armed chain is refused, and chain 3 then refuses LUT and pulse writes |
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
| engine_start_refusals | capture-only mode: RELEASE in IDLE, START of a chain that is not built, START in continuous mode and in the adaptation reset, START and RELEASE in SETTLE, LEAD_IN, CAPTURE, DRAIN and HOLD, and RELEASE in the END clock are refused, with every counter, IRQ_STATUS, LAST_RESULT and the last figures unchanged; START of a chain in chain reset (capture-only and single mode) and of a chain that is not enabled (single mode) is accepted and dropped; HOLD lasts to the clock after the RELEASE apply clock |
| engine_setting_limits | capture-only mode with HOLDOFF and LEAD_IN at 0 and 0xFFFF, LEAD_IN_TIMEOUT at 1, at LEAD_IN and at LEAD_IN + 1, and CHECK_OFF with downlink low: SETTLE from two clocks after the START apply clock for HOLDOFF + 1 clocks, the capture from the clock after the lead-in, a time-out END in t1 + T, STATE in the last clock of the wait, `o_irq` two clocks after END, and the uplink count, LAST_RESULT and capture figures after each |
| engine_reject_order | single mode, captures that fail several checks at once (uplink, gap and low TX power; switch moved, gap and clipping; gap, clipping and low observation power; clipping, low TX power and low peak; low observation power and gate closed; gate closed and low peak; low peak and poor alignment): the first reason of the table is counted, a capture check ahead of any alignment check; every counter, IRQ_STATUS, `o_irq`, the LAST_CAPTURE flags and LAST_ALIGN read after each |
| engine_enable_steps | continuous mode on both chains: a chain added in SETTLE, the selected chain removed in SETTLE, LEAD_IN, CAPTURE and ACCUM, the other chain removed in CAPTURE and every chain removed in ALIGN; DRAIN from the clock after the abort clock, BUFFERS in DRAIN, nothing counted or recorded, and the next selection after the aborted chain |
| engine_mode_switch | MODE written during an iteration: capture-only to single (the capture is held and RELEASE is taken in single mode), single to capture-only (counted as low peak, not held), single to continuous (the next chain is selected in the clock after END), continuous to single (no further iteration) and capture-only to continuous (held until RELEASE) |
| engine_flush_edges | capture-only mode: a chain reset first seen in the last LEAD_IN clock (DRAIN of one clock), the first CAPTURE clock (DRAIN until the capture unit ends), the last two CAPTURE clocks, the END clock and the first HOLD clock (held with CAPTURED set); a full reset in the first CAPTURE clock and in END |
| engine_flush_units | single mode: a chain reset first seen in the first and in the last clock of ALIGN, ACCUM, SOLVE, SYNTH and SWAP, each START at the strobe phase of a calibration iteration so that the marker falls in the same clock; DRAIN from the next clock with nothing counted and LAST_RESULT, LAST_CLOCKS and IRQ_STATUS kept, except in the last SWAP clock, where the swap done completes the iteration and counts it |
| engine_check_abort | an abort in a check clock: a chain reset in the check clock of a capture-only capture, and the enable cleared for the check clocks after the capture and after the alignment; nothing counted and LAST_RESULT kept, and the figure registers read without the harness comparison and compared between the RTL and the model, which must agree |
| engine_fit_limits | single mode with every basis entry unused (reason 8 with NO_SIGNAL and NO_CROSS) and with all 24 entries used (three branches, powers 0 to 7) at the reset solver settings, with DIAG_FLOOR, CROSS_FLOOR, EPSILON and LAMBDA each at the largest binary32 value and with every setting zero; LAST_RESULT, LAST_ILL, the coefficients, every counter, IRQ_STATUS, LAST_CLOCKS (at most 150,000 clocks) and the LUT bank must agree |
| engine_coef_store | single mode with the capture checks off: COEF_RE(0) read in the clock before the solver's done pulse (zero), in the done clock and five clocks after each (the solution, unchanged from the done clock on); the enable cleared during SOLVE, with DRAIN lasting until the done pulse and the store holding the solution afterwards; the reads are compared with the model by the test |
| engine_fit_check_abort | single mode with the capture checks off: the enable cleared for the check clock after the solution, with DIAG_FLOOR at 2^127 (NO_SIGNAL), and for the check clock after the synthesis, with a loop gain of 0.04 (saturated entries); LAST_ILL and LAST_SAT written in that clock, nothing counted, LAST_RESULT and IRQ_STATUS kept |
| align_frac_sweep, align_lag_edges, align_gains | alignment through a PA without memory: 20 fractional loop delays over the whole step with known gains, peak lags on, beyond and just inside the edges of the lag window, and inverse gains over magnitude and phase, judged against the accuracy of the Capture and alignment engines chapter |
| align_frac_sweep_memory, align_lag_edges_memory, align_gains_memory, align_frac_sweep_wiener | the same cases through the polynomial PA and the delay sweep through the Wiener-Hammerstein PA, judged against the loop's delay and gain plus those of the PA's best linear fit |
| stats_regs, stats_ccdf, stats_window, stats_peaks, stats_duc_sat, stats_resets, prot_power, prot_ratio, prot_ratio_full_scale, prot_burst_end, prot_burst_end_long, stats_smoke | statistics, protection and upconverter saturation counts, described in the verification chapter, section Statistics and protection at the top level |
| align_refine_limit, align_refine_hollow | carriers at plus and minus 0.30 and 0.42 of the sample rate, so the correlation beats between integer lags; the delay of every capture equals the chapter's refinement worked out by the testbench from the capture, and at least two captures reach a quotient over 16 (W not positive) |
| capture_figures | three capture-only captures with the clip level at full scale, at half the largest observation component and at zero; LAST_TX_POWER, LAST_OBS_POWER, LAST_OBS_PEAK and the clip count of LAST_CAPTURE equal the figures worked out from both buffers as read back through the memory port |
| stats_power_carry | statistics windows of 1 to 48 beats on a near full-scale tone, so that the low half of the power sum carries out in the last beat of many windows; POWER_HI is compared with the model after each |
| stats_load_reads | windows of 2 and 1 beats alternating between two constant streams; every results register, STATUS and IRQ_STATUS read with apply clocks t_e + 4, t_e + 5 and t_e + 6, which must return the old value up to t_e + 5 and the new one at t_e + 6, and every results register holds a different value before and after each load |
| stats_ccdf_thresholds | thresholds at a constant sample power of 2^31 and one either side, at 0, 1, 2^31 - 1, 2^31 + 1 and full scale, repeated and unsorted, at every tap; all sixteen equal; then a periodic tone whose own sample powers are the thresholds, shuffled, so that samples meet their threshold exactly. Every window is also compared with the results the testbench works out from the model's stream at the tap |
| stats_settings_midwindow | CHAIN, TAP, DL_ONLY, LENGTH and all thresholds rewritten during a window, with a CMD write without lane 0 and one of zero: the window ends with the settings of its START; the next START takes the new settings, and its DL_ONLY window waits while the downlink is off |
| stats_tap_switch | every tap of every chain switched to every other one in mid-window, on tones of different frequencies per chain; the results equal those of the old selection and differ from those of the new one |
| stats_short_restart | LENGTH 1 and 2 on a chain held in reset, so that the last beat comes at a known clock after the release; a START or an ABORT with apply clock t_e - 3 to t_e + 7: DONE rises at t_e + 6 only for commands at t_e + 6 and later, and SAMPLES shows which window was loaded |
| stats_sat_clear_race | a square wave at gain 0xFFFF saturates every upconverter stage of every carrier; each saturation counter is cleared at six consecutive clock phases, and the value read five clocks later must equal the events at the model's ports from the clock before the clearing edge |
| stats_peak_clear_race | the same for every peak counter, with two tones per chain 92.16 MHz apart and CFR thresholds that fall from stage to stage; allocations come once per 32 clocks or less, so further clears are aimed at them until two meet one at the clearing edge |
| stats_irq_edges | a window of 2 beats on a constant stream with CRB_STATS_IRQ_ENABLE set or cleared with apply clock t_e + 3 to t_e + 8, so that the write meets the load of DONE at t_e + 5: `o_irq` must be high exactly in the clocks after those in which DONE and the enable are both set, and BLOCK[4] of CRB_IRQ_STATUS read at t_e + 4 to t_e + 7 and in the access after each write shows the level of its apply clock; with DONE set and enabled, a W1C of 0, a W1C and an IRQ_ENABLE write without lane 0 change nothing, and a W1C of DONE lowers `o_irq` in the second clock after its apply clock, with IRQ_STATUS, IRQ_ENABLE and CRB_IRQ_STATUS read in the next three accesses |
| stats_counter_edges | one isolated gain saturation every 120 clocks on carrier 0 of chain 0: two reads 5 clocks apart placed so that the event clock e at the ports falls from 3 clocks before to 3 clocks after the second apply clock, which counts the event exactly when it is at or before apply clock - 2; a clear and a read in the next access from e - 5 to e + 3, where the read holds the event exactly for clears at e - 1 to e + 3; x3 counter clears of a square-wave carrier aimed at clocks whose previous clock brings two events; every saturation counter then read against the port events since its own last clear |
| prot_limit_edges | POWER_LIMIT 0 and 0xFFFFFFFF, and FLOOR 0 and 0xFFFFFFFF with R 0, on a full-scale constant with 64- and 4,096-sample windows; both limits and R at 0 on silence and R 0 on a predistorter of zero gain, none of which trips; R 0xFFFF tripped by three branches of gain 1.99 (power gain 35.6); with that table the ratio alarm bypasses the actuator with DPD_BYPASS clear, and only while the alarm is set |
| prot_write_timing | POWER_LIMIT, R and FLOOR moved across their trip point in both directions with apply clock t_e + 2 to t_e + 10: the alarm rises at t_e + 6 or t_e + 10 when the write applies at t_e + 4 or earlier and one window later otherwise; CTRL writes at t_e + 3 that are refused, go to the other chain or go to an RO register restart nothing, while an accepted one without byte lanes or with the same value restarts the chain |
| prot_alarm_races | both checks tripping in every 64-sample window; a clear of both alarms in each of the 32 clocks of the window and of one alarm at t_e + 4 to t_e + 10, where only a clear at t_e + 5 keeps the power alarm and only one at t_e + 9 the ratio alarm; IRQ_ENABLE walked bit by bit, bits of chains not built included, over a mix of set alarms, with `o_irq` and CRB_IRQ_STATUS read for each |
| prot_flush_dl | a chain reset first seen by the unit at t_e + 3 to t_e + 12, after which the power alarm rises only for t_e + 6 and later and the ratio alarm only for t_e + 10 and later; POWER_LIMIT 0 through a 300-clock chain reset, with no trip in it or on the silent windows after it and a trip at the end of the first window with output; a trip with the downlink off, which keeps the gate closed when the downlink returns until the alarm is cleared |
| prot_first_window | the first protection window after a full reset, at the reset value of WINDOW_LOG2, starts in the first clock with `i_rst_n` high: OUT_POWER read with apply clock t_e + 4 and t_e + 5 returns 0 and at t_e + 6 and t_e + 7 the mean of the partly silent window, and the next window's mean is higher |
| plan_release_write | a plan shadow write and a PLAN_ARM write with apply clocks from two before to two after the last clock with PLAN_LOCK, found from a calibration plan: refused up to and including the last locked clock, accepted after it, with the register read back |
| swap_done_write | CRB_CH_DPD_TAP and CRB_CH_SWAP writes with apply clocks from two before to two after the last clock with SWAP_PENDING: refused while pending; an accepted delay write stays in the shadow set and is not copied by the swap that just ended, an accepted request makes a new swap pending |
| flush_plan_events | a chain reset whose first flush clock falls from three before to two after the plan done of the last stage: the lock ends with the earlier of the two, once, with PLAN_DONE set; a plan arm and a swap request written during a chain reset that spans a strobe are accepted, nothing is taken or swapped in the flush, the plan is taken at the first strobe after it and the swap completes after it |
| flush_strobe_edge | a plan armed during a chain reset whose last flush clock falls from one clock before to three clocks after a single strobe on the slot grid: the plan is taken at that strobe, exactly once, when the last flush clock comes before the strobe's slot clock (two clocks after it), so also for a strobe in the last flush clock, and at the next strobe otherwise |
| underflow_clear_race | an underflow in every slot of one carrier; a W1C of UNDERFLOW, a clear of its counter and a read of the counter at every phase of the slot: a bit set at the clearing edge keeps `o_irq` high, the counter holds the event of the clearing edge, and a read returns the count of its apply clock |
| droplog_clear_race | drop log clears back to back under steady drops until four meet a record at the clearing edge; entry 0 is then that record |
| droplog_clear_two_stages | drop log clears under steady drops until three meet records of two or more stages at the clearing edge, with no other such clock before the status read: CRB_CH_DROPLOG_STATUS read at the first apply clock the port allows equals the COUNT and OVERFLOW worked out from the model's records since the edge (OVERFLOW set), entry 0 is the record of the lowest stage at the edge and entry 1 that of the next clock with a drop |
| lut_read_swap_edge | 64-beat LUT shadow reads whose beats reach the predistorter from about 30 clocks before to 30 after a swap done, on banks of different contents: beats up to two clocks before the swap done read the old shadow, later ones the bank that was active |
| pulse_read_flip_edge | 128-beat pulse shadow reads across the bank flip of stage 0: a request in the last clock of the old bank reads the old shadow, from the flip clock on the new one |
| lut_own_edge | LUT reads across ENABLE set (refused from the second clock after the apply clock) and cleared (answered from the third), and a 64-beat write across ENABLE set, whose beats that reach the bank before the engine owns it are written |
| start_state_edge | capture-only captures that end in a lead-in time-out; START with apply clock in the last LEAD_IN clock and in END is refused, in the first IDLE clock accepted |
| obs_select_handover | CRB_OBS_CTRL written while the engine drives the switch is stored and does not reach the port; the port changes in the clock after the apply clock of ENABLE set and cleared and of OBS_OVERRIDE set and cleared |
| engine_end_races | a clear of a rejection counter, a W1C of REJECT and a counter read with apply clocks around the END of a lead-in time-out: the clear and the W1C in END keep the new count and flag, a read in END returns the old count |
| setting_selection_edge | continuous mode on one chain without downlink; LEAD_IN_TIMEOUT and HOLDOFF written with apply clock t0 - 1 reach the visit selected in t0, and written in t0 the next visit |
| engine_swap_done_races | single mode with START at the strobe phase of a calibration iteration; ENABLE cleared with apply clock a four, three, two, one and zero clocks before the engine's swap done, so that the withdrawal (a + 2) comes two clocks and one clock before it or in its clock, or the abort (a + 1) or the apply clock falls in it, and RESET set with the swap done in a + 1 and in a: the swap is withdrawn when it is due in a + 4 and stands in every other case, and the iteration is counted only when the abort clock is the swap done clock or later and RESET is clear |
| adapt_reset_swap_done_races | the same with RESET set with apply clock a four, three and two clocks before the engine's swap done, so that the withdrawal (a + 2) comes two clocks before it, in the clock before it or in its clock: the swap is withdrawn when it is due in a + 4 and stands otherwise, and no case is counted |
| chain_reset_swap_done_races | the same with a chain reset of the adapted chain whose first flush clock f (apply clock + 2) comes one clock after the swap done, in its clock, or one, two and three clocks before it: a swap done in f - 1 or in the abort clock f completes a counted iteration, one in f + 1 (the withdrawal clock) stands and is not counted, and a swap due in f + 2 or f + 3 is not made, because the actuator decides no swap while the flush is high |
| basis_capture_edge | single mode with CHECK_OFF, so that t2 = t1 = START apply clock + 3 + HOLDOFF: a BASIS entry written with apply clock t2 - 1 gets a coefficient in its iteration, one written in t2 only in the next; TAP(1) written in t2 - 1 is active after the swap of its iteration, TAP(2) written in t2 is not |
| check_threshold_edge | single mode, TX_POWER_MIN raised to its top with apply clock one before the check clock after the capture (rejected for low power and counted) and in the check clock itself (accepted, ALIGN follows) |
| strobe_err_clear_race | single strobes one clock off the slot grid; a W1C of STROBE_ERR with apply clock one before, at and one after the clock after the strobe error: only the clear that meets the error at its clearing edge keeps the bit, seen on `o_irq` two clocks after the apply clock |
| capture_own_edge | single mode, 32-beat capture buffer reads across the end of the capture, where only the beat that reaches the capture unit in tf (busy before, owned by the engine from the check clock on) is answered, and across the first SOLVE clock, from which every beat is answered |
| capture_setting_edge | capture-only mode with CHECK_OFF; the clip level dropped to 0 with apply clock t2 - 1 counts every observation sample of the capture that starts in t2 + 1, with apply clock t2 none |
| rho_start_edge, solver_start_edge | single mode; RHO at 0xFFFF or CROSS_FLOOR at the largest binary32 value written with apply clock p - 2, p - 1 and p, where p is the start pulse of the alignment or the solver (the first ALIGN or SOLVE clock, after a check clock): only the write in p - 2 reaches the iteration, which ends with QUALITY_LOW and reason 7 or with NO_CROSS and reason 8, and the other iterations swap |
| solver_damping_start_edge, solver_threshold_start_edge | the same for the other solver settings, each of which rejects the iteration with reason 8 when it is taken: LAMBDA at the largest binary32 value, whose damping product overflows (PIVOT), DAMP_FLOOR at the negative of that value (PIVOT on negative pivots), DIAG_FLOOR at the largest value (NO_SIGNAL) and EPSILON at 2 (PIVOT, since every pivot is under twice the largest damped diagonal) |
| obs_delay_start_edge | capture-only mode with CHECK_OFF; OBS_DELAY moved from 0 to 512 with apply clock p - 2, p - 1 and p of the capture start pulse p = t2 + 1, with one observation beat missing halfway between the ends of the two observation windows: only the write in p - 2 sets GAP and makes the capture 512 clocks longer, as the two delays written ahead of START do |

## Builds and runs

Most tests run on a reduced build (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches). The smoke tests, a few register, memory port and capture tests, the tests named shipped_ for the chains, carriers, generators and branches that the reduced build lacks, the throughput tests and the closed-loop targets run on the shipped build (4, 4, 3, 8, 12), which simulates on `TB_THREADS` threads (one unless set). A third build is the reduced one on the ASAP7 macro models.

Some tests of the reduced list pick their chain, carrier or branch from the build size, and these also run on the shipped build, where they reach parts that the reduced build does not have:

| test | what the shipped build adds |
|---|---|
| duc_gain_enable | carrier 1 is disabled between the enabled carriers 0 and 2 |
| obs_select_handover | the switch is handed over to and from chain 3, so both bits of `o_obs_chain_sel` change |
| reset_capture_ports | the capture and the switch select are on chain 3, so the select is 3 when each reset starts |
| adapt_reset_ports | the capture is taken on chain 3, and the LUT writes to chain 0 through the adaptation reset reach branches 3 to 11 |
| basis_capture_edge | the engine adapts chain 3 with twelve branches, and the engine's TAP(1) and TAP(2) written around t2 are read back in DPD_TAP_ACTIVE of chain 3 |
| chain_reset_ports | carriers 2 and 3 of chain 0 must also keep `tready` low through the chain reset (the held beat after it is checked on carriers 0 and 1 only) |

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

The runner starts the tests of a list longest first, by the wall-clock seconds recorded for each name and seed in dv/tb/test_times.txt, so that a long test never starts last and runs alone while the other jobs are idle. A test that the table lacks is started first. The report keeps the order of the list. Mutant runs (`FAIL_FAST` set) keep the list order, because the short tests at its head find most faults and no test starts after a failure. The table is written from the logs of a `make test` run:

```
dv/tb/record_times.sh build/tb
```


## Limits

* The reference model's memories start at zero and the RTL's at random, so every test writes each shadow word it reads and both banks before a table or pulse is used.
* The observation port is idle unless a test sets `obs_on`.
* Tests that need an engine step to be under way wait on the model's sequencer state; the lockstep comparison then checks that the RTL is in the same step.
