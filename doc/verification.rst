Verification
============

The block is verified against one C++ transaction-level reference model, written from this specification without reference to the RTL. The model predicts every output of the top in every clock, bit for bit: each carrier ``tready``, each DAC beat, every APB and AXI response and the interrupt. The model includes the adaptation engine, the statistics and the protection unit, so the lockstep comparison covers the ports with the engine adapting every chain. A floating-point twin of the upconverter, the CFR, the actuator, the conditioner and the fit gives the ideal signals against which the accuracy targets are measured. NumPy writes the OFDM stimulus, measures PAPR, EVM, ACLR, NMSE and spectra, and checks the solver with ``numpy.linalg.lstsq``.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Testbench
     - Device under test and reference
     - Builds
   * - top level
     - ``crb_dfe_top`` in lockstep with the model of the whole block, with carrier sources that jitter and pause, DAC sinks with programmable ``tready``, APB4 and AXI4 managers, a timing generator and a cycle watchdog
     - reduced (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches) and shipped (4, 4, 3, 8, 12)
   * - CFR stage
     - ``crb_cfr_stage`` against the bit-exact stage model, with the output bound checked in every test and the output invariant judged in every test of the clip build
     - stage 0 with 8 generators, stage 2 with 2 generators and the output clip
   * - CFR chain
     - three stages, the last with the output clip, on the two-carrier OFDM stimulus, against the bit-exact model and the floating-point twin
     - shipped size
   * - DPD actuator
     - ``crb_dpd_actuator`` against its bit-exact model, with a bank signature check of its own
     - 12, 3 and 1 branches
   * - output conditioner
     - ``crb_out_cond`` with ``crb_dac_port`` against their models
     - one
   * - correlation accumulator
     - ``crb_corr_accum`` against its bit-exact model and the floating-point fit, the testbench playing the alignment engine
     - shipped size
   * - solver
     - ``crb_solver`` against its bit-exact model and ``numpy.linalg.lstsq``, the testbench holding the problem memory
     - shipped size
   * - RAM wrappers
     - ``crb_ram_1rw`` and ``crb_ram_1r1w`` on the macro models against a reference memory
     - ten shapes, see Memory macros
   * - proofs
     - SymbiYosys on the counter, the actuator's bank ownership, the engine's ownership handshake and the memory port's order, each with a simulation twin
     - small sizes, see Formal proofs

The top-level, CFR stage, DPD actuator, accumulator and solver benches are also built on the ASAP7 macro models (Memory macros).

Every testbench runs with assertions on and from random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) on fixed seeds. An RTL assertion fails the test in which it fires, and so does the cycle watchdog. Each suite ends with one ``N passed, N failed`` line. A failing test that stays in a suite is listed in the known-issues list of the test folder and is reported without failing the run.

Invariants
----------

These are checked in every clock of every test where the unit is present.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Check
   * - sample conservation per chain
     - every DAC port moves one beat of two samples per clock outside reset, each beat equal to the model's, so no sample is dropped or repeated
   * - bank ownership, LUT
     - actuator assertions (no datapath read of the shadow bank, no write to the active bank, one bank per sample), the unit testbench's bank signature check, and every AXI answer to a shadow bank equal to the model's ownership decision
   * - bank ownership, pulse
     - stage assertions (no generator mixes banks, no write to a bank in use) and refusals while locked or draining compared with the model
   * - CFR output above threshold only at counted, dropped peaks
     - every valid output sample of the last stage with ``bypass`` low must stay within the threshold of its beat plus one LSB of magnitude, or lie within 64 samples of the centre of a counted, dropped peak of any stage (CFR chapter, section Output invariant). The invariant itself is judged on every such sample by the clip build of ``cfr-unit``, by ``cfr-target`` and ``cfr-bound``, and at the DAC port by ``tb-smoke:shipped_cfr_clip`` and ``tb-test:cfr_clip_drops``, and not by the other top-level tests. The output bound of the same section stays as a check of the model arithmetic, on every valid sample in ``cfr-unit`` and of every stage in ``cfr-target`` and ``cfr-bound``, taken before the last stage's clip.
   * - Hermitian accumulated matrix
     - accumulator assertion on every diagonal write, and every entry of the problem memory compared with the model and, as the conjugate pair, with the floating-point fit in every accumulator test

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Requirement or case
     - Test
     - Status
   * - register reset values, access rules, pslverr
     - top: reg_reset_values, reg_access, reg_random, reg_irq, apb_corners, apb_window
     - passing
   * - AXI bursts of every type and length, every error response
     - top: axi_bursts, axi_errors, axi_wrap_fixed, axi_bank_edges, axi_stall
     - passing
   * - memory port order between reads and writes, the wait bounds, ready and valid outputs with no path from an input
     - top: axi_arbitration
     - passing
   * - memories as synthesized: row select, read latency, padding and write mask of every grid shape, the macros without a grid, no use of undefined read data
     - ram-unit-macros (every test); cfr-unit-macros, dpd-unit-macros, accum-unit-macros, solver-unit-macros (every test of their suites); tb-test-macros
     - passing
   * - full reset in mid-traffic, accesses in the first clock after it
     - top: reset_midtraffic, reset_sweep; unit: CFR reset_mid_traffic, DPD reset, conditioner reset
     - passing
   * - chain reset of each chain in mid-traffic, other chains untouched, accesses right after it
     - top: chain_reset, chain_reset_plan
     - passing
   * - chain reset keeps the NCO phase relation between chains
     - top: chain_reset_phase
     - passing
   * - each reset alone, in mid-traffic and with an access in the last clock of it or the first clock after it: the chain reset on the memory port, carrier port and interrupt, the adaptation reset on the observation port, LUT ownership, engine registers and steps, and the full reset on the capture regions, observation port, interrupt, engine steps and symbol strobe
     - top: chain_reset_ports, adapt_reset_ports, adapt_reset_steps, reset_capture_ports, reset_engine_steps, reset_strobe_held
     - passing
   * - paths that only the shipped build has: chains 2 and 3, carriers 2 and 3, pulse generators 2 to 7, LUT branches 3 to 11, the engine's round robin over a subset of the chains, every register of the four chain blocks and every LUT branch and pulse stage region of every chain, a disabled carrier between enabled ones, the switch select and the engine on chain 3
     - shipped: shipped_carriers, shipped_cfr_generators, shipped_lut_branches, shipped_adapt_subset, shipped_chain_map, duc_gain_enable, obs_select_handover, reset_capture_ports, adapt_reset_ports, basis_capture_edge, chain_reset_ports
     - passing
   * - upconverter bit-exact at many frequencies and gains
     - top: datapath_single, datapath_multi, datapath_saturate, duc_random, duc_nco_edges, duc_gain_enable, duc_sat_points
     - passing
   * - images 70 dB and NCO spurs 90 dB below the carrier
     - ``make duc-spectrum`` (RTL capture), ``make duc-tables-check`` (coefficients)
     - passing
   * - carrier plan changed mid-symbol, applied at the next strobe with no gap
     - top: plan_midsymbol, duc_random, plan_back_to_back, strobe_first_clock
     - passing
   * - writes to a locked plan refused until the lock clears
     - top: plan_lock, pulse_race; unit: CFR plan_change_mid_symbol
     - passing
   * - carrier FIFO underflow, jitter within the FIFO depth, strobe off the slot grid
     - top: underflow, jitter_no_underflow, strobe_off_grid, fifo_limits, tdd_strobe_edges
     - passing
   * - CFR taps land on their samples at every window position and sample phase
     - unit: CFR isolated_peaks
     - passing
   * - peak clusters that exceed the pulse generators, every drop counted and logged
     - unit: CFR cluster_drops; top: cfr_active
     - passing
   * - CFR settings at their limits: grouping windows of 2 and 16, thresholds at the ends of their range and exactly at a peak's power, stages bypassed alone or together, settings rewritten under traffic
     - top: cfr_window_limits, cfr_thresh_limits, cfr_thresh_exact, cfr_ctrl_toggle
     - passing
   * - last CFR stage within its threshold plus 1 LSB outside counted, dropped peaks, every clipped sample counted: thresholds of 0 and 46341, full scale and saturation before the clip, powers of exactly T^2 and T^2 + 1, bypassed beats, plan markers inside clipped runs and as close as the plan lock allows, flushes, clusters denser than the generators, and one carrier under thresholds of 9500, 9000 and 8500 at the DAC port
     - unit: CFR clip_threshold_edges, clip_full_scale, clip_power_edges, clip_bypass, clip_plan_marker, clip_close_markers, clip_markers_lock_spacing, clip_marker_burst, clip_flush, clip_dense_drops and every other test of the clip build; top: cfr_clip_drops; shipped: shipped_cfr_clip; ``make cfr-target``, ``make cfr-bound``
     - passing (``make test`` of revision ``45365a0``). clip_marker_burst (four markers 20 clocks apart, outside the two-marker limit of the CFR chapter) fails and is listed as a known issue
   * - CRB_CH_CNT_CFR_CLIP of every built stage: reset value, address window, access in the register sweeps and on every chain of the shipped build, a clear in the clock of clipped samples, zero in every stage but the last
     - top: reg_reset_values, reg_access, reg_random, apb_corners, apb_window, clear_race, cfr_stage0, cfr_active, cfr_clip_drops; shipped: shipped_chain_map, shipped_cfr_clip
     - passing
   * - pulse bank swap with no pulse mixing banks, writes refused while locked or draining
     - unit: CFR plan_change_mid_symbol; top: pulse_bank_flip, pulse_race, pulse_swap_consecutive
     - passing
   * - pulse read-back during a sustained cluster, bounded latency
     - unit: CFR shadow_read_in_cluster; top: pulse_readback_busy
     - passing
   * - LUT swap at a marker, no sample sees a mixed bank, branch delays change with the bank
     - unit: DPD random, bank_signature, swap_edges, tap_while_pending; top: lut_swap, swap_race, dpd_tap_sweep, dpd_swap_extremes
     - passing
   * - LUT writes refused while a swap is pending
     - unit: DPD pending_refusal; top: axi_errors, swap_race
     - passing
   * - the last clock of a plan arm and of a swap request that still reaches a strobe
     - top: marker_edges
     - passing
   * - marker latency of the interface chapter, section Latency (314 clocks from strobe to DAC port), taken from one table of the testbench by every test that times a marker against its strobe
     - top: marker_edges, dl_edge_latency, lut_read_at_swap, tdd_strobe_edges, dualband_swap_plan, dualband_markers
     - passing
   * - requests that meet on one register, memory word or protocol state, placed in the clock that the concurrent request tables of the interface and adaptation engine chapters name, with the meeting itself checked in each case
     - top: plan_release_write, swap_done_write, flush_plan_events, flush_strobe_edge, underflow_clear_race, droplog_clear_race, droplog_clear_two_stages, lut_read_swap_edge, pulse_read_flip_edge, lut_own_edge, start_state_edge, obs_select_handover, engine_end_races, setting_selection_edge, engine_swap_done_races, adapt_reset_swap_done_races, chain_reset_swap_done_races, basis_capture_edge, check_threshold_edge, strobe_err_clear_race, capture_own_edge, capture_setting_edge, rho_start_edge, solver_start_edge, solver_damping_start_edge, solver_threshold_start_edge, obs_delay_start_edge
     - passing
   * - TDD ramps of every length, output exactly zero after each down ramp
     - unit: conditioner ramps, ramp_turns, trip; top: tdd_ramp, tdd_ramp_corners, oc_trip_ramp, flush_mid_ramp
     - passing
   * - conditioner settings across their ranges, DAC ``tready`` low
     - unit: conditioner settings, dac_ready; top: out_cond_settings, oc_limits, dac_backpressure
     - passing
   * - two samples per clock per chain over 10^6 clocks with swaps, plan changes and TDD transitions
     - ``make tb-throughput`` (shipped build)
     - passing
   * - crest factor on the two-carrier 256QAM signal
     - ``make cfr-target``
     - missed, see Results
   * - every capture check on its own case (uplink, gap, switch moved, ADC clipping, low power, low peak, gate closed), none on a clean capture
     - top: capture_checks, switch_settling
     - passing
   * - all-zero and uplink-only capture reaching the solver with the checks off
     - top: zero_capture; unit: solver zero_matrix, zero_cross
     - passing
   * - adaptation engine cases and the closed loop
     - see Adaptation engine at the top level
     - see there
   * - power-ratio protection does not trip at the end of a downlink burst
     - top: prot_burst_end, prot_burst_end_long
     - passing
   * - statistics, protection and upconverter saturation counts
     - see Statistics and protection at the top level
     - passing

Cover points
~~~~~~~~~~~~

Each situation below is a ``cover property`` in the module where it is visible, and ``make coverage`` fails when one is never reached. The last column names tests that reached it in the run given under Coverage, or, for a point first reached by a test added after that run, in that test's own run on the coverage build. The 32-bit counters have no cover point, because no simulation reaches 2^32 events. The saturation of ``crb_sat_counter`` at its shipped width is proved by ``make formal-counter``, and that of the sequencer's iteration clock count is not checked.

.. list-table::
   :header-rows: 1
   :widths: 24 16 40 20

   * - Cover point
     - Module
     - Situation
     - Reached by
   * - ``c_plan_armed_mid_symbol``
     - ``crb_duc``
     - a carrier plan armed between strobes waits through a slot that carries no strobe
     - top: prot_burst_end, prot_power, prot_ratio
   * - ``c_plan_taken``
     - ``crb_duc``
     - an armed plan is taken at a strobe
     - top: prot_burst_end, prot_power, prot_ratio
   * - ``c_plan_write_refused``
     - ``crb_regs_chain``
     - a plan register write while the plan is locked
     - top: plan_lock, reg_access
   * - ``c_chain_reset_plan_armed``
     - ``crb_regs_chain``
     - a chain reset with a plan armed
     - top: chain_reset_plan, duc_random
   * - ``c_chain_reset_plan_inflight``
     - ``crb_regs_chain``
     - a chain reset with a plan in flight
     - top: chain_reset_plan, duc_random
   * - ``c_swap_write_refused``
     - ``crb_regs_chain``
     - a swap or branch delay write while a swap is pending
     - top: reg_access, reg_random
   * - ``c_cluster_drop``
     - ``crb_cfr_cancel``
     - a peak arrives with every pulse generator of the stage busy and is dropped
     - unit: CFR, top: stats_ccdf, stats_peaks, stats_resets
   * - ``c_alloc_while_draining``
     - ``crb_cfr_cancel``
     - a peak is given to a generator of the new pulse bank while generators of the old bank still play
     - unit: CFR, top: stats_peaks, smoke_changes, soak_random
   * - ``c_flush_completes_flip``
     - ``crb_cfr_cancel``
     - a chain reset completes a pulse bank flip whose plan marker had passed
     - unit: CFR, top: chain_reset_plan
   * - ``c_write_refused_locked``
     - ``crb_cfr_mem_port``
     - a pulse write arrives while the plan is locked
     - unit: CFR, top: axi_errors, edge_sweep, plan_lock
   * - ``c_write_refused_draining``
     - ``crb_cfr_mem_port``
     - a pulse write arrives outside the lock while the old bank drains
     - unit: CFR
   * - ``c_read_while_draining``
     - ``crb_cfr_mem_port``
     - a pulse read-back while the old bank drains
     - unit: CFR, top: soak_random
   * - ``c_drop_log_full``
     - ``crb_regs_droplog``
     - a dropped peak meets a full 16-entry drop log
     - top: stats_ccdf, stats_peaks, stats_resets
   * - ``c_drops_same_clock``
     - ``crb_regs_droplog``
     - two stages drop a peak in the same clock
     - top: stats_ccdf, stats_peaks, stats_resets
   * - ``c_clear_with_drop``
     - ``crb_regs_droplog``
     - a drop log clear in the clock of a new record
     - top: clear_race
   * - ``c_swap_req_bus_write_landing``
     - ``crb_dpd_actuator``
     - a LUT swap requested in the clock in which an accepted bus write lands
     - unit: DPD bank_signature, DPD bypass
   * - ``c_write_refused_pending``
     - ``crb_dpd_actuator``
     - a LUT bus write while a swap is pending
     - unit: DPD bank_signature, DPD bypass
   * - ``c_swap_req_engine_write``
     - ``crb_dpd_actuator``
     - an engine swap request in the clock of its last LUT write
     - unit: DPD engine_random, DPD engine_write
   * - ``c_swap_after_engine_write``
     - ``crb_dpd_actuator``
     - a swap decided at the symbol marker in the clock in which an engine write lands
     - unit: DPD engine_random
   * - ``c_bus_refused_owned``
     - ``crb_dpd_actuator``
     - a bus access to a LUT bank that the engine owns
     - unit: DPD engine_random, DPD engine_write, top: adapt_reset
   * - ``c_withdraw_at_decision``
     - ``crb_dpd_actuator``
     - a swap withdrawn in the clock in which the marker would decide it
     - unit: DPD engine_random, DPD withdraw_edges
   * - ``c_flush_swap_pending``
     - ``crb_dpd_actuator``
     - a chain reset with a LUT swap pending
     - unit: DPD flush, DPD flush_edges, top: chain_reset_plan
   * - ``c_power_trip``
     - ``crb_protect_chain``
     - a power trip
     - top: prot_power, prot_ratio, stats_resets
   * - ``c_ratio_trip``
     - ``crb_protect_chain``
     - a power-ratio trip
     - top: prot_burst_end, prot_ratio
   * - ``c_ratio_below_floor``
     - ``crb_protect_chain``
     - a ratio decision skipped because the input power is under the floor
     - top: prot_burst_end, prot_ratio, stats_regs
   * - ``c_wrap_write``
     - ``crb_axi_mem``
     - a supported WRAP write burst
     - top: axi_bursts, soak_random
   * - ``c_wrap_read``
     - ``crb_axi_mem``
     - a supported WRAP read burst
     - top: axi_bursts, soak_random
   * - ``c_wrap_turns``
     - ``crb_axi_mem``
     - a WRAP burst turns at its boundary before its last beat
     - top: axi_bursts
   * - ``c_fixed_write``
     - ``crb_axi_mem``
     - a FIXED write burst of more than one beat
     - top: axi_bursts, soak_random
   * - ``c_fixed_read``
     - ``crb_axi_mem``
     - a FIXED read burst of more than one beat
     - top: axi_bursts, soak_random
   * - ``c_longest_write``
     - ``crb_axi_mem``
     - a 256-beat write burst
     - top: prot_burst_end, prot_ratio, stats_ccdf
   * - ``c_longest_read``
     - ``crb_axi_mem``
     - a 256-beat read burst
     - top: axi_bursts, capture_readback, lut_swap
   * - ``c_read_waits_write``
     - ``crb_axi_mem``
     - a read address waits during a write burst
     - top: adapt_reset, axi_bursts, reset_midtraffic
   * - ``c_read_before_next_write``
     - ``crb_axi_mem``
     - after a write burst, a waiting read goes ahead of a waiting write
     - top: axi_bursts, reset_midtraffic
   * - ``c_read_credit_stall``
     - ``crb_axi_mem``
     - read beats held back because the read data buffer is reserved
     - top: axi_bursts
   * - ``c_write_response_held``
     - ``crb_axi_mem``
     - a write response held by ``bready`` low with a read waiting
     - top: axi_bursts
   * - ``c_capture_in_uplink``
     - ``crb_capture``
     - a capture window that includes uplink samples
     - top: capture_checks, zero_capture
   * - ``c_obs_tvalid_gap``
     - ``crb_capture``
     - observation ``tvalid`` low inside the capture window
     - top: capture_checks
   * - ``c_switch_in_window``
     - ``crb_capture``
     - the chain select changes during the wait or the capture window
     - top: capture_checks
   * - ``c_gate_closed_in_window``
     - ``crb_capture``
     - the conditioner gate closes during the capture window
     - top: capture_checks, zero_capture
   * - ``c_clipped_capture``
     - ``crb_capture``
     - a capture ends with clipped observation samples counted
     - top: capture_checks
   * - ``c_settle_saturated``
     - ``crb_capture``
     - the switch settling counter holds at its top value
     - top: prot_burst_end, adapt_reset, axi_bursts
   * - ``c_engine_reset_in_capture``
     - ``crb_capture``
     - the adaptation reset alone during a capture
     - top: adapt_reset
   * - ``c_bus_read_in_engine_reset``
     - ``crb_capture``
     - a capture memory read during the adaptation reset alone
     - top: capture_read_reset
   * - ``c_refine_skipped``
     - ``crb_align``
     - the fine-delay refinement is skipped because the peak lag is below 6 or above 249
     - top: align_lag_edges, zero_capture
   * - ``c_refine_limit``
     - ``crb_align``
     - the refinement quotient is limited to 16 with W positive
     - top: align_refine_limit, align_refine_hollow
   * - ``c_refine_hollow``
     - ``crb_align``
     - W is zero or negative in the refinement
     - top: align_refine_hollow
   * - ``c_reject_uplink``
     - ``crb_adapt_seq``
     - iteration rejected for uplink
     - top: capture_checks
   * - ``c_reject_switch``
     - ``crb_adapt_seq``
     - iteration rejected because the switch moved
     - top: capture_checks
   * - ``c_reject_gap``
     - ``crb_adapt_seq``
     - iteration rejected for an observation gap
     - top: capture_checks
   * - ``c_reject_clip``
     - ``crb_adapt_seq``
     - iteration rejected for ADC clipping
     - top: capture_checks
   * - ``c_reject_low_power``
     - ``crb_adapt_seq``
     - iteration rejected for low power
     - top: capture_checks
   * - ``c_reject_low_peak``
     - ``crb_adapt_seq``
     - iteration rejected for a low peak
     - top: align_frac_sweep, align_gains, align_lag_edges
   * - ``c_reject_gate``
     - ``crb_adapt_seq``
     - iteration rejected because the gate closed
     - top: capture_checks
   * - ``c_reject_align``
     - ``crb_adapt_seq``
     - iteration rejected for alignment quality or a lag at the window edge
     - top: align_lag_edges
   * - ``c_reject_ill``
     - ``crb_adapt_seq``
     - iteration rejected as ill-conditioned or all zero
     - top: zero_capture
   * - ``c_reject_overflow``
     - ``crb_adapt_seq``
     - iteration rejected for LUT saturations above the limit
     - top: lut_overflow
   * - ``c_switch_in_holdoff``
     - ``crb_adapt_seq``
     - the switch moves during the settling holdoff or the lead-in
     - top: switch_holdoff
   * - ``c_lead_in_timeout``
     - ``crb_adapt_seq``
     - the lead-in times out with no downlink
     - top: lead_in_timeout
   * - ``c_zero_set_solved``
     - ``crb_adapt_seq``
     - an all-zero coefficient set reaches the solution check
     - top: zero_capture
   * - ``c_synth_waits_swap``
     - ``crb_adapt_seq``
     - synthesis waits for a swap that software left pending
     - top: synth_waits_swap
   * - ``c_abort_in_synth``
     - ``crb_adapt_seq``
     - an enable clear or chain reset aborts synthesis
     - top: enable_clear
   * - ``c_abort_swap_pending``
     - ``crb_adapt_seq``
     - an abort while the engine swap is pending
     - top: chain_reset_swap, enable_clear
   * - ``c_chain_reset_in_iteration``
     - ``crb_adapt_seq``
     - a chain reset of the chain being adapted
     - top: chain_reset_swap
   * - ``c_reset_in_iteration``
     - ``crb_adapt_engine``
     - the adaptation reset alone in mid-iteration
     - top: adapt_reset, reg_random
   * - ``c_reset_unit_busy``
     - ``crb_adapt_engine``
     - the adaptation reset alone with a unit busy
     - top: adapt_reset

Correlation accumulator and solver
----------------------------------

``crb_corr_accum`` and ``crb_solver`` have testbenches of their own in
dv/unit/accum and dv/unit/solver. Both are Verilator C++ harnesses around a
thin wrapper that flattens the unpacked output arrays, and both compare the
unit with bit-exact models written from the chapters Correlation accumulator
and Regularized solver without reference to the RTL. The models are plain
functions that the top-level model also calls.

.. list-table:: Models
   :header-rows: 1
   :widths: 34 66

   * - Model
     - Contents
   * - ``CorrAccumModel`` (crb_model_accum)
     - peak normalization, block exponents, magnitudes and powers, basis and x
       mantissas, the 324 exact sums, and the clock of every pass request and
       write as a function of the alignment answer latency L_a
   * - ``SolverModel``, ``SolverArith`` (crb_model_solver)
     - the solver format with its rounding and overflow rules, ``conv``,
       ``add``, ``mul``, ``cmulc``, ``sub``, ``scale``, ``less``, the reciprocal
       square root with its seed table, loading, damping, checks, factorization,
       back substitution and the read schedule
   * - ``AdaptFloatModel`` (crb_float_adapt)
     - the same basis, correlation, block scaling and damped Cholesky solution
       in double precision

The accumulator testbench plays the alignment engine. It answers every pass
request L_a clocks later with the 8,192 pairs of the iteration on consecutive
clocks (``first`` on pair 0, ``last`` on pair 8,191) and drives random data
with ``valid`` low in every other clock. The solver testbench holds the
problem memory and answers every read two clocks later, with random data in
every other clock.

Checks
~~~~~~

These are made in every clock of every test, from random initial state and
with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Check
   * - accumulator
     - ``o_pass_req`` exactly in the six request clocks, ``o_busy`` from S + 1
       to D - 1, ``o_done`` only in D = S + 49,720 + 6 L_a, ``o_block_exp``
       held until S + 16 and equal to the model from then on, no request while
       a pass is open, idle outputs low in every reset clock after the first
       and after the reset
   * - solver
     - one read per clock in clocks 1 to 324 at the addresses of the schedule
       and no other read, ``o_busy`` from clock 1 to 4,932, ``o_done`` only in
       clock 4,933, flags and store zero while busy and after a reset, and
       equal to the model, bit for bit, from ``o_done`` to the next start

After every iteration the testbench reads all 324 problem memory entries in
random order with random gaps, and one read in the done clock itself (address
323, the last entry written), and compares the 25 block exponents and every
entry with the model. It then checks that the matrix handed to the solver is
Hermitian: every diagonal entry has a zero imaginary part, every entry of an
unused basis function is zero, and each lower entry R~(b, a), formed as the
conjugate of the stored R~(a, b), and each r~_a equal the floating-point twin
within a bound. The bound is built per sample from the rounding of the
chapter's steps: the integer square root loses less than one unit, every
power step at most one unit, the mantissa rounding half a unit, and a clamp
at the bound one unit more. Summed over the 8,192 products it gives a bound
per entry, and the largest ratio of error to bound seen was 0.56 (make
accum-unit, test x_clamp). The twin check is skipped in the two tests
with samples above ``i_v_peak``, where the clamp makes the bound meaningless.

The solver coefficients are checked against ``numpy.linalg.lstsq`` by
dv/scripts/solver_lstsq.py. It rebuilds the damped matrix from the same
integers in double precision, solves it with lstsq and requires
``||c~ - c|| <= 4 n (3 n + 1) 2^-28 kappa_2(A) ||c||`` with every unused
coefficient exactly zero. A case whose bound is 0.1 ||c|| or more fails,
because the chapter's bound does not hold there.

Tests
~~~~~

.. list-table:: Accumulator (make accum-unit)
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - random
     - uniform I and Q of v and x over the full range, 24 used entries with
       random branch, power and delays (lags -4 to +3), L_a = 3
   * - ofdm
     - four OFDM symbols of 1,200 16QAM subcarriers at 0.9 of full scale, x from
       a memory polynomial of v, a generalized memory polynomial basis of
       powers 0 to 7 on twelve branch shapes
   * - shapes
     - every data delay 0 to 3 with every lag -2 to +2, and the lags -4, -3 and
       +3, each with powers 0 and 7, over two iterations
   * - unused
     - random used mask, and used bits with branch 12 and 15, which count as
       unused
   * - vpeak_small
     - OFDM at a peak of 300 and uniform samples within +-3 (large exponents)
   * - vpeak_full
     - full-scale samples with corners (-32768, -32768) on the first and last
       pair, ``i_v_peak`` at the peak and at 65,535
   * - vpeak_zero
     - v all zero with ``i_v_peak`` = 0
   * - x_clamp
     - v at a peak of 300 with full-scale random x, so that the x mantissas
       clamp and the basis values do not
   * - saturation, saturation_single
     - samples above ``i_v_peak`` (OFDM with a third of its peak, and single
       samples at three bounds), so that the mantissa and power clamps act
   * - latency
     - L_a = 1, 18 (the alignment engine) and 380 (the largest within the
       budget)
   * - back_to_back
     - a second start in the done clock, exponents held until S + 16, reads
       between iterations
   * - reset
     - reset of 1 to 3 clocks during the exponent setup, in mid-pass, in the
       write burst of pass 2 and one clock before done, each followed in the
       next clock by a start and a clean iteration
   * - power_on
     - 64 more power-ups from random initial state, each with two reset clocks
       and 16 idle clocks

.. list-table:: Solver (make solver-unit)
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - random
     - four systems R~ = Phi^H Phi and r~ = Phi^H x from 256 random rows, so
       that R~ is Hermitian positive definite
   * - accum_problem
     - the accumulator model's problem of an OFDM capture
   * - lstsq
     - four well-conditioned systems (one with 12 used entries, one undamped,
       one with lambda 0.05) and the OFDM problem with lambda 1e-2, checked bit
       for bit and with dv/scripts/solver_lstsq.py
   * - near_singular
     - two columns that differ by at most 2 units, epsilon from 0 to 1e-3,
       undamped and damped
   * - rank_deficient
     - a duplicated basis column, undamped with and without epsilon, and damped
   * - zero_matrix
     - an all-zero problem after a good solution, with default, large and
       all-zero settings: no_signal and an all-zero store (design review R8)
   * - zero_cross
     - r~ = 0 with a good matrix, with and without a cross floor: no_cross
   * - extreme
     - entries near 2^44 and at the ends of the 48-bit fields, single-digit
       entries, damping that overflows (lambda 3e38 and the largest word),
       settings with all 27 fraction bits, a negative diagonal
   * - used_mask
     - K = 1, 2, 12, 20, 24 - 4 and 0 used entries, with random values in the
       entries of unused functions
   * - damping
     - lambda from 0 to 100 with and without a damping floor on the OFDM
       problem
   * - settings_copied
     - random ``i_used`` and ``i_cfg`` from the clock after each start
   * - back_to_back
     - starts in the done clock of the previous solution
   * - reset
     - reset of 1 to 3 clocks at clocks 1, 2, 100, 330, 1,500, 4,000, 4,932
       and 4,933 of a solution, each followed in the next clock by a start
   * - power_on
     - 64 more power-ups from random initial state, each with two reset clocks
       and 16 idle clocks

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Figure
     - Requirement
     - Measured
   * - accumulator duration, start to done
     - 52,000 clocks
     - 49,726, 49,828 and 52,000 clocks at L_a = 1, 18 and 380, equal to
       49,720 + 6 L_a (make accum-unit, test latency)
   * - solver duration, start to done
     - 8,000 clocks
     - 4,933 clocks in every solution (make solver-unit)
   * - solver against numpy.linalg.lstsq
     - the bound of Regularized solver, Accuracy
     - error at most 4.2e-4 of the bound over the five systems, and 2.4e-5 of
       it on the OFDM problem at kappa 1.5e3 (make solver-unit, test lstsq)
   * - make solver-unit
     -
     - 14 passed, 0 failed
   * - make accum-unit
     -
     - 14 passed, 0 failed

Faults found
~~~~~~~~~~~~

The testbench found two faults in the accumulator, both fixed in the RTL. Powers of a sample above ``i_v_peak`` wrapped instead of clamping at 65,535 (test saturation_single: ``i_v_peak`` = 9,830, a single sample v = (-9038, 11945) on powers 0 to 7, R~(0, 3) seen as (743411158, -994) against (897473876, 0)), and the problem memory's range assertion fired in the first reset clock from random initial state. The power stage now saturates in the product register, and the RAM wrappers start their checks after the first clock edge.

Not tested
~~~~~~~~~~

A start while the accumulator or the solver is busy, pairs outside a pass
window and problem memory reads while the accumulator is busy are ignored by
the units according to their chapters, but each also fires an assertion of the
unit, so the testbenches do not drive them. The floating-point twin bound of
the accumulator is not applied where samples exceed ``i_v_peak``.

DPD actuator engine port
------------------------

The DPD unit testbench drives the engine port of ``crb_dpd_actuator``
(``i_lut_own``, ``i_lut_wr``, ``i_swap_withdraw``) in addition to the memory
bus, and its model takes the same inputs. The bench's own record of both banks
keeps every write with the clock in which it lands, so a bus read is checked
against the word that was in the bank when the read landed. Every bus access
made while ``i_lut_own`` is high must be refused.

.. list-table:: Engine port tests of the DPD unit testbench (make dpd-unit, 12, 3 and 1 branches)
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - engine_write
     - the engine fills the shadow bank in random entry order with gaps, with
       random data in the branch slots above ``NUM_BRANCHES`` and in the
       ``chain`` field, while half the clocks carry a bus read or write that
       must be refused; the bus then reads the whole bank back after
       ownership is released, and the engine swaps it in with a last write in
       the clock of the request, after which the output is compared with the
       model
   * - own_edges
     - a bus read or write in every clock from three before to three after
       the rise and the fall of ``i_lut_own``, with an engine write of the
       same entry in the rise clock or in the clock before the fall, then a
       read-back of that entry in every branch
   * - withdraw_edges
     - a withdrawal in every clock from two clocks before the swap request to
       four clocks after the decision of the swap beat, with and without
       engine ownership; the swap must complete exactly when the withdrawal
       comes before the request or after the decision clock, and a withdrawn
       swap must not complete at a later ``sym``
   * - engine_random
     - 150,000 clocks of the random test with ownership toggled, engine writes
       in half the owned clocks that have no pending swap, and withdrawals
   * - assertions
     - an engine write without ``i_lut_own`` and one while a swap is pending
       must each fire an assertion of the module (counted with the error limit
       raised)

``make dpd-unit`` gives 57 passed, 0 failed (19 tests on each of the three
builds).

Adaptation engine at the top level
----------------------------------

The top-level model ``DfeModel`` contains a model of the adaptation engine,
``AdaptEngineModel``, written from the adaptation, capture and alignment,
correlation accumulator and solver chapters. It calls the bit-exact models of
the correlation accumulator and the solver that their unit testbenches use. The
sequencer is modeled clock by clock over the states of CRB_ADAPT_STATUS.STATE,
the capture is stored clock by clock, and the alignment, accumulation,
solution and synthesis are computed when the sequencer starts them and take
effect at the done pulse that each chapter gives. The lockstep comparison of
the testbench therefore covers every port of the top with the engine running:
the DAC data (which show each engine-written table from its swap marker),
``o_obs_chain_sel``, ``o_obs_tready``, ``o_irq``, every APB answer of the
engine's register blocks and every AXI answer of the LUT and capture regions.

The observation path is made of testbench models (``crb_model_rf.h``).

.. list-table:: Observation path models
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behavior
   * - PA, polynomial (default)
     - memory polynomial of three taps and powers 0 to 4 of the magnitude, tap 0
       fitted to a Rapp curve (smoothness 2, saturation 0.6 of full scale) with
       an AM/PM of r^2 / (1 + r^2) radians, about 33 dBc ACLR on the two-carrier
       stimulus after CFR
   * - PA, Wiener-Hammerstein (``+pa=wiener``)
     - four-tap input match filter, Saleh AM/AM curve r / (1 + 1.1517 r^2) with
       r the magnitude over 1.18 of full scale, AM/PM of -0.6 r^2 + 0.35 r^3
       radians, an envelope term (0.17 - 0.18j) times the weighted squared r of
       the previous four samples (weights 0.4, 0.3, 0.2, 0.1), three-tap output
       match filter (``WienerPaModel``). The scale 1.18 is its only value set
       from the stimulus, for about 33 dBc ACLR on the same two-carrier stimulus
       after CFR.
   * - observation loop
     - complex gain of 0.60 to 0.72 and a delay of 41.37 to 69.00 samples per
       chain, fractional part by a 32-tap Kaiser-windowed sinc
   * - RF switch
     - follows ``o_obs_chain_sel`` four samples later, then blends the old and
       the new chain with a ringing decay of 200 samples
   * - observation ADC
     - gain, 1.5 LSB of Gaussian noise, rounding, clipping at full scale,
       ``tvalid`` low in a programmed window, a beat not taken held

Test plan
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 44 20

   * - Requirement or case
     - Test
     - Status
   * - testbench models of the PA, the loop, the switch and the ADC
     - ``make model-test``: rf checks
     - passing (model self-test)
   * - engine model closes the loop on the PA model
     - ``make model-test``: adapt loop
     - passing (model self-test)
   * - every capture check on its own case, none on a clean capture
     - top: capture_checks
     - passing
   * - capture-only mode read back through the memory port, SLVERR while the
       engine owns the buffers
     - top: capture_readback (reduced and shipped)
     - passing
   * - capture figures (TX and observation power, observation peak, clip
       count) equal to those of the buffers read back, clip level at full
       scale, mid-range and zero
     - top: capture_figures
     - passing
   * - a capture taken before the switch has settled is visibly wrong, one
       after the holdoff is not
     - top: switch_settling
     - passing
   * - all-zero and uplink-only capture reach the solver with the checks off
     - top: zero_capture
     - passing
   * - basis table written during an iteration takes effect at the next
     - top: basis_midway
     - passing
   * - enable cleared during synthesis and while the swap is pending
     - top: enable_clear
     - passing
   * - memory port access to an engine-owned LUT bank
     - top: lut_owned
     - passing
   * - adaptation reset alone in mid-iteration, APB and AXI accesses right after
     - top: adapt_reset
     - passing
   * - chain reset during a pending engine swap, other chains keep adapting
     - top: chain_reset_swap
     - passing
   * - fine delay within the chapter's accuracy over the whole step range, on
       both chains, with known gains
     - top: align_frac_sweep, align_gains
     - passing
   * - peak lags at, beyond and just inside the edges of the lag window
     - top: align_lag_edges
     - passing
   * - the same delay, edge and gain cases through the polynomial PA, and the
       delay sweep through the Wiener-Hammerstein PA, outside the chapter's
       conditions (see below)
     - top: align_frac_sweep_memory, align_lag_edges_memory,
       align_gains_memory, align_frac_sweep_wiener
     - passing, outside the chapter's conditions
   * - software swap still pending when the engine takes the bank completes
       with the software delays
     - top: swap_pending_enable
     - passing
   * - a stop by enable clear, chain reset or adaptation reset while the
       synthesizer converts coefficients leaves the next table exact
     - top: synth_stop_convert
     - passing
   * - capture-only capture read back in the drain after a chain reset
     - top: drain_readback
     - passing
   * - adaptation reset around the end of a capture-only iteration
     - top: reset_capture_end
     - passing
   * - switch taken over by software in SETTLE and in LEAD_IN rejects at once
     - top: switch_holdoff
     - passing
   * - synthesis waits in SYNTH_WAIT while a software swap is pending
     - top: synth_waits_swap
     - passing
   * - saturated LUT entries above SAT_LIMIT reject the table, a limit above
       them lets it swap
     - top: lut_overflow
     - passing
   * - capture memory accesses refused exactly in the clocks of the
       adaptation reset
     - top: capture_read_reset
     - passing
   * - lead-in time-out at T = LEAD_IN and T = LEAD_IN + 1, the round robin
       over chains without downlink, a time-out written during a wait
     - top: lead_in_timeout
     - passing
   * - lead-in time-out at the reset value of 2^22 clocks, HOLDOFF and
       LEAD_IN at theirs: END in t1 + T, seen at ``o_irq`` HOLDOFF + T + 3
       clocks after the select move, the rejection counted
     - top: lead_in_timeout_reset
     - passing
   * - fine delay refinement with the quotient limited to 16 and with W zero
       or negative, the delay equal to the chapter's arithmetic on the capture
     - top: align_refine_limit, align_refine_hollow
     - passing
   * - START and RELEASE refused in every step that refuses them, settings
       at their limits, the first of several rejection reasons reported, the
       enable mask and the mode changed in each step, every basis entry unused
       or used, solver settings at their limits, chain and full resets at the
       first and last clock of each step, an abort in a check clock
     - top: engine_start_refusals, engine_setting_limits, engine_reject_order,
       engine_enable_steps, engine_mode_switch, engine_fit_limits,
       engine_flush_edges, engine_flush_units, engine_check_abort
     - passing
   * - the coefficient store zero up to the clock before the solver's done
       pulse and holding the solution from the done clock on, also for a
       solution that an abort meets and that completes in DRAIN; LAST_ILL and
       LAST_SAT written in a check clock in which the iteration is aborted
     - top: engine_coef_store, engine_fit_check_abort
     - passing
   * - LAST_* capture figures equal to the buffers read back
     - top: capture_figures
     - passing
   * - 48 dBc ACLR and -38 dB NMSE within five iterations, 150,000 clocks per
       iteration, every chain
     - ``make adapt-target`` (shipped build)
     - see Results
   * - the same on the carrier data of a second seed
     - ``make adapt-target-seed2`` (shipped build)
     - see Results
   * - the same through the Wiener-Hammerstein PA
     - ``make adapt-target-wiener`` (shipped build)
     - see Results
   * - two samples per clock per chain over 10^6 clocks with engine swaps,
       plan changes and TDD transitions
     - ``make tb-throughput``: throughput_adapt (shipped build)
     - passing

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 18 32 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - uncorrected ACLR of the PA model, chains 0 to 3
     - about 33 dBc
     - 32.92, 32.94, 33.01, 32.99 dBc
     - ``adapt-target``
   * - ACLR after five iterations, chains 0 to 3
     - at least 48 dBc
     - 58.08, 58.82, 60.22, 59.10 dBc (51.9 to 53.5 after the first)
     - ``adapt-target``
   * - NMSE after five iterations, chains 0 to 3, after the best delay to
       1/64 sample and complex gain
     - at most -38 dB
     - -48.61, -50.40, -47.48, -57.34 dB
     - ``adapt-target``
   * - the same, after the best whole-sample delay (reported, not judged)
     - none
     - -34.98, -36.56, -38.77, -36.31 dB
     - ``adapt-target``
   * - clocks from capture start to LUT swap (CRB_ADAPT_LAST_CLOCKS, equal to
       the model's count), 20 iterations on four chains
     - at most 150,000
     - 89,427 to 89,755
     - ``adapt-target``
   * - uncorrected ACLR, carrier data of the second seed, chains 0 to 3
     - about 33 dBc
     - 32.79, 32.91, 32.98, 32.78 dBc
     - ``adapt-target-seed2``
   * - ACLR after five iterations, second seed
     - at least 48 dBc
     - 59.61, 59.36, 56.83, 57.64 dBc (50.7 to 53.3 after the first)
     - ``adapt-target-seed2``
   * - NMSE after five iterations, second seed, after the best delay to 1/64
       sample and complex gain
     - at most -38 dB
     - -48.70, -50.47, -47.37, -57.42 dB (after the best whole-sample delay
       -34.98, -36.51, -38.72, -36.30 dB)
     - ``adapt-target-seed2``
   * - clocks from capture start to LUT swap, second seed, 20 iterations
     - at most 150,000
     - 89,427 to 89,755
     - ``adapt-target-seed2``
   * - uncorrected ACLR of the Wiener-Hammerstein PA, chains 0 to 3
     - about 33 dBc
     - 32.97, 32.96, 32.98, 32.94 dBc
     - ``adapt-target-wiener``
   * - ACLR after five iterations, Wiener-Hammerstein PA
     - at least 48 dBc
     - 53.38, 54.49, 54.32, 54.52 dBc (48.9 to 50.7 after the first)
     - ``adapt-target-wiener``
   * - NMSE after five iterations, Wiener-Hammerstein PA, after the best delay
       to 1/64 sample and complex gain
     - at most -38 dB
     - -45.32, -46.12, -44.70, -47.66 dB (after the best whole-sample delay
       -42.66, -46.11, -44.71, -47.66 dB)
     - ``adapt-target-wiener``
   * - clocks from capture start to LUT swap, Wiener-Hammerstein PA, 20
       iterations
     - at most 150,000
     - 89,427 to 89,755
     - ``adapt-target-wiener``
   * - samples per clock per chain over 10^6 clocks while the engine adapts
       every chain, plan changes every 1,000 to 3,000 clocks, TDD period
       15,000 clocks
     - exactly 2
     - exactly 2 on all four chains, 1,000,851 clocks, 10 engine swaps, 4,110,492
       DAC beats bit-exact with the model
     - ``tb-throughput``

The closed-loop run compares every port of the shipped build with the model
for all of its 2,038,893 clocks, so the 20 engine-written tables and the
register figures are bit-exact with the chapters.

The NMSE is taken after the best delay and complex gain. ``adapt_target.py``
searches whole-sample delays as before, then delays within one sample of the
best one in steps of 1/64 sample, each applied to the DPD input with a 32-tap
Kaiser-windowed sinc. The script first recovers a known delay of 65 + 19/64
samples, applied to a recorded input by a phase shift in frequency, and fails
the suite unless it finds it exactly with an error under -60 dB (it gives
-72.1 dB). An earlier revision searched whole samples only. That figure counts
the PA model's own group delay as error: the linear part of the PA model
delays its output by 0.029 sample at DC and 0.031 and 0.037 sample at -50 and
+50 MHz (from its coefficients), and by 0.027 sample at the operating point
(from the uncorrected recordings). The adaptation cannot remove that delay,
because the alignment engine measures the delay of the whole loop, the PA
included. After the best whole-sample delay the error is -35.0 to -38.8 dB,
which the table gives for reference, and the known-issues list names it. The
model's own loop (``make model-test``, adapt loop) uses the same measurement
and gives -31.5 dB before the first swap and -45.9, -46.6 and -47.1 dB after
the following ones.

Two more runs repeat the target with the same basis, thresholds and five
iterations. ``make adapt-target-seed2`` draws the carrier data of both carriers
from the next seed of ``gen_carriers.py`` and runs the testbench on seed 2.
``make adapt-target-wiener`` keeps the first seed and replaces the PA with the
Wiener-Hammerstein model, whose memory lies partly outside the basis: the
envelope term multiplies the current sample by the squared magnitudes of the
previous four, and the match filters place part of the memory before and
part after the curve. Both meet every figure. The Wiener-Hammerstein PA
settles about 5 dB lower in ACLR (53.4 to 54.5 dBc). Its best delay is 65
samples on chains 1 to 3 and 64.98 samples on chain 0, so its NMSE after the
best whole-sample delay stays within 2.7 dB of the judged figure.

The alignment accuracy of the Capture and alignment engines chapter holds for
y[n] = g x[n - d] with 1.5 LSB of observation noise, so a PA with memory and
distortion lies outside its conditions. The variants align_frac_sweep_memory,
align_lag_edges_memory and align_gains_memory run the cases of the alignment
tests through the polynomial PA, and align_frac_sweep_wiener runs the delay
sweep through the Wiener-Hammerstein PA. The chapter states that the group
delay of the PA's linear response is part of the estimate, so each test fits
the PA alone as g x(n - tau), replaying the TX buffer of the capture through a
fresh copy of the PA model and searching tau within one sample in steps of
1/1,024, and judges the delay and the inverse gain against the loop's values
plus tau and times g. The limits, the other conditions (peak lag 6 to 249,
2,000 to 8,000 LSB rms, occupied bandwidth 0.25 to 0.3) and every flag check
are those of the tests without memory. Every variant passes. The fit gives tau
of 0.029 to 0.030 sample and g of 1.034 + 0.025j through the polynomial PA,
and tau of -0.006 sample and g of 0.964 - 0.055j through the
Wiener-Hammerstein PA. The largest delay error inside the other conditions is
0.49/64 sample through the polynomial PA and 0.48/64 sample through the
Wiener-Hammerstein PA, and the largest gain error is 0.0036.

Faults found
~~~~~~~~~~~~

A reading of the engine's RTL against its chapters found the first three
faults below, each shown first on a scratch bench and then fixed with a
top-level test. The mutant table found the fourth, and a new top-level test
found the fifth, which was in the model. A reading of the model against the
chapters found the last two, both in the model. The RTL follows the chapters
in both cases.

* A software swap still pending when ENABLE[c] was set went live with the
  engine's branch delays, because the chain chose the delays by the ownership
  level. The chain now records with each request whose delays the swap takes
  (swap_pending_enable). The model had the same choice and now follows the
  adaptation chapter.
* In capture-only mode the buffers were owned in the drain after an abort,
  against the chapter (drain_readback).
* An adaptation reset applied in the check clock of a capture-only capture set
  the CAPTURED interrupt and the last result of an iteration that the reset
  ended, and a swap done during the reset was not described. Events are now
  ignored while RESET is set, and the concurrent-request table gives both
  cases (reset_capture_end).
* The alignment's read flags were not tied to a read by any check, so a fault
  that set the correlation flag in every clock (mutant M50) went unseen. An
  assertion now requires each flag to come with exactly one buffer read.
* The model decided a capture region beat by the adaptation reset of the
  clock before the beat, so it answered one clock late at both edges of the
  reset. It refused a beat in the clock after the apply clock of the write
  that clears RESET, which the RTL served as the adaptation chapter requires
  (capture_read_reset). The model was corrected, and the test now meets both
  edges with bursts.
* The model filled the coefficient store one clock after the solver's done
  pulse, and it left the store at zero when an abort met a running solution,
  although the solver has no abort and completes in DRAIN. The adaptation
  chapter has the store hold the solution from the clock of the done pulse
  (engine_coef_store).
* The model wrote the figures of a check clock in which the iteration was
  aborted only for the capture and alignment checks. LAST_ILL and LAST_SAT of
  an aborted solution or synthesis check were kept from the iteration before,
  against the Abort section of the adaptation chapter
  (engine_fit_check_abort).

engine_coef_store and engine_fit_check_abort fail on the model without the
last two corrections and pass with them. In the done clock and after the
drain the RTL read the solution where that model read zero, and after the
aborted check clocks it read LAST_ILL 0xC and LAST_SAT 256 where that model
kept zero.

Not run
~~~~~~~

The engine tests run with one seed each (enable_clear and capture_read_reset
with two). Statistics and protection tests are not part of these suites. The
closed loop runs on two carrier data seeds through the polynomial PA and on
the first seed through the Wiener-Hammerstein PA. The second seed through the
Wiener-Hammerstein PA, other carrier plans and other CFR operating points are
not run.

Statistics and protection at the top level
------------------------------------------

The statistics unit, the protection unit and the saturation events of the
upconverter are checked in the top-level testbench against the reference
model, in the same lockstep as every other unit. ``StatsModel`` and
``ProtectModel`` (``dv/model/crb_model_stats.h``) are written from the
Statistics and protection chapter. ``DfeModel`` answers the register blocks
0xC000 and 0xD000 with them, passes the alarm bits of the current clock to the
trip input of the conditioner model and to the bypass of the actuator model,
and shows their interrupts in CRB_IRQ_STATUS. ``DucModel`` reports the gain,
half-band and x3 saturation events of each carrier at the clocks the chapter
gives.

Every APB answer from both blocks is compared in data and error, and the DAC
data and ``o_irq`` are compared in every clock, so a trip or a bypass that
comes a clock early or late fails the test at the port where it shows. Each
test also ends with checks of its own on the values the RTL returned.

Model
~~~~~

A register access is decided with the state of its apply clock, and its write
is applied at the end of that clock together with the hardware updates of the
same edge, in the priorities of the chapter's table of concurrent requests.

.. list-table:: Model rules and the chapter's figures
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Model
   * - window beats
     - counted from the clock after the START's apply clock, only with
       ``valid`` (and ``dl`` under DL_ONLY)
   * - results load and DONE
     - end of clock t_e + 5; BUSY from a + 1 to t_e + 5
   * - START or ABORT and a load
     - decided by BUSY in the apply clock, so a command at t_e + 5 discards
       the window
   * - counters
     - events of clock t added at the end of t + 1; a clear keeps the events
       of the clearing edge; saturation at 0xFFFFFFFF
   * - protection windows
     - B = 2^(WINDOW_LOG2 - 1) clocks, restarted by a flush clock or the apply
       clock of an accepted CRB_PROT_CH_CTRL write
   * - delayed input power
     - beat power of ``i_dpd_in`` 19 clocks earlier, zero when a flush or the
       full reset lies in the 19 clocks before
   * - power decision
     - clock t_e + 5 with the registers of that clock, OUT_POWER and IN_POWER
       loaded for every window that is not cancelled
   * - ratio decision
     - clock t_e + 9 with the enables, R, FLOOR and WINDOW_LOG2 of t_e + 5
   * - alarms
     - a trip at the edge of a clearing write keeps the alarm

Tests
~~~~~

The reduced build (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches)
runs ``dv/tb/tests_stats.txt`` and the shipped build runs
``dv/tb/tests_stats_shipped.txt``. The OFDM traffic is made in the testbench
with the symbol layout of ``gen_carriers.py`` (3,276 subcarriers of 256QAM,
4,096-point symbols, cyclic prefix 352 and 288) without its channel filter,
at a fixed seed per carrier.

.. list-table:: Tests of the statistics and protection units
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it covers
   * - stats_regs
     - reset value of every register of both blocks, pslverr for holes,
       misaligned addresses and chains, stages and carriers beyond the build,
       refused CHAIN, TAP, LENGTH and WINDOW_LOG2 values through whole words
       and single byte lanes, random values and strobes on every register,
       CMD without lane 0
   * - stats_ccdf
     - OFDM with CFR and a nonlinear DPD table active; a window at every tap
       of every chain, thresholds from 0 to 0xFFFFFFFF; DL_ONLY windows under
       a TDD pattern. Checks SAMPLES = 2 x LENGTH, CCDF at threshold 0 equal
       to SAMPLES and at full scale zero, CCDF non-increasing, CCDF(j) > 0
       exactly when PEAK >= THRESH(j), POWER <= SAMPLES x PEAK
   * - stats_window
     - LENGTH 1, LENGTH 0x7FFFFFFF with reads during it, settings written
       during a window, START with ABORT, ABORT while busy; a second START, an
       ABORT and a read of POWER_LO at every clock from t_e - 3 to t_e + 11;
       DONE cleared at every clock around the load (lost only at t_e + 5)
   * - stats_power_carry
     - a tone of constant envelope near full scale on carrier 0 of every
       chain, windows of 1 to 48 beats at the upconverter output. Each
       window's POWER is compared with the model, lies within 0.9 to 1 of
       SAMPLES x PEAK, and at least 40 windows pass 2^32, so that the low
       half of the sum carries out in the last beat of many windows
   * - stats_peaks
     - CFR thresholds under the OFDM peaks; clears and reads at random points,
       then one burst with every counter cleared while the chain is quiet.
       Checks allocated + dropped = detected per stage, equality with
       CRB_CH_CNT_PEAK_DET and PEAK_DROP, drops present (clusters beyond the
       two generators)
   * - stats_duc_sat
     - carrier 0 of chain 0 at full-scale random data with gain 1.5, every
       other carrier clean OFDM; clears at random points, a chain reset in
       traffic. Checks gain, half-band and x3 counts above 100, 10 and 10 on
       the driven carrier and zero on every clean one
   * - prot_power
     - window means read with DPD bypassed (input and output within 10 %);
       a power trip on chain 0 in traffic with a 64-sample ramp, DAC output
       exactly zero, ``o_irq`` set, chain 1 running; with every window
       tripping, an alarm clear at each of the 32 clocks of the window (the
       clear at t_e + 5 is lost, every other lowers the alarm until the next
       window); checks off and alarm cleared, the gate ramps up
   * - prot_ratio
     - a table of gain 1.99 loaded into both banks through the memory port;
       the ratio trip bypasses the actuator (tripped window output above three
       times its input, bypassed windows under two); a clear with the cause
       left trips again; checks off and the predistortion returns; FLOOR at
       1.25 and 0.8 times the mean input of 4,096-sample windows decides
       whether the ratio check trips
   * - prot_ratio_full_scale
     - both carriers of every chain a constant at 225 degrees, clipped by the
       combiner to I = Q = -32768, so every window sum is W x 2^31 and reaches
       2^43 at 4,096 samples. A statistics window at the actuator input and
       output shows POWER = SAMPLES x PEAK. With the actuator bypassed, R of
       4095 and 4096 at every window length from 64 to 4,096 samples, R of 0
       and 0xFFFF, FLOOR and POWER_LIMIT at p - 1 and p. With flat tables of
       gain 0.75 and 0.7, R at floor(4096 x S_out / S_in) and one either
       side, which with gain 0.75 includes the tie 4096 x S_out = 2304 x
       S_in. Each alarm must rise exactly when the chapter's inequality
       holds, at t_e + 6 or t_e + 10
   * - prot_burst_end
     - design review S2. Bursts of 170 slots in a period of 257 slots (771
       clocks, 3 more than a multiple of 256), so successive burst ends step
       through every clock of the window. Tables with a memory branch
       (delay 3, lag 2) and a lead branch (lag -2). 32 alignments with
       64-sample windows and 128 with 256-sample windows, FLOOR 2^24: no trip.
       The same 32 alignments with FLOOR 0 must trip at least once, which
       shows that the sweep reaches the case. The alignments are counted from
       the clock at which the last sample of each burst is taken
   * - prot_burst_end_long
     - the stimulus and tables of prot_burst_end with 512-, 1,024-, 2,048-
       and 4,096-sample windows, FLOOR 2^24, one length per chain at a time.
       Every one of the 256 to 2,048 alignments is met, at least one window of
       each length has its mean input above the floor, and no window trips
   * - stats_resets
     - a chain reset of every chain in the middle of a window on it, with the
       power alarm of the last chain set (kept through the chain resets);
       chain resets of 5 to 19 clocks with the powers of the first window
       after each read; a full reset in the middle of a window, a read that
       starts in the first clock after it and reads of every register
   * - stats_load_reads
     - every result register, STATUS and IRQ_STATUS read at t_e + 4, + 5 and + 6 of windows of LENGTH 1 and 2 on two constant streams, each changing across the load
   * - stats_ccdf_thresholds
     - thresholds at 0, 1, full scale, exactly at and one either side of a constant power, repeated, unsorted and all equal at every tap, and a tone's own sample powers as thresholds, so that samples land exactly on a threshold
   * - stats_settings_midwindow
     - CHAIN, TAP, DL_ONLY, LENGTH and the thresholds rewritten during a window, CMD without lane 0 and of zero, a DL_ONLY window waiting while the downlink is off
   * - stats_tap_switch
     - every switch from one chain and tap to another during a window
   * - stats_short_restart
     - LENGTH 1 and 2 held in chain reset, START or ABORT from t_e - 3 to t_e + 7
   * - stats_sat_clear_race, stats_peak_clear_race
     - every upconverter saturation counter and the DET, ALLOC and DROP counters of every stage cleared at consecutive phases against their events
   * - stats_irq_edges
     - CRB_STATS_IRQ_ENABLE set and cleared from t_e + 3 to t_e + 8 around the load of DONE, ``o_irq`` checked in every clock and CRB_IRQ_STATUS read at t_e + 4 to t_e + 7 and after each write, W1C and enable writes without lane 0 or with 0 that change nothing
   * - stats_counter_edges
     - an isolated saturation event read and cleared from 5 clocks before to 3 clocks after its clock, x3 counters cleared with two events at the clearing edge, every saturation counter read against its events since its own clear
   * - prot_limit_edges
     - POWER_LIMIT and FLOOR at 0 and 0xFFFFFFFF, R of 0 and 0xFFFF, silence, a zero-gain table, a trip at R 0xFFFF, the ratio alarm bypassing the actuator
   * - prot_write_timing
     - POWER_LIMIT, R and FLOOR written from t_e + 2 to t_e + 10, CTRL writes that are refused, go to the other chain or an RO register (no restart) or have no byte lanes or the same value (restart)
   * - prot_alarm_races
     - both alarms cleared at every window phase, single bits from t_e + 4 to t_e + 10, IRQ_ENABLE walked bit by bit with o_irq and CRB_IRQ_STATUS
   * - prot_flush_dl
     - chain reset first seen from t_e + 3 to t_e + 12, POWER_LIMIT 0 through a chain reset, a trip with the downlink off keeping the gate closed until the clear
   * - prot_first_window
     - the first window after a full reset, OUT_POWER read from t_e + 4 to t_e + 7
   * - stats_smoke
     - shipped build: a window at one tap of every chain, a power trip on
       chain 3 and its clear, counters read
   * - prot_ratio (restart sweep)
     - with both checks enabled and both causes present, a CRB_PROT_CH_CTRL
       write at t_e + 3 to t_e + 12: the power alarm is set only for a write
       at t_e + 6 or later and the ratio alarm only at t_e + 10 or later

The chain-reset access of stats_resets cannot start in the clock in which the
flush ends, because that clock is the ready clock of the clearing write. The
access starts one clock later, with its apply clock five clocks after the
apply clock of the release, and the test checks that placement.

Results
~~~~~~~

Both suites passed in the ``.ci/run`` of revision ``45365a0``.

.. list-table:: Results
   :header-rows: 1
   :widths: 34 24 42

   * - Suite
     - Result
     - Make target
   * - statistics and protection, reduced build (35 runs)
     - 35 passed, 0 failed
     - ``make stats-test``
   * - statistics and protection smoke, shipped build
     - 1 passed, 0 failed
     - ``make stats-smoke``
   * - model self-test
     - 51 passed, 0 failed
     - ``make model-test``

The tests found no disagreement between the RTL and the chapter. In ``make
stats-test`` prot_burst_end counted 0 trips at 32 and 128 alignments with
FLOOR 2^24 and 5 trips at 32 alignments with FLOOR 0.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs. Each was placed in a copy of the model in a
scratch tree, never in the product, and the reduced list was run against the
unchanged RTL. A bug counts as caught when at least one test fails. All 22
were caught. The last seven were run against the test list of revision
``a244f14`` and not again after the clear-race test's event recording was
rewritten.

.. list-table:: Deliberate test bugs in the model
   :header-rows: 1
   :widths: 60 40

   * - Bug
     - Caught by
   * - results loaded at t_e + 4
     - stats_window
   * - CCDF compares with > instead of >=
     - stats_resets
   * - a START at t_e + 5 keeps the load
     - stats_window
   * - a counter clear drops the events of the clearing edge
     - stats_duc_sat
   * - power decision at t_e + 6
     - prot_power, prot_ratio, stats_resets
   * - a flush does not zero the delayed input power
     - stats_resets
   * - floor compared with FLOOR x W / 2
     - prot_ratio
   * - a clearing write wins over a trip at its edge
     - prot_power
   * - a DONE clear wins over a load at its edge
     - stats_window
   * - window of W clocks instead of W / 2
     - prot_power, prot_ratio, prot_burst_end, stats_resets
   * - a flush is no restart clock
     - stats_resets
   * - allocated count equal to the detected count
     - stats_peaks
   * - gain saturation event at slot + 6
     - stats_duc_sat
   * - half-band saturation event at slot + 12
     - stats_duc_sat
   * - x3 saturation counted on pairs without valid
     - stats_duc_sat
   * - CRB_STATS_IRQ_ENABLE reaches the interrupt a clock late
     - stats_irq_edges
   * - W1C of DONE acts a clock late
     - stats_window, stats_load_reads, stats_short_restart, stats_irq_edges
   * - START and ABORT act a clock late
     - 14 runs of the statistics list, among them stats_window, stats_load_reads, stats_tap_switch, stats_short_restart and stats_irq_edges
   * - a counter clear acts a clock late and keeps the events of that clock only
     - stats_duc_sat, both clear races, stats_counter_edges, duc_gain_enable, duc_sat_points
   * - a counter clear keeps at most one event of the clearing edge
     - stats_sat_clear_race, stats_counter_edges, duc_sat_points
   * - a counter clear also clears the same counter of the other chain
     - stats_peaks, stats_counter_edges, duc_gain_enable, duc_sat_points
   * - a counter read returns the value of the clock before the apply clock
     - stats_peaks, stats_duc_sat, stats_resets, both clear races, stats_counter_edges, duc_gain_enable, duc_sat_points

The last seven bugs stand for a register stage between the register command
and the counters or the interrupt that changes the timing at the ports. They
were run on the statistics list without prot_burst_end, prot_burst_end_long
and prot_ratio_full_scale, together with duc_gain_enable and duc_sat_points of
the reduced top-level list. Before stats_irq_edges, no test caught the
interrupt enable taken a clock late, because no test changed
CRB_STATS_IRQ_ENABLE while DONE was set.

Not covered
~~~~~~~~~~~

* No simulation reaches 0xFFFFFFFF in a statistics counter. The rule rests on
  the counter proof of ``make formal-counter``, which covers
  ``crb_sat_counter`` alone, so logic added between the register command and
  the counters is outside it.
* The statistics chapter gives no snapshot or freeze of the counters. Every
  counter is read in its own transfer, so the DET, ALLOC and DROP counters of
  a stage agree with each other only while no peaks arrive.
* APB apply clocks are at least five clocks apart, so a write to CTRL,
  LENGTH or a threshold that reached the unit up to four clocks late would
  still be copied by the next START, and no test can tell it apart.
* A window of LENGTH 0x7FFFFFFF is started, read and restarted, but never
  completes.
* The burst-end sweeps meet every alignment at every window length on one
  seed. The FLOOR 0 sweep that shows a trip runs with 64-sample windows only,
  so the longer windows show no trip without showing how near a burst end
  comes to one.
* Window sums reach the 2^43 limit only with the constant stream of
  prot_ratio_full_scale, so near that limit the ratio product sees three
  operand pairs only.
* The OFDM carriers are made in the testbench. ``gen_ofdm.py`` and
  ``gen_carriers.py`` are not run by the suite.

Concurrent dual-band DPD at the top level
-----------------------------------------

The dual-band tests run on the dual-band test plan: one 100 MHz 256QAM
carrier placed at -184.32 MHz (band A) and one at +184.32 MHz (band B) by
their NCO words. Their carrier data are a periodic stream of two
OFDM symbols per carrier, 8,768 samples at 18 dB below full scale, written by
``gen_dualband.py`` into ``dv/tests/cases/dualband_carriers.hex``. The DAC
output of every chain therefore repeats every 26,304 clocks, and one period
can be transformed without a window. Every DAC beat is compared with the
reference model in lockstep, and each test adds checks whose expected values
it works out without the model.

.. list-table:: Dual-band tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - dualband_tables
     - two-band tables on every chain (a compression of each band on its own
       magnitude, band A at a gain of 0.5 + 0.1c on chain c, and a cross term on the
       joint magnitude), swapped into both banks. One period of the actuator
       input is taken at the DAC with the predistorter bypassed and the same
       period again through the tables. The power of each band at the DAC
       must lie within 0.1 dB of a floating-point twin that splits the bands
       with an ideal filter, with an NMSE against the twin of at most -40 dB
       per band.
   * - dualband_sources
     - every SOURCE and INDEX value on every branch of every chain over twelve
       swaps, with table words that change with the entry, at drive levels up
       to +9.5 dB over the test plan, a constant of -32768 in both parts
       (joint power exactly 2^30) and a carrier pair at -fs/4 and +fs/4 near
       0.9 of full scale. The joint power must reach 2^30 and pass it on every
       chain. CRB_CH_DPD_TAP of every branch and CRB_ADAPT_TAP read back every
       value, refuse SOURCE 3 with ``o_pslverr`` and no change (also in byte
       lane 1 alone), accept SOURCE 3 outside the written lanes, and drop
       reserved bits, and CRB_CH_DPD_TAP_ACTIVE shows the fields after each
       swap.
   * - dualband_swap_plan
     - six software swaps between one-band and two-band tables, each with a
       plan change between a one-band plan (-50.01 and +50.01 MHz) and the
       dual-band plan armed for the same strobe, and engine-owned single
       iterations on chain 0 with band sources in CRB_ADAPT_TAP, whose swap
       is paired with a plan change where its strobe is still ahead.
       CRB_CH_DPD_TAP_ACTIVE must show the engine's fields after its swap.
       Each half of every DAC output, outside the guard bands, must keep at
       least -26 dBFS in every block of 2,048 samples.
   * - dualband_markers
     - a constant input and seven swaps to tables on u, u_A, u_B and every
       index, with the conditioner's integer delay D at 0 to 3: the last old
       and the first new DAC sample are sample D and D + 1 counted from
       sample[0] of the beat in clock u + 314, u being the strobe. Downlink
       edges on the slot grid with ramp codes 0, 2, 5 and 10 under a two-band
       table: every gated sample from clock u + 312 on follows the gate
       formula. The expected words come from the split of a constant, whose
       Hilbert sums are zero.
   * - dualband_split_response
     - eleven tone pairs on the bins of a 4,096-point transform from 34.38 to
       334.26 MHz, one tone in each half, through a table that passes u_B only
       (even chains) or u_A only (odd chains). The passed tone must stay
       within 0.5 dB of its input level and the other at least 60 dB under it.
   * - throughput_dualband
     - 10^6 clocks on the shipped build with swaps that alternate between
       one-band and two-band branch sets every few thousand clocks, plans that
       alternate between the dual-band plan with its carriers moved and a
       one-band plan, new pulses, CFR on and the downlink toggling: every
       chain moves exactly one beat of two samples in every clock.
   * - shipped_dualband_fields
     - chain 3 of the shipped build with every combination of source and
       index on a branch of its own, turned over four swaps, and the register
       fields of branches 3 to 11 in CRB_CH_DPD_TAP of chain 3 and in
       CRB_ADAPT_TAP.

.. list-table:: Dual-band results, seed 1
   :header-rows: 1
   :widths: 26 18 56

   * - Test
     - Target
     - Result
   * - dualband_tables
     - ``make tb-test``
     - passed in 46 s; band A 6.2 and 4.6 dB under its input on the two
       chains, band B within 0.4 dB of its input, DAC and twin equal to
       0.01 dB, NMSE -72.9 to -80.4 dB
   * - dualband_sources
     - ``make tb-test``
     - passed in 24 s; joint power of 2^30 in about 17,000 samples and above
       it in about 18,000 per chain, the largest 2.93 x 2^30
   * - dualband_swap_plan
     - ``make tb-test``
     - passed in 63 s; two engine swaps, one in each direction, both with the
       plan at the same strobe; lowest half power -20.9 dBFS
   * - dualband_markers
     - ``make tb-test``
     - passed in 25 s in the ``.ci/run`` of revision ``45365a0``; 14 swaps
       and 16 downlink edges at L = 314
   * - dualband_split_response
     - ``make tb-test``
     - passed in 12 s; the other half at most -71.2 dB, passing u_A and
       passing u_B
   * - throughput_dualband
     - ``make tb-throughput``
     - passed in 154 s; 1,003,084 clocks, 84 swaps in each direction
   * - shipped_dualband_fields
     - ``make tb-smoke``
     - passed in 4 s

These runs used the lines of the three test lists alone, with the runner of
each target, and not the whole suites. Seed 2 of the five reduced tests also
passed.

Limits
~~~~~~

* The twin of dualband_tables splits the bands with an ideal filter, so it
  holds the splitter's own response to within its ripple and leakage. The
  response itself is measured on tones only, by dualband_split_response.
* The joint power of dualband_sources is counted by a splitter model of the
  test's own on the model's CFR output. The RTL's agreement shows at the DAC
  only.
* The engine part of dualband_swap_plan times the plan arm from the model's
  SWAP_PENDING. An engine swap that takes a marker already past the
  upconverter changes no plan, and the test gives up after six iterations
  without a pairing in each direction. The engine's fit uses v and \|v\|, so
  its two-band tables are not fits of the bands.
* The half-power floor of dualband_swap_plan detects a band that falls to
  the splitter's leakage, not smaller level errors. Those show in the
  lockstep comparison.
* The markers are checked on a constant input with fractional delay 0.
* One stimulus seed and one back-off are used.

Formal proofs
-------------

Three proofs cover the shared state that random simulation reaches least
often: the ownership of the DPD LUT banks, the engine's ownership handshake,
and the order and fairness of the AXI memory port. A fourth shows that the
band splitter's halves always add up to its delayed input. The fifth, the counter
proof of ``make formal-counter``, is given in the Statistics and protection
chapter, section Counter proof. Each proof instantiates
the unmodified RTL at a small size inside a property module in
``dv/formal/<name>/``. The RTL is read with ``SYNTHESIS`` defined, so its own
concurrent assertions are left to simulation. Every formal property is one
expression over registered history, and each has a concurrent twin in the
same file that a Verilator testbench runs from random initial state with
assertions on. The runner also applies deliberate test bugs, one line each,
to a copy of the RTL and requires the proof to fail on every one of them.
These bugs are never part of the design.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 16 22 18 44

   * - Make target
     - Design and size
     - Mode
     - Properties
   * - ``formal-dpd-bank``
     - ``crb_dpd_actuator`` with 1 and 2 branches
     - k-induction, depth 12
     - The bank flips exactly two clocks after a pending swap meets a
       ``sym`` beat in the decision stage, and never otherwise. Done and flip
       share their clock, and the branch delays change only then. Every
       branch and every table read use one bank. Pending follows a reference
       of accepted requests, withdrawals and done pulses, and a done pulse
       closes exactly one accepted request. The active bank is never written.
       Every write comes from an engine write or a bus write accepted with no
       swap pending and no engine ownership, and every accepted write lands in
       both copies of the shadow bank. A bank written in one clock does not
       flip in the next.
   * - ``formal-adapt-own``
     - ``crb_adapt_seq`` and two ``crb_adapt_own`` at 2 chains, 1 branch,
       and ``crb_lut_synth`` alone
     - abc pdr (unbounded)
     - LUT writes and swap requests for a chain occur only while it is owned,
       and writes only with no swap pending. Ownership holds in the clock after
       a write. When ownership is low, no engine request is outstanding or
       pending. A request and a withdrawal never share a clock, and a
       withdrawal is sent exactly when a release or a chain reset meets an
       outstanding request. No write follows a clock with the hold low or the
       chain in reset. Ownership is low within two clocks after the hold falls
       and high two clocks after it rises.
   * - ``formal-axi-mem``
     - ``crb_axi_mem`` at 2 chains, 1 stage, 2 branches, bursts of up to 4
       beats
     - abc pdr (unbounded), read order bounded at depth 24
     - Bursts are served one at a time. Write data is ready only inside a
       write burst. One write response follows the last beat. Read beats come
       only inside a read burst, and ``rlast`` marks the last. A read valid in
       the clock after a write response handshake is taken next. While a read
       waits, at most one write burst is served, and while a write waits, at
       most one read burst. Bounded: read data returns in request order with
       none lost or repeated, and is zero on an error beat.
   * - ``formal-band-split``
     - ``crb_band_split`` with 2 lanes and with 1 lane
     - k-induction (closes at 6 clocks; base case to depth 22 and 32)
     - In every clock after the first, for every lane and part, o_band_a +
       o_band_b equals o_sample, summed in 18 bits so that no wrap can hide
       a difference. A cover shows a u_B part above 50,000.

.. list-table:: Results
   :header-rows: 1
   :widths: 22 18 20 40

   * - Make target
     - Result
     - Deliberate test bugs failed
     - Simulation twin
   * - ``formal-dpd-bank``
     - 7 passed, 0 failed
     - 3 of 3
     - 40,000 clocks, 1,383 flips, 52 withdrawals in the select stage
   * - ``formal-adapt-own``
     - 9 passed, 0 failed
     - 4 of 4
     - 200,000 clocks, 967 engine swaps, 121 withdrawals
   * - ``formal-axi-mem``
     - 7 passed, 0 failed
     - 3 of 3
     - 40,000 clocks, 1,552 reads served after a write burst
   * - ``formal-band-split``
     - 6 passed, 0 failed
     - 2 of 2
     - 40,000 clocks, 33,608 valid beats, 152 flushes, largest u_B part 53,024

The three targets take about 35 s, 40 s and 75 s on two cores. The twin of
the ownership proof first found the engine's branch delays loaded in the
clock after the release began (a synthesizer start decided in the last held
clock). The load now takes effect only while the chain is held.

Environment
~~~~~~~~~~~

The actuator proof assumes that the engine writes only while it owns the bank
and no swap is pending. The ownership proof shows this from the engine side,
against a model of the actuator's swap rules with a free ``sym`` marker and
software requests only while the bank is not owned. The units of the
iteration (capture, alignment, accumulation, solver) and the saturation count
are free inputs. The synthesizer is replaced by its contract: busy from a
start in idle until a done or an abort, writes only after a busy clock without
abort, and the chain of its start on every write. The ``synth_prove`` task
proves that contract on ``crb_lut_synth``, except that a done pulse comes only
as busy ends. abc pdr does not close that direction, so it is checked by the
simulation twin alone. The AXI proof models every unit as a responder that
answers exactly four clocks after its request, without read errors, and
keeps the manager to the AXI4 valid rules and to bursts of up to four beats.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Table contents and the datapath. The RAM arrays and the arithmetic fall
  outside the cone of the properties and are removed.
* The shipped sizes (12 branches, 4 chains, bursts of 256 beats).
* Unit errors on AXI reads and their order, and write responses other than
  OKAY from the units.
* Arrival order between an AR and an AW outside rule 1 of the order and
  timing rules, and a waiting time in clocks. The fairness bound is stated in
  bursts, because a burst lasts as long as the manager paces it.
* Read order beyond 24 clocks, which covers the first read bursts of a run.
* The done direction of the synthesizer contract, as above.

Synthesis and pre-placement timing
----------------------------------

The shipped design (four chains, four carriers, three CFR stages, eight pulse generators, twelve DPD branches, the adaptation engine with 64 lanes and 24 basis functions, statistics and protection) is synthesized to ASAP7 by ``make synth``. The top is elaborated once, identical instances are merged, and each of the 67 units is synthesized exactly once with the units below it as black boxes. The method is described in the synthesis folder's README.

Every unit below the top is timed with the netlists of all units below it linked in. The top is timed module by module: a flat timing of the assembled netlist did not fit the shared 23 GB machine (OpenROAD had reached 11.8 GB during ``repair_design`` and OpenSTA alone 10.5 GB before reading the constraints, and both runs were stopped). Instead, each child of the top is timed on its own and the top is timed against port models of its children. This is sound because the cross-unit paths at the top start at registered unit outputs (at most 499.6 ps including the glue at WC, against the 813.8 ps input budget) and the block inputs reach the units without logic. The exceptions are listed below.

Two children of the top have outputs that an input reaches without a register: ``o_obs_chain_sel`` of the adaptation engine, which shows either the sequencer's chain or CRB_OBS_CTRL.CHAIN_SEL, and ``o_car_tready`` of each chain, which a flush drops in the same clock. The arrival of such an output follows the unit's inputs, so the unit-to-unit budget is checked with the latest output that a register launches in each child. In the port models these outputs start at flip-flops of their own, the top's timing lists every endpoint that they reach, and ``make synth`` fails if any of them reaches anything but a block output. In ``make synth`` of revision ``0df9920`` all 18 of them (two of the engine, four of each chain) go to block outputs only. The registered outputs leave the engine by 305.1 ps and a chain by 296.3 ps at WC, and the latest registered output of any child (405.1 ps, the AXI memory port) reaches the unit inputs with the glue at 499.6 ps, against the 813.8 ps budget.

Results
~~~~~~~

The current RTL (unchanged since revision ``9949c8d``, with the hold buffers, the statistics registers and the units of the split) passes ``make synth`` from an empty build folder on revision ``0df9920``, as given under Hold at the memory macros below. The run took 66 min of wall time with the target's two jobs, the first 21 min beside the last mutant proofs of a ``.ci/run``. Synthesis took 57.8 min and timing 58.3 min in total, and the largest timing run (a chain) used 7.9 GB. The run before it was made at the clock of 368.64 MHz (2712.67 ps in both constraint files) on revision ``4fb80ae`` in a new build folder, so every unit was synthesized and timed again. It covers the output clip of the last CFR stage (``crb_cfr_clip``, two per last stage, with its own ``crb_cfr_rsqrt``) and the clip counter of the chain registers. The table gives its timed units. The design has 7,351,858 standard cells and 337 macros over 58 units. Every unit meets setup at both corners, the worst being ``crb_stats`` at +461.6 ps at WC. Hold fails exactly where it failed at 2.713 ns: the flip-flop to macro pins of the CFR stages by at most 2.3 ps at BC, the 64 delay-line data pins of each cancellation unit timed alone by 30.0 ps, and the feedthrough outputs of the engine and the chain (Hold at the memory macros). All three stage variants have +1200.2 ps of setup at WC.

==============================  =========  ========  ========  =======  ========  =======
unit, 2712.67 ps, ``4fb80ae``   instances  cells     WC setup  WC hold  BC setup  BC hold
==============================  =========  ========  ========  =======  ========  =======
crb_dfe_top (glue)              1          408       1833.0    4.0      1868.2    10.8
crb_tx_chain                    4          289       561.7     2.6      1060.4    -2.3
crb_duc                         4          3,356     984.4     21.7     1060.4    21.2
crb_cfr_stage (3 variants)      4 each     998 [1]   1200.2    2.6      1601.5    -2.3
crb_cfr_cancel (3 variants)     4 each     7,561     1107.6    -30.0    1519.2    -30.0
crb_band_split                  4          3,371     1527.9    21.2     1741.1    21.1
crb_dpd_actuator                4          7,988     1076.6    2.6      1634.6    12.1
crb_out_cond                    4          20,840    561.7     21.2     1259.1    21.1
crb_dac_port                    4          304       1738.4    2.6      1821.0    12.1
crb_regs                        1          1,404     1195.0    2.6      1552.3    12.1
crb_axi_mem                     1          3,218     1493.8    23.3     1706.3    22.2
crb_timing                      1          31        1794.1    23.4     1850.9    21.8
crb_adapt_engine                1          4,582     664.9     2.6      1067.2    1.1
crb_capture                     1          18,401    1209.4    2.6      1697.9    7.5
crb_align                       1          93,468    1039.9    2.6      1745.1    12.1
crb_corr_accum                  1          77,106    1193.8    2.6      1659.2    1.1
crb_solver                      1          63,672    1404.8    2.6      1685.0    12.1
crb_lut_synth                   1          42,128    796.9     21.2     1381.8    21.1
crb_adapt_seq                   1          3,837     757.6     33.0     935.6     26.1
crb_regs_adapt                  1          5,801     664.9     31.0     1305.2    25.3
crb_stats                       1          20,960    461.6     22.3     1212.8    21.6
crb_protect                     1          2,259     1072.2    2.6      1502.2    12.1
==============================  =========  ========  ========  =======  ========  =======

[1] 998 cells in each stage without the clip and 1,946 in the last stage, whose clips are counted as units below it.

The rest of this section describes the earlier runs at 2.713 ns, whose figures the run above replaces.

Slack in ps at the slow (WC) and fast (BC) corners, 2.713 ns clock, after ``repair_design`` and before placement, measured by ``make synth``. Cells are the standard cells of the unit itself, without the units it instantiates. The full run was made on revision ``f7adb87`` with its 51 units. ``crb_cfr_cancel`` was then made a unit, so that the delay line of a CFR stage can be laid out, and ``make synth`` was run again. That run synthesized only the three cancellation units and the three stages, timed them and the chain again, and took the other figures over from the full run. ``make synth`` was run a third time on revision ``16c8aa7``, after the solver split, the lead-in time-out and the reset of the sequencer's iteration copies and of the AXI read beat. It synthesized again the units whose elaborated text changed (the sequencer, the adaptation registers, the solver and three of its arithmetic units, the AXI memory port, the engine, the chain, the CFR stages and the peak detector) and took the rest over. The table gives the summary of this third run: 6,856,099 standard cells and 337 macros over 54 units, worst setup +409.6 ps at WC, and the hold failures below unchanged. The engine's worst setup path now ends in the adaptation registers (+659.4 ps). Two units changed after that run. The CFR stage now drives its output stream from one process, which yosys proves equivalent to the synthesized text (``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on each of the three elaborated stages), and the alignment unit now ignores a pass request that arrives with a start request. ``make synth`` of the released revision was run for those four units with every unit below them (``make -C syn`` with the stage and alignment ``timing.rpt`` targets). The stages map to 995 cells each against 991 with the same slack, and the alignment unit to 93,128 cells against 93,513 with +1024.5 ps of setup at WC against +1009.9 ps, so the design has 6,855,762 standard cells. The table gives these figures. The engine, the chain and the top above them were not timed again. Every other unit keeps its name, which is derived from its elaborated text, and so is the unit of the third run. The RTL was then changed for style only in the upconverter, the register blocks, the memory port, the alignment and capture units, the solver, the actuator, the conditioner, the statistics unit and the CFR cancellation unit. ``make equiv`` proves each unit whose elaborated text changed equivalent to the unit of revision ``ea60c42`` that these figures describe (results under Equivalence below), so the figures stand for the released RTL.

==============================  =========  ========  ========  =======  ========  =======
unit                            instances  cells     WC setup  WC hold  BC setup  BC hold
==============================  =========  ========  ========  =======  ========  =======
crb_dfe_top (glue)              1          408       1833.3    4.0      1868.4    10.8
crb_tx_chain                    4          181       409.6     2.6      1063.0    -2.3
crb_duc                         4          3,255     1039.5    21.7     1063.0    21.2
crb_cfr_stage (3 variants)      4 each     995       1158.6    2.6      1575.8    -2.3
crb_cfr_cancel (3 variants)     4 each     7,561     1107.9    -30.0    1519.4    -30.0
crb_dpd_actuator                4          5,053     1043.7    2.6      1679.3    12.1
crb_out_cond                    4          20,780    409.6     21.2     1185.8    21.1
crb_dac_port                    4          304       1738.6    2.6      1821.2    12.1
crb_regs                        1          1,404     1235.9    2.6      1580.4    12.1
crb_axi_mem                     1          3,215     1494.1    23.3     1706.5    22.2
crb_timing                      1          31        1794.4    23.4     1851.2    21.8
crb_adapt_engine                1          4,613     659.4     2.6      1067.3    1.1
crb_capture                     1          18,568    1259.7    2.6      1698.1    7.5
crb_align                       1          93,128    1024.5    2.6      1725.5    12.1
crb_corr_accum                  1          77,011    1140.3    2.6      1659.5    1.1
crb_solver                      1          63,796    1409.5    2.6      1686.8    12.1
crb_lut_synth                   1          42,128    797.2     21.2     1382.0    21.1
crb_adapt_seq                   1          3,705     752.0     33.0     933.0     26.1
crb_regs_adapt                  1          6,218     659.4     22.3     1308.2    21.6
crb_stats                       1          20,979    412.2     22.3     1194.9    21.6
crb_protect                     1          2,259     1072.4    2.6      1502.5    12.1
==============================  =========  ========  ========  =======  ========  =======

A unit's slack covers every unit below it. The largest modules without a row of their own are ``crb_duc_carrier`` (16 instances, 112,382 cells), ``crb_cfr_peak_detect`` (12, 35,178), ``crb_cfr_pulse_gen`` (96, 16,024), ``crb_dpd_branch`` (48, 16,303) and ``crb_accum_lane`` (64, 8,820). The whole design has 6,855,762 standard cells and 337 memory macros over 54 units (6,856,099 in the third run, 6,856,186 in the second run and 6,856,522 over 51 units in the full run, where each stage and its cancellation logic were mapped together).

Synthesis of the 51 units of the full run took 99.8 minutes of run time in total, the longest being ``crb_duc_carrier`` at 17.5 minutes, and no run used more than 0.6 GB. The 22 timing runs took 45.5 minutes, the longest being the adaptation engine at 14.2 minutes and 7.1 GB, and a chain took 5.8 minutes and 6.6 GB. Elaboration and the split take 16 s and 7 s. With two runs at a time the full run took 74 minutes of wall-clock time on the shared machine, which was loaded by other builds and, for the last hour, by two layout runs. The second run took 13 minutes.

``make synth`` was run again on revision ``b72a64b``, which adds the band splitter in front of the actuator of every chain, the two-band actuator and the branch source and index fields of the registers and the engine's branch table. From this revision ``crb_band_split`` is listed in ``UNITS``, so that the splitter has a timing report and a layout of its own. Its rails (``crb_band_rail``, four per splitter) are units because they are instantiated more than once. The build folder was a copy of a synthesis of the released units, and every unit whose name did not change kept its netlist from that copy. The run synthesized the 33 units with new names, the top included, and timed all 26 timed units again, because the copy held no timing reports. Apart from the top, ten of them contain logic changed by this revision: the splitter and its rail, the actuator with its branch, magnitude and sum units, the chain, the chain registers, the engine (the branch table of ``crb_regs_basis``) and the correlation accumulator (``crb_accum_basis``). Two more (``crb_adapt_seq`` and ``crb_adapt_own``) changed with the style rework before it. The other 20 have the same cells and wires, counted by type, in their elaborated text as at revision ``8db6501``, so their new names most likely come from the renumbering that a change of the sources causes. That comparison is not a proof of equivalence, and ``make equiv`` was not run on this revision.

The table gives the units whose logic changed, with the cells of the released unit for comparison. Units marked * are timed by ``make synth`` only inside their parent. Their rows come from timing each of them alone with the same rules and port budgets (``make -C syn`` with the unit's ``timing.rpt`` target).

==============================  =========  ========  ==============  ========  =======  ========  =======
unit                            instances  cells     released cells  WC setup  WC hold  BC setup  BC hold
==============================  =========  ========  ==============  ========  =======  ========  =======
crb_dfe_top (glue)              1          408       408             1833.3    4.0      1868.4    10.8
crb_tx_chain                    4          289       181             561.9     2.6      1060.6    -2.3
crb_band_split                  4          3,371     new             1563.0    21.2     1741.3    21.1
crb_band_rail *                 16         8,643     new             1124.4    2.6      1532.2    12.1
crb_dpd_actuator                4          7,988     5,053           1076.9    2.6      1634.9    12.1
crb_dpd_branch *                48         19,386    16,303          1076.9    -30.0    1634.9    -30.0
crb_dpd_mag *                   8          12,860    3,959           425.7     56.5     1199.9    36.7
crb_dpd_sum *                   8          5,264     4,811           1189.8    26.1     1556.1    22.6
crb_regs_chain *                4          9,750     9,758           811.2     2.6      1374.1    12.1
crb_adapt_engine                1          4,685     4,442           665.1     2.6      1067.3    1.1
crb_corr_accum                  1          77,106    77,011          1194.2    2.6      1659.5    1.1
==============================  =========  ========  ==============  ========  =======  ========  =======

The design now has 7,216,557 standard cells and 337 memory macros over 56 units. Every unit meets setup at both corners. The worst setup slack at WC is +461.8 ps in ``crb_stats``, whose netlist was taken over from the copy, and +561.9 ps in the chain, on a path into the output conditioner. The worst of the new units is the two-band magnitude unit timed alone (+425.7 ps, from a band input at the 0.3 T input budget to a squaring register). Inside the actuator every path through it has at least the actuator's +1076.9 ps. Hold fails on the same 3,765 flip-flop to macro pins per chain as at release (worst -2.3 ps, Hold at the memory macros) and on the 64 delay line pins of each cancellation unit timed alone. Together with the feedthrough outputs of the engine and the chain, which are unchanged, these are the only failures of ``make synth``. The branch timed alone fails hold by 30.0 ps on the 129 pins of its LUT banks that its access port drives without a register, because the 20 ps input budget is below the 50 ps hold time of the macro. The released branch timed the same way gives the same result, and inside the actuator these paths meet hold. At the top the registered unit outputs reach the unit inputs at 499.6 ps including the glue, against the 813.9 ps budget. The run took 50 minutes of wall-clock time with two runs at a time, the last 25 minutes beside the layout of the splitter. Synthesis took 39.4 minutes in total, the longest being ``crb_duc_carrier`` at 9.9 minutes, and timing took 49.1 minutes, the longest being the chain at 12.1 minutes and 7.4 GB.

The review fixes that followed (one carry-propagate add per stage in the band rail, its centre sample taken from the splitter's history, the joint power of the magnitude unit through the shared carry-save function, one branch settings image in the control package) changed the text of the rail, the magnitude unit, the chain registers and the engine's branch table. ``make synth`` was run again on revision ``93450a0`` from the folder of the run above, so that only those units, their parents and the top were synthesized and timed again. The rail maps to 8,289 cells (8,643 before), the magnitude unit to 12,597 (12,860), the chain registers to 9,567 (9,750) and the engine to 4,582 (4,685). The splitter with its rails has +1528.2 ps of setup at WC, the register file +1142.9 ps and the engine +665.1 ps, and the hold results are unchanged. The design has 7,207,954 standard cells and 337 macros over 56 units, and the failures are the same as above. The layout below was made of the netlists before these fixes. After this run the rail's zero padding of its adder tree was rewritten from an else-if chain into one conditional (revision ``1c48bec``), because the coverage report and ``verilator_coverage`` attached the never-taken padding arm to different lines. The leaves are the same for every slot by reading, but the rail was not synthesized again and ``make equiv`` was not run on it.

The splitter and its rail were then laid out from these netlists with ``make pnr`` (``PNR_MODULES``), one flow run each with two threads and the per-unit floorplan rule, on the machine shared with another layout run and test builds. Slack is in ps at WC and BC.

================================  ======  ===============  ===========  ==========================  ===  ========  =======  ========  =======  ==========  ===========
unit                              cells   core area (um2)  utilization  routed                      DRC  WC setup  WC hold  BC setup  BC hold  time (min)  memory (MB)
================================  ======  ===============  ===========  ==========================  ===  ========  =======  ========  =======  ==========  ===========
crb_band_rail                     8,716   2,645.5          45.2 %       yes                         0    1071.7    34.6     1504.1    25.4     29.9        3,428
crb_band_split (with four rails)  37,943  11,992.9         46 %         no, killed in detail route                                             55.9        9,030
================================  ======  ===============  ===========  ==========================  ===  ========  =======  ========  =======  ==========  ===========

The rail routed with no violation and positive slack at both corners. The splitter completed global route with no overflow, +962.5 ps of setup at WC (from ``i_flush`` to the sample history) and +28.7 ps of hold at BC on global route parasitics. The kernel then killed its detailed route for lack of memory after 56 minutes, halfway through the first iteration with 1,247 violations and 9.0 GB, when the machine, shared with the other layout run and the test builds, had run out of memory. It was not run again, because a second run would not have finished in the time available, so the splitter is not laid out and ``make pnr`` fails for it. Its cell count is that of synthesis, and its utilization is that after global route.

Equivalence
~~~~~~~~~~~

With its default base, revision ``9949c8d``, ``make equiv`` of the current tree finds 66 of its 67 units unchanged and proves the top. The run described here, of revision ``66e60f2``, compared the tree with revision ``ea60c42``, whose units the 2.713 ns table above describes. Of the 54 units of the shipped design, 28 have the same elaborated text as in ``ea60c42`` and keep their names. The other 26 were proved equivalent to their synthesized text with ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on the flattened unit, the units below it kept as black boxes: the top, the adaptation engine, ``crb_align``, ``crb_axi_mem``, ``crb_capture``, the three variants of ``crb_cfr_cancel`` and the three CFR stages above them, ``crb_corr_accum`` (unchanged source whose elaborated cells come out in another order), ``crb_dpd_actuator``, ``crb_dpd_mag``, ``crb_dpd_sum``, ``crb_duc``, ``crb_duc_carrier``, ``crb_oc_correct``, ``crb_oc_farrow``, ``crb_out_cond``, ``crb_regs``, ``crb_regs_adapt``, ``crb_regs_chain``, ``crb_stats``, ``crb_tx_chain`` and ``crb_solver``. The cancellation units differ from the synthesized text only in the generated name of an unnamed block, and the stages only in the names of those children. The upconverter units saturate with one package function in place of four local ones. Two units needed nets left out of the matching. In ``crb_align`` the fine-delay unit's radicand is an unpacked array in one text and a packed one in the other, so its bits cannot be matched by name. In ``crb_solver`` the complex MAC now negates with the package rule, which keeps a zero positive where the old text made it negative. The 27 nets and registers of the MAC and its four adders that carry that sign are listed in ``syn/equiv_unmatched.txt`` and the adders are inlined for the proof, so their sums are proved equal. Every port of both units and every other register are matched and proved. A style rework of the accumulator passed its tests but was not kept, because the flat proof did not close on it (known issues).

Hold at the memory macros
~~~~~~~~~~~~~~~~~~~~~~~~~

The hold time of the ASAP7 memory macro views (50 ps at both corners) is longer than the clock-to-output delay of a flip-flop at BC (47.7 ps) and than the 20 ps minimum input budget of a unit timed alone. Without further logic every register that drives a macro pin directly failed hold before placement (15,060 pins in the CFR stages, worst -2.3 ps), and so did the delay-line data pins of each cancellation unit and the read pins of the solver's work unit timed alone (-30.0 ps). The RAM wrappers therefore place a hold buffer (``HB4xp67_ASAP7_75t_R``) on every macro input pin but the clocks, in their ASAP7 macro branches only, and ``make synth`` of the current RTL meets hold in every unit: at least +2.6 ps at WC and +10.8 ps at BC. Every unit meets setup, the worst being ``crb_align_gain_sum`` at +487.5 ps at WC, and ``crb_stats``, whose counter clears and events are now registered next to each counter, has +584.2 ps. The design has 7,495,078 standard cells and 337 macros over 67 units, and the target passes. Global placement in ``make pnr`` removes the buffers with every other buffer, so in layout these paths rest on the flow's own hold repair (known issues).

Not run
~~~~~~~

Placement and routing of every layout run of ``make pnr`` except the few that the synthesis folder's README lists, hold repair in the assembled CFR stages, and a flat timing of the whole design.

Memory macros
-------------

Synthesis maps the RAM wrappers to the ASAP7 memory macros as the interface
specification gives in Memories, and every simulation build above uses the
flip-flop arrays instead. The macro builds define ``CRB_ASAP7_MACROS`` as
synthesis does and add simulation models of the macros from ``dv/macros``, so
the grids, the direct macro instances and the users of both are simulated as
they ship.

Models
~~~~~~

The models are written from the Liberty and LEF views of the platform. The
behavioural Verilog shipped with the platform is not used. Its one-port models
OR the write data into the stored word, and its ``fakeregfile_128x64`` has the
pins of a one-port memory, neither of which the views support.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Macros
     - Pins
     - Behaviour
   * - ``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_128x64``,
       ``fakeram7_256x256``, ``fakeram7_64x256``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - With ``ce_in`` high a clock writes the whole word (``we_in`` high) or
       reads it onto ``rd_out`` after the edge. There is no write mask.
   * - ``fakeregfile_128x64``
     - ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``,
       ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``
     - A read with ``ren_in`` high appears on ``rdata_out`` after the edge. A
       write with ``wen_in`` high writes the bits whose ``wmask_in`` bit is
       set. Both clocks are the block clock.

The views give the read data only for a read. After a write clock of a one-port
macro, after a clock with ``ce_in`` or ``ren_in`` low, and for a read of the
word that the register file writes in the same clock, the models return new
random bits in every such clock. Two-state simulation has no X, and random data
make a user that depends on such a word fail the bit-exact comparison. The views
give ``wmask_in`` no polarity. The model writes on a set bit, as the wrapper's
``i_wmask`` does.

Builds
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Make target
     - Bench and tests
     - Memories on macros
   * - ``cfr-unit-macros``
     - CFR stage bench, every test of ``cfr-unit`` on both builds
     - generator banks and delay line (``fakeregfile_128x64``), pulse
       software copy (``fakeram7_256x32``)
   * - ``dpd-unit-macros``
     - DPD actuator bench, every test of ``dpd-unit`` on the 12, 3 and 1
       branch builds
     - LUT bank copies (``fakeram7_256x32``)
   * - ``accum-unit-macros``
     - accumulator bench, every test of ``accum-unit``
     - problem memory (grid of ``fakeram7_256x32``)
   * - ``solver-unit-macros``
     - solver bench, every test of ``solver-unit``
     - working matrix (``fakeregfile_128x64``)
   * - ``tb-test-macros``
     - reduced top level, the tests of ``dv/tb/tests_macros.txt``
     - every memory of the design
   * - ``ram-unit-macros``
     - the wrappers alone, one test per shape below, against a reference
       memory
     - the shapes below

Every unit and top-level test compares the RTL with the same bit-exact model
as on the flip-flop builds. The RAM wrapper bench writes every word once,
then drives about 30,000 clocks of random reads and writes (for the register
file also random masks) and compares every defined read with its own copy of
the memory. It reads nothing that the models leave undefined. A test needs
10,000 checked reads to pass.

Shapes
~~~~~~

The shipped design was elaborated with ``CRB_ASAP7_MACROS`` with Yosys
(``read_slang --keep-hierarchy``), which gave the memories of the table in the
interface specification, 337 macros in all. The depths and widths are package
constants, so the reduced top level and the unit benches build every memory at
its shipped shape, and no build at another depth was needed. The reduced macro
build was checked to hold the same two grids.

.. list-table::
   :header-rows: 1
   :widths: 36 30 34

   * - Shape
     - Memories
     - Builds that reach it
   * - grid of ``fakeram7_2048x39``, 4 rows, 2 columns, 14 padding bits
       (8,192 x 64)
     - capture TX and observation buffers
     - ``tb-test-macros``, ``ram-unit-macros`` (capture_8192x64)
   * - grid of ``fakeram7_256x32``, 2 rows, 3 columns (324 x 96)
     - accumulator problem memory
     - ``accum-unit-macros``, ``tb-test-macros``, ``ram-unit-macros``
       (problem_324x96)
   * - one ``fakeram7_256x32`` (256 x 32)
     - LUT bank copies, CFR pulse software copy
     - ``dpd-unit-macros``, ``cfr-unit-macros``, ``tb-test-macros``,
       ``ram-unit-macros`` (direct_1rw_256x32)
   * - one ``fakeregfile_128x64`` (128 x 64)
     - CFR generator banks and delay line, solver working matrix
     - ``cfr-unit-macros``, ``solver-unit-macros``, ``tb-test-macros``,
       ``ram-unit-macros`` (direct_1r1w_128x64)
   * - flip-flops (384 x 8)
     - solver working matrix, lower bits
     - every solver and top-level build

The shipped design has no two-port grid and no one-port grid of a single row,
of ``fakeram7_128x64`` or with padding words only. ``ram-unit-macros`` reaches
these as well: padded_1rw_300x70 (grid of ``fakeram7_256x32``, 2 rows, 3
columns, 26 padding bits), row_1rw_2024x39 (one row of ``fakeram7_2048x39``),
grid_1rw_100x64 (one ``fakeram7_128x64``), rows_1r1w_256x64 (2 rows, 1
column), padded_1r1w_200x100 (2 rows, 2 columns, 28 padding bits) and
row_1r1w_64x100 (1 row, 2 columns). No grid can use ``fakeram7_256x256`` or
``fakeram7_64x256`` (interface specification, Memories), so their models are
in no build.

The reduced top-level suite took 28 min of CPU time on the macro build when it
had 73 tests, which all passed (``dv/tb/tests_reduced.txt`` run on the macro
build by hand). The list of revision ``0b95590`` (140 runs of 97 tests) was
run the same way: 139 runs passed, and ``lead_in_timeout_reset`` was stopped
by its wall-clock limit of 1,800 s (4.2 million clocks on a build that also
carries the coverage hook, at a load average near 20), so it has no result
on the macro build. The whole list is too much to add to CI. ``tb-test-macros`` runs seven of its tests instead:
capture_checks, one whole iteration through capture, alignment, accumulation,
solution and synthesis, which writes and reads both capture grids, the
problem memory grid, the solver's register files and the LUT copies through
the engine port, capture_readback and drain_readback, which read the capture
grids through the memory port in capture-only mode and after a drain,
axi_bursts, which writes and reads the LUT and pulse banks with bursts of every
type, cfr_active and pulse_readback_busy, which play and read back the pulse
memories, and lut_swap, which plays software-written LUT banks. In the
coverage data of these seven tests every line and branch of
``crb_ram_1rw_grid`` outside its constant function was reached.

Deliberate grid faults
~~~~~~~~~~~~~~~~~~~~~~

Four one-line faults were applied to copies of the tree, one at a time, and
the macro builds that hold the changed grid were run against each. These are
deliberate test bugs, not part of the mutant table. The CFR, DPD and solver
builds hold no grid and were not run.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Fault
     - Tests that failed
   * - row select one address bit low (``addr_wide[MACRO_ADDR_W-1+:ROW_W]``
       in ``crb_ram_1rw_grid``)
     - ``ram-unit-macros``: capture_8192x64, problem_324x96,
       padded_1rw_300x70. ``accum-unit-macros``: 12 of 14 tests.
       ``tb-test-macros``: capture_checks, capture_readback, drain_readback
   * - read row not registered, so the output follows the current address
       (``rdata_row[row]``)
     - ``ram-unit-macros``: capture_8192x64, problem_324x96,
       padded_1rw_300x70. ``accum-unit-macros``: 13 of 14 tests.
       ``tb-test-macros``: capture_checks
   * - read data taken from the top bits of the padded row
       (``rdata_padded[PADDED_W-1-:WIDTH]``)
     - ``ram-unit-macros``: capture_8192x64, padded_1rw_300x70.
       ``tb-test-macros``: capture_checks, capture_readback, drain_readback.
       ``accum-unit-macros`` was not run, because the problem memory has no
       padding and the line is then unchanged
   * - write mask ignored (``wmask_padded[WIDTH-1:0] = '1`` in
       ``crb_ram_1r1w_grid``)
     - ``ram-unit-macros``: rows_1r1w_256x64, padded_1r1w_200x100,
       row_1r1w_64x100. No other build holds a two-port grid

Times
~~~~~

Each target was timed on its own with three compile and test jobs, with
ccache off so that every object was compiled, on the shared machine (load
near 20 on eight cores). CPU time is user and system time.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Make target
     - Wall time
     - CPU time
     - Result
   * - ``tb-build-macros``
     - 175 s
     - 225 s
     - built
   * - ``tb-test-macros``
     - 107 s
     - 129 s
     - 7 passed, 0 failed
   * - ``accum-unit-macros``, build included
     - 155 s
     - 231 s
     - 14 passed, 0 failed
   * - ``dpd-unit-macros``, build included
     - 86 s
     - 127 s
     - 57 passed, 0 failed
   * - ``cfr-unit-macros``, build included
     - 45 s
     - 67 s
     - 36 passed, 0 failed
   * - ``solver-unit-macros``, build included
     - 37 s
     - 50 s
     - 14 passed, 0 failed
   * - ``ram-unit-macros``, build included
     - 22 s
     - 27 s
     - 10 passed, 0 failed

Together they add about 14 min of CPU time to ``.ci/run``.
``tb-build-macros`` runs in the build step of ``make test`` beside the other
two top-level builds, ``tb-test-macros`` is a test group of its own and the
five unit suites share one group. A whole ``.ci/run`` with the macro builds
was not timed.

Gate-level simulation
---------------------

``make gls`` runs the synthesized netlists in three ways: seven unit netlists from X against their RTL, the reduced top under the top-level harness, and the reduced top from X through reset. The unit runs check that the netlists of seven units need no initial value. They simulate ``crb_timing``, ``crb_dac_port``, ``crb_axi_mem``, ``crb_adapt_seq``, ``crb_regs_adapt``, ``crb_protect`` and ``crb_out_cond`` at the shipped sizes with the ASAP7 standard-cell models in Icarus Verilog 13 and compare every output with the RTL in every clock. None of the seven holds a memory macro. The target synthesizes only these units and the units below them with the rules of ``make synth``, and a parent's netlist is simulated with the netlists of its child units linked in, as ``make pnr`` lays them out.

The flip-flops of the cell models are UDPs without an initial value, so every register of the netlist starts at X. The models are used as they are and their specify blocks are not enabled, so the simulation has zero delay and checks function only.

Method
~~~~~~

For each unit a Verilator testbench runs the RTL with ``--x-initial unique``, random initial values and the RTL assertions on. A stimulus module in ``dv/gls`` drives random traffic that keeps to the unit's contract, and the testbench holds ``i_rst_n`` low in the first three clocks and again for three clocks in mid-run. In every clock the testbench writes every input and output to a vector file, each port flattened to the bit vector of the netlist port (the left element of an unpacked array in the top bits). The ports and their widths are read from the netlist's port list and checked against the RTL ports that slang reports.

An Icarus testbench applies the recorded inputs to the netlist and compares every output bit with the recording in every clock from the first clock after the first reset. A bit that differs is a mismatch, and a bit at X or Z counts as an X output. A unit passes with no mismatch and no X output.

.. list-table:: Stimulus per unit
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Stimulus
   * - ``crb_timing``
     - strobes on the slot grid with random gaps, about one in a hundred off the grid, and a changing TDD level
   * - ``crb_dac_port``
     - random beats, seven in eight valid, and stalls of ``i_tready`` in bursts
   * - ``crb_axi_mem``
     - a write and a read manager at once with FIXED, INCR, WRAP and reserved bursts of 1 to 256 beats in every region, beyond the built chains and branches, outside the map and unaligned, with wrong sizes, partial strobes and random ``i_wvalid``, ``i_bready`` and ``i_rready``. The units answer four clocks after each request, one answer in sixteen is a refusal, and the capture unit refuses every write.
   * - ``crb_adapt_seq``
     - capture, alignment, accumulation, solver and synthesizer busy for 2 to 60 clocks after each start and then done, the synthesizer stopped by an abort, figures that pass the checks most of the time, swaps up to 63 clocks after the request and software swaps, changes of ownership, downlink and chain resets, an observation switch that follows the engine and moves now and then, all three modes with a start only in IDLE and a release only in HOLD, holdoff and lead-in of up to 40 clocks
   * - ``crb_regs_adapt``
     - one register command at a time over the block's map and beyond it with partial strobes, and random sequencer status and events, each event with one outcome
   * - ``crb_protect``
     - four chains at levels that change now and then, chain resets, and one register command at a time on the alarms, enables, windows of 2^6 to 2^12 samples, limits and floors
   * - ``crb_out_cond``
     - full-scale and quiet samples in downlink bursts, a random configuration every 500 clocks with short ramps mostly, trips and chain resets

Results
~~~~~~~

.. list-table:: Results of make gls
   :header-rows: 1
   :widths: 20 12 16 12 12 12 16

   * - Unit
     - Clocks compared
     - Output bits compared
     - Mismatches
     - X outputs
     - Output bits that toggle
     - Result
   * - ``crb_timing``
     - 19,997
     - 99,985
     - 0
     - 0
     - 5 of 5
     - pass
   * - ``crb_dac_port``
     - 19,997
     - 1,339,799
     - 0
     - 0
     - 66 of 67
     - pass
   * - ``crb_axi_mem``
     - 19,997
     - 8,698,695
     - 0
     - 0
     - 435 of 435
     - pass
   * - ``crb_adapt_seq``
     - 19,997
     - 12,278,158
     - 0
     - 0
     - 503 of 614
     - pass
   * - ``crb_regs_adapt``
     - 19,997
     - 8,638,704
     - 0
     - 0
     - 412 of 432
     - pass
   * - ``crb_protect``
     - 2,997
     - 128,871
     - 0
     - 0
     - 39 of 43
     - pass
   * - ``crb_out_cond``
     - 2,997
     - 212,787
     - 0
     - 0
     - 71 of 71
     - pass

The last column counts the bits of the unit's outputs that change at least once after the first reset, as a measure of the stimulus. In the ``crb_protect`` recording ``o_trip`` rises in 6 clocks and ``o_bypass`` in 9.

From a fresh build folder ``make gls`` took 15.4 min on the shared 8-core machine at a load average of about 12, of which 4.8 min went to the elaboration and synthesis of the 12 units it needs and 10.6 min to simulation, with the Verilator objects already in the compiler cache. The netlist runs of ``crb_protect`` and ``crb_out_cond`` took 618 s and 417 s for their 3,000 clocks, and the other five units took 69 s together. An earlier run at a load average of about 25 took 26 min. The run ends with ``7 passed, 0 failed``.

A one-cell change in a copy of the ``crb_dac_port`` netlist (an AND3 made an OR3), a deliberate test bug that was never part of the product, gave 2,888 mismatching bits on a recording of 5,000 clocks.

Outputs after reset
~~~~~~~~~~~~~~~~~~~

Two units had outputs that depended on initial values. ``crb_axi_mem`` drove ``o_rdata``, ``o_rresp`` and ``o_rlast`` straight from read-data FIFO entries that have no reset, so the netlist showed X there while ``o_rvalid`` was low until each of the eight entries had been written once. The three outputs are now zero while ``o_rvalid`` is low, as the interface chapter specifies. ``crb_adapt_seq`` kept its iteration copies (the capture, fit, alignment and solver settings and ``v_peak``) in registers without reset, so ``o_cap_cfg``, ``o_fit_cfg``, ``o_used``, ``o_align_cfg``, ``o_v_peak`` and ``o_solver_cfg`` were X until the first capture, alignment and solver starts loaded them. These copies and the holdoff, lead-in and time-out copies are now reset to zero.

Reduced top under the top-level harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-top`` (part of ``make gls``) synthesizes the reduced top with the rules of ``make synth`` (``TOP_PARAMS`` of the reduced build, in a synthesis folder of its own) and runs tests of the top-level suite on the linked unit netlists, with the C++ harness and the reference model unchanged. Every DAC beat, every carrier ``tready``, every APB and AXI answer, ``o_irq`` and ``o_obs_chain_sel`` are compared with the model in every clock, as in the RTL suite. The netlist has 2,709,095 standard cells and 73 macros (36 fakeram7_256x32, 21 fakeregfile_128x64, 16 fakeram7_2048x39) in 54 unit netlists. The macros run on the models of ``dv/macros``. The netlist was synthesized from the RTL of revision ``441fc24`` at a clock constraint of 2.713 ns. The build records of that run are not kept, and the elaborated units of the reduced top are the same at every revision from ``0c65df9`` to ``6b22115``, so the netlist is that of any of them. Neither ``make gls-top`` nor ``make gls-top-x`` has been run since, so the netlist lacks every change of the table below.

.. list-table:: Changes since the reduced top's netlist
   :header-rows: 1
   :widths: 50 22 28

   * - Change
     - Revisions
     - Logic
   * - the CFR stage drives its output stream from one process
     - ``4eb7261``
     - proved equivalent to the synthesized stages
   * - the alignment unit ignores a pass request in the clock of a start request
     - ``c4eedba``
     - changed (a case that, by reasoning, the engine does not produce)
   * - style changes in the upconverter, the register blocks, the memory port, the alignment and capture units, the solver, the actuator, the conditioner, the statistics unit and the CFR cancellation unit
     - the ten RTL commits from ``ea60c42`` to ``66e60f2``
     - proved equivalent by ``make equiv`` against ``ea60c42``
   * - band splitter ahead of the actuator in every chain, branch signal and index sources in the actuator and the SOURCE and INDEX fields of the tap registers (18 clocks more latency)
     - merged in ``b2e4571``
     - changed
   * - band rail and joint power with 3:2 rows ahead of one carry-propagate add, the rail's centre sample from the splitter's history, the branch settings image in the control package, the rail's padding in one conditional
     - ``e394261``, ``c315a64``, ``0bbbc8a``, ``1c48bec``
     - changed
   * - output clip of the last CFR stage with its threshold queue, the detector's threshold outputs and CRB_CH_CNT_CFR_CLIP (latency 314 clocks)
     - ``a7b8095`` to ``4fb80ae``
     - changed
   * - clock constraint of 2712.67 ps
     - ``478b639``
     - same RTL, mapped again
   * - counter clears and events of the statistics unit registered next to each counter
     - ``dc2c082``
     - changed, the register view unchanged
   * - hold buffers on the memory macro input pins, in the macro builds only
     - ``de46e7a``
     - buffers added

Verilator does not read the primitives of the ASAP7 cell models, so Yosys builds a behavioural model of every cell from the function of its Liberty description (the RVT libraries of the slow corner, which synthesis maps to) at run time into the build folder. A single Verilator run of the whole netlist needs more memory than the machine has (its first pass passed 10 GB within 90 s), so every unit of 2,000 cells or more is verilated alone into a library (``--lib-create``), the units below it first, and ``crb_gls_top`` links them and gives the harness the unpacked-array ports of the RTL top. Verilator cannot resolve module names that contain a double underscore, so the unit copies in the build folder are named with one (``crb_dpd_mag_fb09b8c387``). The flip-flops start from random values (``--x-initial unique``), as in the RTL suite, and the simulation is two-state with zero delay.

.. list-table:: Reduced top netlist under the harness (make gls-top)
   :header-rows: 1
   :widths: 22 44 12 11 11

   * - Test, seed 1
     - What it carries through the netlist
     - Clocks
     - Wall time
     - Result
   * - ``smoke_changes``
     - carriers through the upconverter, the three CFR stages, the actuator and the conditioner, with LUT swaps, plan changes and TDD transitions (107,414 DAC beats)
     - 53,715
     - 520 s
     - pass
   * - ``lut_swap``
     - identity and nonlinear tables with new branch delays swapped under traffic
     - 48,231
     - 362 s
     - pass
   * - ``cfr_active``
     - CFR thresholds under the signal peaks, with counters and the drop log
     - 37,455
     - 258 s
     - pass
   * - ``capture_checks``
     - single-mode adaptation iterations from capture to swap, each check rejected for its own reason, and clean captures that are solved, synthesized and swapped in
     - 275,165
     - 2,866 s
     - pass

The netlist runs at 96 to 145 clocks per second with about 58 MB of memory. Synthesis of the 41 units that the shipped design does not share took 40 min with three runs at a time, and the 34 unit libraries about 56 min with three at a time (peak 7.4 GB together, 2.6 GB for the largest, ``crb_duc_carrier``). The top and the harness build in about 3 min. These figures were taken at a load average of 18 to 20 on the shared machine. The four tests ran from libraries built with ``verilator --build``, whose C++ sits in one file per unit. The committed rule compiles each library with the unit's own generated makefile instead, which was tried on one unit (``crb_dpd_mag``) only.

Reduced top from X
~~~~~~~~~~~~~~~~~~

``make gls-top-x`` (part of ``make gls``) starts the synthesized netlist of the reduced top (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches, the adaptation engine at full size) in Icarus Verilog 13 with every flip-flop and every macro word at X. The macro models of ``dv/macros`` are compiled with ``CRB_MACRO_X``, under which every word starts at X, a read that the Liberty view leaves undefined returns X, and a write with an unknown enable or address spoils every word it could reach. The stimulus module ``crb_gls_dfe_top_stim`` holds ``i_rst_n`` low for four clocks and, from the first clock after the reset, makes four APB reads back to back (CRB_ID, CRB_CONFIG, CRB_CH_CTRL of chain 0 and a misaligned address), one AXI read of the unmapped address 0x40000, and holds a valid beat on every carrier port. It checks the values that the interface chapter gives for these accesses and, in every clock from the first reset edge, that every control output is known: carrier and observation ``tready``, DAC ``tvalid``, ``o_pready``, ``o_pslverr``, the AXI ``ready``, ``valid`` and response outputs, ``o_obs_chain_sel`` and ``o_irq``. Before the first clock edge every registered output must still be X, which shows that no initial value is applied. The same checks run first on the RTL in Verilator.

Icarus needs about 9 KB of memory per cell to compile a netlist, so the whole netlist (2,709,095 standard cells, 178,907 flip-flops and 73 macros) needs about 25 GB and does not compile in the 9 GB that the run allows. It is simulated in three runs instead. Each run replaces the units it leaves out with stubs whose outputs are X, so a stub can only make a check fail. The second chain is the same netlist as the first and is left out of every run.

.. list-table:: Reduced top from X (make gls-top-x)
   :header-rows: 1
   :widths: 14 18 34 17 17

   * - Run
     - Cells simulated
     - Left out as X stubs
     - Compile time and peak memory
     - Result
   * - transmit
     - 740,711
     - ``crb_corr_accum``, ``crb_align``, ``crb_solver``, ``crb_lut_synth``, chain 1
     - 107 s, 6.8 GB
     - 10 of 10 checks pass
   * - engine
     - 703,577
     - both chains, ``crb_corr_accum``
     - 87 s, 6.4 GB
     - 8 pass, 2 not applicable (the carrier and DAC checks of stubbed chains)
   * - accumulator
     - 868,360
     - both chains, ``crb_align``, ``crb_solver``, ``crb_lut_synth``, ``crb_stats``, ``crb_protect``
     - 111 s, 7.5 GB
     - 8 pass, 2 not applicable

Every control output was known from the first reset edge on, and every read returned the value that the interface chapter gives (0x43524244, 0x00032322, 0x00000001, PSLVERR, and DECERR eight clocks after the AXI handshake). ``o_dac_tvalid`` and ``o_obs_tready`` rise one clock after the reset ends. Each run simulates 40 clocks in about 100 s, most of it spent loading the design. A stub netlist whose outputs are X fails every check. The runs together took 13 min 22 s with a peak of 7.5 GB.

Not run
~~~~~~~

Simulation with delays (SDF). The reduced top under the harness runs four of the 143 tests of the reduced top-level list, on one seed each and two-state. From X, the reduced top is never simulated whole: no run holds both chains, the second chain is simulated in none, and units in different runs never meet. The X runs cover reset and 40 clocks of reads only, with no APB write, no accepted carrier beat, no strobe and no observation traffic. The shipped top is not simulated at gate level. ``crb_protect`` and ``crb_out_cond`` run 3,000 clocks only in the unit runs, because Icarus takes 0.1 to 0.5 s per clock on each of them on this machine, depending on its load.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 34 22 28 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - samples per clock per chain over 10^6 clocks, shipped build, with software swaps, plan changes and TDD transitions
     - exactly 2
     - exactly 2 on all four chains, 4,167,908 DAC beats bit-exact
     - ``tb-throughput``
   * - the same with the engine adapting every chain
     - exactly 2
     - exactly 2 on all four chains, 1,000,851 clocks, 10 engine swaps, 4,110,492 DAC beats bit-exact
     - ``tb-throughput``
   * - ACLR after five iterations, chains 0 to 3
     - at least 48 dBc
     - 58.08, 58.82, 60.22, 59.10 dBc
     - ``adapt-target``
   * - NMSE after five iterations, chains 0 to 3, after the best delay to
       1/64 sample and complex gain
     - at most -38 dB
     - -48.61, -50.40, -47.48, -57.34 dB (after the best whole-sample delay
       -34.98, -36.56, -38.77, -36.31 dB)
     - ``adapt-target``
   * - clocks from capture start to LUT swap, every chain
     - at most 150,000
     - 89,427 to 89,755
     - ``adapt-target``
   * - the same three figures on the carrier data of a second seed
     - 48 dBc, -38 dB, 150,000
     - 56.83 to 59.61 dBc, -47.37 to -57.42 dB, 89,427 to 89,755
     - ``adapt-target-seed2``
   * - the same three figures through the Wiener-Hammerstein PA (uncorrected
       32.94 to 32.98 dBc)
     - 48 dBc, -38 dB, 150,000
     - 53.38 to 54.52 dBc, -44.70 to -47.66 dB, 89,427 to 89,755
     - ``adapt-target-wiener``
   * - CFR output invariant on every valid sample of the last stage, three seeds of eight slots
     - no sample over its threshold plus 1 LSB except within 64 samples of a counted, dropped peak
     - no violation in 8,847,372 samples judged and none over the threshold plus 1 LSB, with 1,878, 1,825 and 1,919 clipped. No sample over the output bound before the clip, no model difference, PAPR 7.490, 7.491 and 7.490 dB (RTL of revision ``4fb80ae``)
     - ``cfr-bound``
   * - the same at the crest-factor operating point
     - the same
     - no violation in 737,284 samples judged, none over the threshold plus 1 LSB, 498 clipped, no model difference (RTL of revision ``4fb80ae``)
     - ``cfr-target``
   * - the same in every test of the CFR stage bench's clip build
     - the same
     - no violation in 222,594 samples judged, 11,362 of them above the threshold before the clip and all clipped. The suite gave 45 passed, 0 failed, with clip_marker_burst_g2 a listed known issue (RTL of revision ``4fb80ae``)
     - ``cfr-unit``
   * - the same at the DAC port, shipped build, one carrier, thresholds 9500, 9000 and 8500, seed 1
     - no DAC sample over 8500 + 1 LSB except near a counted, dropped peak
     - none over in 61,724 samples judged, 32 clipped (revision ``4fb80ae``)
     - ``tb-smoke`` (shipped_cfr_clip)
   * - the same, reduced build, both carriers at a power that makes the generators drop peaks, seeds 1 and 2
     - the same
     - no uncovered sample in 38,062 judged per seed, 86 and 93 clipped, 28 and 20 dropped peaks counted and read back from the drop log (revision ``4fb80ae``)
     - ``tb-test`` (cfr_clip_drops)
   * - self-checking suites, unit and top level, targets included
     - all pass
     - 698 passed, 0 failed (revision ``45365a0``); the crest-factor miss and clip_marker_burst_g2 of ``cfr-unit`` are listed, not counted
     - ``test``
   * - proofs with their simulation twins and deliberate test bugs
     - all pass
     - 34 passed, 0 failed (revision ``45365a0``)
     - ``formal``
   * - deliberate one-line RTL faults of the mutant table caught
     - every row, at most two waived
     - 100 rows: 96 killed by their tests, 2 proved equivalent with eqy (M18, M21), 2 waived with their reasons (M43, and M94, whose proof the runner stopped at its 1,800 s limit), all in one run (revision ``45365a0``)
     - ``mutants``
   * - line and branch coverage of the RTL, and the test plan's cover points
     - 90 % each, every cover point
     - 99.1 % of lines (5,360 of 5,407) and 98.3 % of branches (1,878 of 1,910); 66 of 66 cover points (revision ``45365a0``)
     - ``coverage``
   * - PAPR at 0.01 % CCDF and CFR-added EVM per carrier
     - 7.5 dB and 2.0 %
     - 7.49 dB and 2.59 % / 2.58 % (missed, listed), ACLR 59.3 dB, with the last stage's clip (RTL of revision ``4fb80ae``)
     - ``cfr-target``
   * - CFR-added EVM per carrier at 7.5 dB of the in-band references in the
       floating-point twin (clip and filter, least noise, least noise with the
       0.01 % allowance)
     - 2.0 %
     - 2.63 % / 2.62 %, 2.61 % / 2.60 %, 2.36 % / 2.36 % (above the target)
     - ``cfr-sweep``
   * - CFR-added EVM per carrier at 7.5 dB of peak cancellation in the twin,
       for CFR-added ACLR of at least 55, 50 and 45 dB
     - 2.0 %
     - 2.48 % / 2.48 % at 55.1 dB, 2.31 % / 2.31 % at 50.1 dB, 2.07 % / 2.06 %
       at 45.4 dB, with a twin whose last stage did not clip (not run again
       since)
     - ``cfr-sweep``
   * - upconverter images and NCO spurs, RTL output of a 10.1 MHz tone on a 60 MHz NCO
     - 70 dB and 90 dB below the carrier
     - worst image -86.5 dBc, worst other spur -113.5 dBc
     - ``duc-spectrum``
   * - filter images over the whole band and NCO spurs over the frequency words checked, quantized tables
     - 70 dB and 90 dB below the carrier
     - worst image -79.3 dBc, worst NCO spur -102.1 dBc
     - ``duc-tables-check``
   * - netlists of seven units simulated from X against their RTL, every output bit in every clock after the first reset
     - no mismatch and no X output
     - all 7 units pass
     - ``gls``

The crest-factor target was attempted twice. The first sweep of thresholds, grouping window and windowed pulses reached 2.75 % EVM at 7.5 dB. The second tried least-squares pulse designs, threshold schedules and several hardware variants (an excess scale, more peaks per window, more stages, longer pulses, more generators) in the floating-point twin. The best configuration, a least-squares pulse that keeps the CFR-added ACLR at or above 58 dB, gives 2.59 %. Peak cancellation reaches 2.0 % at 7.5 dB only with a pulse whose out-of-channel energy lowers the ACLR to about 44 dB, which is under the 45 dB limit for the radio, so the target is listed as missed.

The third attempt bounded what any CFR can reach on this signal. Three ideal references in the floating-point twin (iterated clip and filter onto the occupied subcarriers, the least-energy correction on those subcarriers that limits every sample, and the same with the largest samples left free within the 0.01 % allowance) give 2.63 %, 2.61 % and 2.36 % at 7.5 dB. None reaches 2.0 %, so the miss does not belong to the implementation, and the RTL figure of 2.59 % lies between them. Peak cancellation reaches 2.48 %, 2.31 % and 2.07 % for a CFR-added ACLR of 55, 50 and 45 dB. The method, the convergence and the self-check of the references are given in the CFR chapter, section Crest-factor results.

Mutant table
------------

The mutant table (``dv/mutants/mutants.tsv``) lists deliberate test bugs, one
changed line each, which the runner applies to a copy of the tree and never to
the tree itself. ``dv/mutants/draw_mutants.py`` draws the lines with shuf from a
seeded stream, half on control lines and half on datapath lines, and picks each
line's fault from a fixed operator list. Every row names the suite, or the
single test as ``suite:test``, that must catch it. A row is killed when that
test fails, an RTL assertion or the cycle watchdog included. A build error or
a wall-clock time-out is no kill.

Rows M51 to M66 cover the units that had no row or only a waived one. The
script's ``--files`` option gives each named file at least one row, in the
class that keeps the split even. In the actuator only the swap logic is drawn,
by the line ranges that the script lists: the swap decision and bank of
``crb_dpd_actuator`` and the bank flip and branch-delay load of
``crb_dpd_branch``. M51 to M64 were drawn with seed ``crabapple-mutants-2``
and M65 and M66 (``crb_regs_adapt``) with seed ``crabapple-mutants-3``.

.. list-table:: Rows M51 to M66 (``dv/mutants/run_mutants.py --only``, at most three rows at a time)
   :header-rows: 1
   :widths: 8 40 14 26 12

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M51
     - ``crb_lut_synth.sv`` line 163
     - and-to-or
     - ``tb-test:synth_stop_convert``
     - killed, 34 s
   * - M52
     - ``crb_lut_synth_step.sv`` line 47
     - false-to-true
     - ``tb-test:synth_stop_convert``
     - killed, 46 s
   * - M53
     - ``crb_lut_synth_conv.sv`` line 91
     - false-to-true
     - ``tb-test:synth_stop_convert``
     - killed, 31 s
   * - M54
     - ``crb_dpd_actuator.sv`` line 175
     - false-to-true
     - ``dpd-unit``
     - killed, 3 s
   * - M55
     - ``crb_dpd_branch.sv`` line 69
     - invert-if
     - ``dpd-unit``
     - killed, 4 s
   * - M56
     - ``crb_oc_gate.sv`` line 39
     - invert-if
     - ``oc-unit``
     - killed, 1 s
   * - M57
     - ``crb_oc_correct.sv`` line 87
     - add-to-sub
     - ``oc-unit``
     - killed, 2 s
   * - M58
     - ``crb_adapt_own.sv`` line 44
     - false-to-true
     - ``tb-test:adapt_reset``
     - killed, 33 s
   * - M59
     - ``crb_protect.sv`` line 211
     - invert-if
     - ``stats-test:prot_power``
     - killed, 34 s
   * - M60
     - ``crb_align_refine.sv`` line 173
     - true-to-false
     - ``tb-test:align_gains``
     - killed, 26 s
   * - M61
     - ``crb_solver_fadd.sv`` line 166
     - drop-not
     - ``solver-unit``
     - killed, 9 s
   * - M62
     - ``crb_solver_fmul.sv`` line 92
     - or-to-and
     - ``solver-unit``
     - killed, 11 s
   * - M63
     - ``crb_duc_nco.sv`` line 22
     - drop-not
     - ``tb-test:datapath_single``
     - killed, 43 s
   * - M64
     - ``crb_tx_chain.sv`` line 246
     - or-to-and
     - ``stats-test:prot_ratio``
     - killed, 28 s
   * - M65
     - ``crb_regs_adapt.sv`` line 251
     - and-to-or
     - ``tb-test:reg_access``
     - killed, 21 s
   * - M66
     - ``crb_regs_adapt.sv`` line 238
     - false-to-true
     - ``tb-test:reg_access``
     - killed, 65 s

The wall time of a row covers its build from the compiler cache and its test
run, on a machine shared with other builds.

Equivalence is proved with eqy's sby strategy on smtbmc. The sat strategy
passed a two-line module whose register took the inverse of its input, so it
could not tell a fault behind a register from an equivalent one. M18 and M21
hold under smtbmc.

M53 sets the converter's valid flag on a reset or a flush of the synthesizer
instead of clearing it. The synthesizer writes its coefficient table only
outside its idle state, so the flag never reaches the table, and the row first
survived every test. The converter now asserts that its valid output is low in
the clock after a reset or a flush (``a_empty_after_flush``), the usual rule
for a valid signal out of reset, and the row is killed by that assertion.
The same assertion kills M44, which kept the converter pipeline running
through a flush and was waived before, so its waiver is withdrawn. Both rows
fail in the first clock after a test's first reset (M53 in
``synth_stop_convert``, M44 in ``reg_reset_values``), because the pipeline
then holds valid flags that the reset did not clear.

Rows M67 to M83 cover the capture, alignment, top, synthesizer and statistics
units, which had one to five rows before. They were chosen by hand among the
lines that ``draw_mutants.py`` offers for these units, in favour of
comparisons, enables, counters, bit selects and state transitions, and each
takes one of the script's operators. Every fault was first run on a copy of the
tree against the test that should catch it and, when that test passed, up to
five more tests of the reduced top-level or statistics suite.

M69 takes the TX sample power of the capture measurement as I^2 - Q^2, and M79
subtracts the carry into the upper half of the statistics power sum at the
load. Both survived every existing test. No test read LAST_TX_POWER,
LAST_OBS_POWER or LAST_OBS_PEAK, and the low-power check was tried only with
TX_POWER_MIN at 1 and 0xFFFFFFFF, where the wrong power gives the right
outcome. The carry at the load matters only when the last beat of a window
carries out of the lower half, which the OFDM windows of the statistics tests
seldom do. capture_figures and stats_power_carry were added for them and kill
both.

Two more faults survived every test they were run against and are not in the
table. Both are in the known-issues list.

* ``crb_tx_chain.sv`` line 235, and-to-or: the register that selects the
  engine's or software's branch delays is loaded in every clock without a
  pending swap, not only at a swap request. It was run against
  swap_pending_enable, lut_swap, swap_race, enable_clear and chain_reset_swap.
  The branches use its value only when they take their delays at the end of a
  pending swap, and no request reaches a chain while its swap is pending, so
  in both versions the register then holds the value that the request of that
  swap loaded. The fault is therefore equivalent in the assembled top by
  reasoning. An eqy proof of ``crb_tx_chain`` alone leaves the request free
  and cannot show this, so the equivalence is not proved.
* ``crb_lut_synth.sv`` line 310, gt-to-ge: a word part that rounds to exactly
  32,767 counts as saturated. It was run against lut_overflow,
  synth_stop_convert, capture_checks, synth_waits_swap, basis_midway and
  enable_clear. The Adaptation engine chapter, section LUT synthesis, counts a
  part only when it clamps, so this is a real difference, but no test makes a
  part round to exactly 32,767, and the coefficients come from the solver, so
  no directed test places one.

.. list-table:: Rows M67 to M83 (``dv/mutants/run_mutants.py --only``, two rows at a time)
   :header-rows: 1
   :widths: 8 40 14 26 12

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M67
     - ``crb_capture.sv`` line 216
     - true-to-false
     - ``tb-test:capture_checks``
     - killed, 25 s
   * - M68
     - ``crb_capture.sv`` line 244
     - drop-not
     - ``tb-test:capture_readback``
     - killed, 20 s
   * - M69
     - ``crb_capture_meas.sv`` line 69
     - add-to-sub
     - ``tb-test:capture_figures``
     - killed, 21 s
   * - M70
     - ``crb_align.sv`` line 273
     - add-to-sub
     - ``tb-test:align_gains``
     - killed, 21 s
   * - M71
     - ``crb_align_apply.sv`` line 86
     - sub-to-add
     - ``tb-test:capture_checks``
     - killed, 23 s
   * - M72
     - ``crb_align_fine.sv`` line 163
     - sub-to-add
     - ``tb-test:align_frac_sweep``
     - killed, 19 s
   * - M73
     - ``crb_dfe_top.sv`` line 282
     - or-to-and
     - ``tb-test:lut_swap``
     - killed, 18 s
   * - M74
     - ``crb_dfe_top.sv`` line 289
     - eq-to-ne
     - ``tb-test:capture_checks``
     - killed, 21 s
   * - M75
     - ``crb_tx_chain.sv`` line 148
     - eq-to-ne
     - ``tb-test:axi_bursts``
     - killed, 18 s
   * - M76
     - ``crb_lut_synth.sv`` line 324
     - eq-to-ne
     - ``tb-test:synth_stop_convert``
     - killed, 25 s
   * - M77
     - ``crb_lut_synth.sv`` line 345
     - eq-to-ne
     - ``tb-test:synth_stop_convert``
     - killed, 25 s
   * - M78
     - ``crb_stats_window.sv`` line 131
     - false-to-true
     - ``stats-test:stats_window``
     - killed, 17 s
   * - M79
     - ``crb_stats_window.sv`` line 213
     - add-to-sub
     - ``stats-test:stats_power_carry``
     - killed, 18 s
   * - M80
     - ``crb_stats.sv`` line 202
     - ge-to-gt
     - ``stats-test:stats_regs``
     - killed, 17 s
   * - M81
     - ``crb_protect.sv`` line 122
     - lt-to-le
     - ``stats-test:prot_power``
     - killed, 18 s
   * - M82
     - ``crb_capture_meas.sv`` line 61
     - ge-to-gt
     - ``tb-test:capture_checks``
     - killed, 25 s
   * - M83
     - ``crb_stats_window.sv`` line 175
     - ge-to-gt
     - ``stats-test:stats_resets``
     - killed, 18 s

Rows M84 to M92 cover the band splitter and the two-band magnitude unit. They
were drawn by ``draw_mutants.py`` with its ``--ranges`` option over the lines
that these units added or changed, and the splitter's files form a unit of
their own whose rows the ``band-unit`` suite must catch. The generated
coefficient package is left out of the draw. The changed lines of the actuator
and its branch offer none of the script's operators (they are selects, port
lists and widths), so they have no row. After the review fixes moved the
carry-save rows into a package function and the rail's adder tree, M84 and M91
name the new lines, and every row was run again with ``run_mutants.py
--only``.

.. list-table:: Rows M84 to M92
   :header-rows: 1
   :widths: 8 40 14 26 12

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M84
     - ``crb_pkg.sv`` line 130 (the shared 3:2 compression)
     - xor-to-or
     - ``dpd-unit``
     - killed
   * - M85
     - ``crb_band_split.sv`` line 62
     - drop-not
     - ``band-unit``
     - killed
   * - M86
     - ``crb_band_rail.sv`` line 107
     - invert-if
     - ``band-unit``
     - killed
   * - M87
     - ``crb_band_split.sv`` line 55
     - drop-not
     - ``band-unit``
     - killed
   * - M88
     - ``crb_band_split.sv`` line 42
     - drop-not
     - ``band-unit``
     - killed
   * - M89
     - ``crb_dpd_mag.sv`` line 86
     - add-to-sub
     - ``dpd-unit``
     - killed
   * - M90
     - ``crb_dpd_mag.sv`` line 57
     - invert-if
     - ``dpd-unit``
     - killed
   * - M91
     - ``crb_band_rail.sv`` line 81
     - add-to-sub
     - ``band-unit``
     - killed
   * - M92
     - ``crb_band_rail.sv`` line 62
     - eq-to-ne
     - ``band-unit``
     - killed

Rows M93 to M100 cover the output clip of the last CFR stage. They were drawn
by ``draw_mutants.py`` with seed ``crabapple-mutants-clip`` and its
``--ranges`` option over ``crb_cfr_clip``, the clip block of
``crb_cfr_stage`` (lines 161 to 297) and the ``CLIP`` parameter line of
``crb_tx_chain``, four rows on control lines and four on datapath lines. The
new lines of ``crb_regs_chain``, ``crb_regs`` and ``crb_dfe_top`` (the ports
and the event register of CRB_CH_CNT_CFR_CLIP) offer none of the script's
operators, so the counter has no row in the register block. M95 builds the
clip into every stage but the last, which leaves the last stage's counter at
zero and changes the chain latency. It must fail clear_race, which reads the
counter of every stage.

The rows were run with ``run_mutants.py --only``, one row at a time with two
compile jobs, on revision ``2a6160d``. ``make cfr-unit`` passed on that
revision first (45 passed, 0 failed, with clip_marker_burst_g2 counted as a
known issue), and the unchanged tree passed each top-level test named in the
tables below (reg_reset_values, clear_race, lut_swap, capture_checks,
axi_bursts and prot_ratio).

.. list-table:: Rows M93 to M100 (revision ``2a6160d``)
   :header-rows: 1
   :widths: 8 40 14 26 12

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M93
     - ``crb_cfr_clip.sv`` line 157
     - invert-if
     - ``cfr-unit``
     - killed, 20 s
   * - M94
     - ``crb_cfr_stage.sv`` line 246
     - false-to-true
     - ``cfr-unit``
     - equivalent, 3,017 s
   * - M95
     - ``crb_tx_chain.sv`` line 155
     - eq-to-ne
     - ``tb-test:clear_race``
     - killed, 91 s
   * - M96
     - ``crb_cfr_stage.sv`` line 195
     - invert-if
     - ``cfr-unit``
     - killed, 20 s
   * - M97
     - ``crb_cfr_stage.sv`` line 236
     - eq-to-ne
     - ``cfr-unit``
     - killed, 20 s
   * - M98
     - ``crb_cfr_stage.sv`` line 218
     - sub-to-add
     - ``cfr-unit``
     - killed, 20 s
   * - M99
     - ``crb_cfr_clip.sv`` line 126
     - sub-to-add
     - ``cfr-unit``
     - killed, 22 s
   * - M100
     - ``crb_cfr_clip.sv`` line 123
     - invert-if
     - ``cfr-unit``
     - killed, 26 s

M96 to M99 are caught by the stage's and the clip's assertions (the threshold
of each beat at the clip, the room of the marker queue and the clipped level
below the threshold), M93, M95 and M100 by the comparison of the output
samples with the model.

M94 sets the bypass flag of the beat leaving the cancellation on a reset or a
flush instead of clearing it, and it survived ``cfr-unit``. The flag differs
only in the first clock after the reset or flush, and the same reset or flush
clears the stage's output valid flag, so the clip's apply input is low in that
clock in both versions. The runner's eqy proof with the stage at its default
parameters would not elaborate the clip block at all. With ``CLIP`` set, eqy
first cut the design at the flag and at the output stream, which leaves the
valid flag free, and reported the partition of the flag as not equivalent. Its
xprop pass also stopped at the seed table of the reciprocal square root. The
row in ``dv/mutants/equivalent.tsv`` therefore builds the stage with
``CLIP=1``, maps memories to logic after prep, and leaves the flag, apply,
out_valid_r and out_stream unmatched, so that both registers fall into the
partition of the clip's apply input. The runner reads these settings from
three optional columns of that file. The proof holds under smtbmc for the
stage with two generators, the configuration of the clip build of
``cfr-unit``, and is not run at the shipped eight. It took 3,017 s of wall
time with two jobs, so the row was run with ``--limit 5400``. The same
configuration with a control fault in that partition (apply taken with the
bypass flag not inverted) fails in the partition of the first lane's apply
input. The proof is longer than the runner's default limit of 1800 s per
step, so ``make mutants`` can stop it at that limit, as it did in the
``.ci/run`` of revisions ``02df3cd`` and ``45365a0``. For that case M94 is
waived in ``dv/mutants/waivers.tsv``, the second of the two waivers the
table allows. With the RAM wrappers blackboxed the proof also holds, but it
took 2,092 s with one job, still above the limit, so the table keeps the proof
of the whole stage.

The clip commits moved the lines of nine rows: M03 (``crb_regs.sv``, now line
273), M07 and M15 (``crb_regs_chain.sv``, lines 182 and 181), M17 and M27
(``crb_cfr_peak_detect.sv``, lines 173 and 135), M73 and M74
(``crb_dfe_top.sv``, lines 282 and 289), and M64 and M75
(``crb_tx_chain.sv``, lines 246 and 148). The band splitter had already moved
the lines of M64 and M75, which the runner then found by their text. Each row
keeps its old and new text and names the line where that text now stands, and
the tables above give the new lines. A check of every row of the table found
its old text at its named line. The nine rows were run again with
``run_mutants.py --only`` on revision ``2a6160d``, in the same run as M93 to
M100.

.. list-table:: Moved rows run again (revision ``2a6160d``)
   :header-rows: 1
   :widths: 8 40 26 26

   * - Row
     - Line
     - Test
     - Result
   * - M03
     - ``crb_regs.sv`` line 273
     - ``tb-test:reg_reset_values``
     - killed, 103 s
   * - M07
     - ``crb_regs_chain.sv`` line 182
     - ``tb-test:reg_reset_values``
     - killed, 96 s
   * - M15
     - ``crb_regs_chain.sv`` line 181
     - ``tb-test`` (failed first in reg_reset_values)
     - killed, 97 s
   * - M17
     - ``crb_cfr_peak_detect.sv`` line 173
     - ``cfr-unit``
     - killed, 20 s
   * - M27
     - ``crb_cfr_peak_detect.sv`` line 135
     - ``cfr-unit``
     - killed, 20 s
   * - M64
     - ``crb_tx_chain.sv`` line 246
     - ``stats-test:prot_ratio``
     - killed, 87 s
   * - M73
     - ``crb_dfe_top.sv`` line 282
     - ``tb-test:lut_swap``
     - killed, 89 s
   * - M74
     - ``crb_dfe_top.sv`` line 289
     - ``tb-test:capture_checks``
     - killed, 99 s
   * - M75
     - ``crb_tx_chain.sv`` line 148
     - ``tb-test:axi_bursts``
     - killed, 101 s

Coverage
--------

The benches of the unit suites (conditioner, DPD, accumulator, solver and CFR stage), the reduced top level and the macro builds of Memory macros are built with Verilator line and user coverage, and ``make test`` runs their suites on those builds, so coverage costs no second build or run. Each model writes its data when its bench ends, and ``make coverage`` merges the data of ``make test`` with ``verilator_coverage`` and checks it. The shipped-size runs and ``cfr-target`` and ``cfr-bound`` have plain builds and add nothing.

A line counts when every coverage point spanning it was reached. Branches are the points whose comment names an if, else, case or conditional arm, which Verilator 5.052 files partly as line points and partly as branch points, so both kinds are read. Points are merged per source location over instances, parameter sets and builds. Exclusions, each with its reason, are in ``dv/coverage/exclusions.txt``: the assertion regions under ``ifndef SYNTHESIS`` and constant functions evaluated at elaboration, the grid's choice of macro among them. The macro grids are measured on the macro builds. They apply to lines and branches, never to cover points.

The cover points are the ``cover property`` statements of the table in Test plan, Cover points. ``make coverage`` fails when a cover point of the RTL is missing from that table or the other way round, when one sits in another module than the table names, and when one was never reached, unless the known-issues list gives it with its reason. It also fails when lines or branches are under 90 %, when a suite failed or left no data, and when a file under ``rtl/`` that holds a module gave no point and is not excluded.

Verilator does not count an arm that leaves a function with ``return``, even when it is taken, so the points of such arms in clamp functions stay missed and the figures are a lower bound.

Adding coverage made the reduced top level a 38 MB C++ model. Its registration calls form one cold function of about 17,000 calls, which g++ took 880 s to compile at -O2 against 17 s at -O0, and its clocked logic formed one function of about 10,500 lines, which g++ had not finished at -O2 after 14 minutes. The builds therefore compile cold code at -O0 and split functions at 1,000 statements. The coverage build of the reduced top level then took 251 s of CPU time, where it had taken about 40 minutes. The counters slow the simulation down: two top-level tests took 23.9 s and 30.2 s of CPU time with coverage against 5.5 s and 6.0 s on a plain build.

The figures below are those of ``make coverage`` in a run of ``.ci/run`` from a fresh clone, over the data that ``make test`` left in the same run, with every suite passing.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - lines of the RTL
     - 90 %
     - 99.1 % (5,360 of 5,407)
   * - branches of the RTL
     - 90 %
     - 98.3 % (1,878 of 1,910)
   * - cover points of the test plan
     - every one
     - 66 of 66

The run was made on revision ``45365a0``. The cover points ``c_reject_overflow``, ``c_synth_waits_swap``, ``c_switch_in_holdoff``, ``c_lead_in_timeout``, ``c_bus_read_in_engine_reset``, ``c_refine_limit`` and ``c_refine_hollow``, which an earlier run missed, are reached by lut_overflow, synth_waits_swap, switch_holdoff, lead_in_timeout, capture_read_reset, align_refine_limit and align_refine_hollow.

Files under 90 % of lines or branches are those whose missed points are arms that end in ``return`` (``crb_align_apply``, ``crb_align_farrow``, ``crb_align_peak``, ``crb_dpd_mag``, ``crb_dpd_sum``), the band rail, whose zero padding of its adder tree is never taken, and ``crb_sat_counter``, whose saturation no simulation reaches.

Continuous integration
----------------------

``.ci/run`` installs what is missing (make, g++, ccache, Python with NumPy) and calls the test command of the README with an empty HOME. Every parallel step takes its width from ``nproc``: the compile jobs of each Verilator build, the test groups of ``make test``, the runs of a suite, the proof suites and their checks, and the mutants.

The test groups start longest first, in the order that the Makefile gives from the group times of a ``make test`` run, and the runs of each top-level list start longest first by the times of dv/tb/test_times.txt, so that ``lead_in_timeout_reset`` (4.2 million clocks) starts with the first runs instead of running alone at the end. A group or a run without a recorded time starts first. The mutant runs keep the order of the lists, because their short tests at the head of a list find most faults. The proof suites of ``make formal`` run side by side, at most ``nproc`` at a time, and divide the cores among their checks, because each check has a wall-clock limit of 600 s that a crowded small machine could exceed.

Each Verilator build writes one C++ file per split (``--output-groups 0``) and compiles only the code that runs every clock at ``-O2``, the constructors and initial code at ``-O0``. ccache is on for every build, with its cache in ``build/ccache`` and paths taken relative to the tree, so the mutant copies reuse every object that their fault does not change. The mutant runner first builds each bench the table needs from an unchanged copy, then starts the top-level rows before the unit rows. A row whose test column names ``suite:test`` runs that test alone, with every seed that its list gives.

The shipped build runs on one simulation thread. Verilator's worker threads wait by spinning while the lockstep model runs on the main thread, so four threads cost many times the CPU time of one on a loaded machine (the smoke test took 44 s of CPU time with four threads and 0.9 s with one).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Wall time
     - Note
   * - ``.ci/run`` from a fresh clone with an empty HOME, all eight cores, revision ``16c8aa7``
     - 24 min 11 s (134 min of CPU time)
     - no other run on the machine
   * - ``.ci/run`` from a fresh clone with an empty HOME, all eight cores, revision ``3ad554a``
     - not finished when the results were written down
     - layout runs shared the machine at load averages of 18 to 30; ``make test`` gave 571 passed and 0 failed, coverage and the proofs passed, and the mutants were still running; an earlier run of the same tests failed only on the former 1,200 s wall-clock limit of lead_in_timeout_reset
   * - ``.ci/run`` from a fresh clone with an empty HOME, all eight cores, revision ``1c48bec``
     - 45 min 20 s (214 min of CPU time)
     - no other run on the machine; every target passed: ``make test`` 669 passed and 0 failed, coverage, 34 proofs and every mutant row; the tests and groups start longest first, and the last test to finish was lead_in_timeout_reset, started first but sharing the cores with the other runs until they ended
   * - ``.ci/run`` from a fresh clone with an empty HOME, all eight cores, revision ``02df3cd``
     - 61 min 54 s (about 255 min of CPU time, the machine's busy time over the run)
     - every target passed: ``make test`` 695 passed and 0 failed, coverage, 34 proofs and all 100 mutant rows (96 killed, 2 equivalent, 2 waived); the last 20 minutes were M94's eqy proof alone on one core until the runner stopped it at 1,800 s, and in those minutes a two-core run of the same tests used two other cores
   * - ``.ci/run`` from a fresh clone with an empty HOME, all eight cores, revision ``45365a0``
     - 70 min 26 s
     - every target passed: ``make test`` 698 passed and 0 failed, coverage, 34 proofs and all 100 mutant rows (96 killed, 2 equivalent, 2 waived); the runner stopped M94's eqy proof at 1,800 s, and a ``make synth`` of two jobs shared the machine for the last 21 minutes, the final mutant rows
   * - ``.ci/run`` from a fresh clone with an empty HOME, two cores (``taskset -c 0,1``), revision ``b97e378`` (the RTL and tests of ``02df3cd``)
     - 114 min 31 s
     - every target passed with the figures of the eight-core run above; lint, elaboration and ``make test`` took 56 min, coverage, the proofs and the mutant rows other than M94 28.5 min, and M94's eqy proof ran alone on one core for the last 29.5 min until the runner stopped it at 1,800 s; the eight-core run used the other cores during its first 22 minutes
   * - ``.ci/run`` from a fresh clone with an empty HOME, six cores (``taskset -c 2-7``), revision ``66d1a1f``
     - 83 min 18 s
     - the two-core run below and equivalence proofs used the other two cores; every target passed: ``make test`` 620 passed and 0 failed, coverage, 28 proofs and all 83 mutant rows (80 killed, 2 equivalent, 1 waived); in the run before it, on revision ``4818e36``, the tests failed only on the 120 s and 180 s wall-clock limits of four new tests, now 600 s to 900 s, and that run was stopped during the mutants
   * - ``.ci/run`` from a fresh clone with an empty HOME, two cores (``taskset -c 0,1``), revision ``66d1a1f``
     - stopped after 65 min
     - 19 suites had passed (291 tests, none failed) and the reduced top-level suite was still running when the run was stopped to give its cores to an equivalence proof, so the released revision is not timed on two cores
   * - ``.ci/run`` from a fresh clone with an empty HOME, two cores (``taskset -c 0,1``), revision ``a72cb94``
     - 64 min 1 s
     - other builds and layout runs shared the machine and were free to use the same two cores; this revision had 77 of the 84 reduced top-level tests and 50 of the 66 mutant rows, which took 280 s and 3.9 min of CPU time more in the eight-core run (``tb-test`` and ``mutants``), so the later revision is expected near 69 min on two cores, not measured

Both runs above include the closed-loop runs on the second seed and through
the Wiener-Hammerstein PA and the four alignment variants. Each closed-loop run is a test group of its own and runs
beside the other groups. Their times were measured on this machine while
other work kept about 20 runnable processes on its eight cores, so the
wall times are four to six times the CPU times and only the CPU times carry
over to CI.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - CPU time, two runs
     - Wall time, loaded machine
     - Suite or group
   * - ``make adapt-target``
     - 297.4 s, 344.6 s
     - 1,327 s, 1,554 s
     - own group
   * - ``make adapt-target-seed2``
     - 303.7 s, 342.1 s
     - 1,362 s, 1,586 s
     - own group
   * - ``make adapt-target-wiener``
     - 293.3 s, 318.3 s
     - 1,069 s, 1,692 s
     - own group
   * - align_frac_sweep_memory
     - 150.5 s, 157.1 s
     - 566 s, 786 s
     - ``tb-test``
   * - align_lag_edges_memory
     - 110.1 s, 111.1 s
     - 482 s, 565 s
     - ``tb-test``
   * - align_gains_memory
     - 55.9 s, 58.9 s
     - 117 s, 327 s
     - ``tb-test``
   * - align_frac_sweep_wiener
     - 153.5 s, 164.6 s
     - 571 s, 843 s
     - ``tb-test``

The additions come to 18 to 19 minutes of CPU time. Both ``.ci/run`` figures above include them.

Not run
-------

Layout (``make pnr``) has routed four of its 61 runs clean from the current netlists, and no parent above them. Gate-level simulation covers 7 unit netlists, four top-level tests of the reduced top's netlist on one seed each, and the reduced top from X in three parts, with the second chain in none. The shipped-size closed loop runs two carrier data seeds through the polynomial PA model and one through the Wiener-Hammerstein PA model, all on one carrier plan and CFR operating point.
