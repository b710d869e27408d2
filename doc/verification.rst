Verification
============

The block is verified against one C++ transaction-level reference model, written from this specification without reference to the RTL. The model predicts every output of the top in every clock, bit for bit: each carrier ``tready``, each DAC beat, every APB and AXI response and the interrupt. A floating-point twin of the upconverter, the CFR, the actuator and the conditioner gives the ideal signals against which the accuracy targets are measured. NumPy writes the OFDM stimulus and measures PAPR, EVM, ACLR and spectra.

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
     - ``crb_cfr_stage`` against the bit-exact stage model, with the output invariant checked in every test
     - stage 0 with 8 generators, stage 2 with 2 generators
   * - CFR chain
     - three stages on the two-carrier OFDM stimulus, against the bit-exact model and the floating-point twin
     - shipped size
   * - DPD actuator
     - ``crb_dpd_actuator`` against its bit-exact model, with a bank signature check of its own
     - 12, 3 and 1 branches
   * - output conditioner
     - ``crb_out_cond`` with ``crb_dac_port`` against their models
     - one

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
     - the bound of the CFR chapter, section Output invariant, checked on every output sample of the CFR stage testbench
   * - Hermitian accumulated matrix
     - not applicable yet, the correlation accumulator is not built

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Requirement or case
     - Test
     - Status
   * - register reset values, access rules, pslverr
     - top: reg_reset_values, reg_access, reg_random, reg_irq
     - passing
   * - AXI bursts of every type and length, every error response
     - top: axi_bursts, axi_errors
     - passing
   * - full reset in mid-traffic, accesses in the first clock after it
     - top: reset_midtraffic; unit: CFR reset_mid_traffic, DPD reset, conditioner reset
     - passing
   * - chain reset of each chain in mid-traffic, other chains untouched, accesses right after it
     - top: chain_reset, chain_reset_plan
     - passing
   * - chain reset keeps the NCO phase relation between chains
     - top: chain_reset_phase
     - passing
   * - upconverter bit-exact at many frequencies and gains
     - top: datapath_single, datapath_multi, datapath_saturate, duc_random
     - passing
   * - images 70 dB and NCO spurs 90 dB below the carrier
     - ``make duc-spectrum`` (RTL capture), ``make duc-tables-check`` (coefficients)
     - passing
   * - carrier plan changed mid-symbol, applied at the next strobe with no gap
     - top: plan_midsymbol, duc_random
     - passing
   * - writes to a locked plan refused until the lock clears
     - top: plan_lock, pulse_race; unit: CFR plan_change_mid_symbol
     - passing
   * - carrier FIFO underflow, jitter within the FIFO depth, strobe off the slot grid
     - top: underflow, jitter_no_underflow, strobe_off_grid
     - passing
   * - CFR taps land on their samples at every window position and sample phase
     - unit: CFR isolated_peaks
     - passing
   * - peak clusters that exceed the pulse generators, every drop counted and logged
     - unit: CFR cluster_drops; top: cfr_active
     - passing
   * - pulse bank swap with no pulse mixing banks, writes refused while locked or draining
     - unit: CFR plan_change_mid_symbol; top: pulse_bank_flip, pulse_race
     - passing
   * - pulse read-back during a sustained cluster, bounded latency
     - unit: CFR shadow_read_in_cluster; top: pulse_readback_busy
     - passing
   * - LUT swap at a marker, no sample sees a mixed bank, branch delays change with the bank
     - unit: DPD random, bank_signature, swap_edges, tap_while_pending; top: lut_swap, swap_race
     - passing
   * - LUT writes refused while a swap is pending
     - unit: DPD pending_refusal; top: axi_errors, swap_race
     - passing
   * - TDD ramps of every length, output exactly zero after each down ramp
     - unit: conditioner ramps, ramp_turns, trip; top: tdd_ramp
     - passing
   * - conditioner settings across their ranges, DAC ``tready`` low
     - unit: conditioner settings, dac_ready; top: out_cond_settings, dac_backpressure
     - passing
   * - two samples per clock per chain over 10^6 clocks with swaps, plan changes and TDD transitions
     - ``make tb-throughput`` (shipped build)
     - passing
   * - crest factor on the two-carrier 256QAM signal
     - ``make cfr-target``
     - missed, see Results
   * - capture with ADC clipping, RF switch moving during capture, all-zero or uplink-only capture reaching the solver
     - planned with the adaptation engine
     - not built
   * - captures at low peak level or with the gate not fully open are rejected
     - planned with the adaptation engine, rules in the adaptation chapter
     - not built
   * - power-ratio protection does not trip at the end of a downlink burst
     - planned with the protection unit, rule in the DPD actuator chapter
     - not built

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 34 22 28 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - samples per clock per chain over 10^6 clocks, shipped build, with swaps, plan changes and TDD transitions
     - exactly 2
     - exactly 2 on all four chains, 4,167,908 DAC beats bit-exact
     - ``tb-throughput``
   * - PAPR at 0.01 % CCDF and CFR-added EVM per carrier
     - 7.5 dB and 2.0 %
     - 7.50 dB and 2.59 % / 2.58 % (missed), ACLR 59.4 dB
     - ``cfr-target``
   * - upconverter images and NCO spurs, RTL output of a 10.1 MHz tone on a 60 MHz NCO
     - 70 dB and 90 dB below the carrier
     - worst image -86.5 dBc, worst other spur -113.5 dBc
     - ``duc-spectrum``
   * - filter images over the whole band and NCO spurs over the frequency words checked, quantized tables
     - 70 dB and 90 dB below the carrier
     - worst image -79.3 dBc, worst NCO spur -102.1 dBc
     - ``duc-tables-check``

The crest-factor target was attempted twice. The first sweep of thresholds, grouping window and windowed pulses reached 2.75 % EVM at 7.5 dB. The second tried least-squares pulse designs, threshold schedules and several hardware variants (an excess scale, more peaks per window, more stages, longer pulses, more generators) in the floating-point twin. The best configuration, a least-squares pulse that keeps the CFR-added ACLR at or above 58 dB, gives 2.59 %. Peak cancellation reaches 2.0 % at 7.5 dB only with a pulse whose out-of-channel energy lowers the ACLR to about 44 dB, which is under the 45 dB limit for the radio, so the target is listed as missed.

Not yet run
-----------

Line and branch coverage, formal proofs and layout are not run yet. The mutant table is run by ``make mutants``.
