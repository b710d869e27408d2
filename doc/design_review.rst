Design review
=============

The architecture was reviewed against the requirements before design work began. Concrete cases were worked through and the budgets recomputed, and every fault that could be shown is listed below with the fix that was taken. A second review against the requirements added cases S1 to S5.

The covering column names each test as ``suite:test``, the suite being the make target that runs it, or names a make target alone. A top-level test runs on every seed that its list gives, and a unit test on every build of its suite. An outcome of pass means that the named tests were run on those builds and seeds and all passed, last in the ``make test`` of revision ``45365a0``. R2 and R10 refer to the figures of the verification chapter.

Faults and fixes
----------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 24 22 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Outcome
   * - R1
     - A peak cannot be confirmed as the largest of its grouping window until up to 16 samples later, and allocation, pulse read, multiply and subtraction add about 18 clocks. With a 48-clock stage delay, tap 0 of the pulse met its sample 10 or more clocks late, and the wait depended on where the peak sat in the window.
     - high
     - Grouping window of 2 to 16 samples. Every peak leaves the detector at the worst-case latency of the window, and its generator is allocated at the fixed clock where playback must start. The stage delay is about 75 clocks, held in a 128 x 64 memory.
     - ``cfr-unit:isolated_peaks`` (windows of 16, 2 and 7 samples, every tap of an isolated peak at every window position and sample phase lands on its sample)
     - pass
   * - R2
     - The crest-factor target sits at the limit of peak cancellation. An ideal three-stage float model gives about 2.5 % EVM at a 7.5 dB threshold and reaches 2.0 % only near 7.8 dB.
     - high
     - The floating-point CFR is built first and a sweep of thresholds, grouping window and pulse chooses the operating point. The target is kept as specified and PAPR and EVM are reported together.
     - ``make cfr-target``, with the sweep of ``make cfr-sweep``
     - target missed, listed in the known issues with its best figures (Verification, section Results)
   * - R3
     - The generator pulse memories are read every clock during a peak cluster, so an AXI read of the pulse region either corrupts a live pulse or waits without bound and stalls every AXI transfer.
     - medium
     - A one-port software copy per stage holds both banks and serves every AXI read. Generator copies are written only, through their write ports.
     - ``cfr-unit:shadow_read_in_cluster`` (reads during a sustained cluster answer with the written word at a fixed latency), ``tb-test:pulse_readback_busy`` (128-beat pulse reads with the generators busy finish in under 192 clocks)
     - pass
   * - R4
     - The LUT synthesizer writes every branch memory each clock for 256 clocks. An AXI read of the same shadow bank in that window takes the port, so one of the two is lost and a wrong bin can go on air.
     - medium
     - Every AXI access to a bank owned by the synthesizer answers SLVERR. A bank owned by software has no other user.
     - ``tb-test:lut_owned`` (AXI reads and writes of an engine-owned LUT bank answer SLVERR, and CRB_CH_SWAP and CRB_CH_DPD_TAP are refused), ``make formal-dpd-bank`` (a bus write lands only with no engine ownership and no swap pending)
     - pass
   * - R5
     - Bank ownership followed the adaptation enable level. Clearing the enable during synthesis handed the bank to software while the synthesizer kept writing, so two writers collided and a mixed table could be swapped in.
     - high
     - Ownership changes only through a handshake. Clearing the enable aborts the iteration and withdraws its swap, and a status bit shows software ownership once the engine has let go of the bank.
     - ``tb-test:enable_clear`` (the enable cleared during synthesis and while the swap is pending, no bank flip after the abort, software writes and swap accepted after the release), ``make formal-adapt-own`` (no write or request unless owned, release only after the withdrawal)
     - pass
   * - R6
     - The plan lock ended at the strobe, but the mixer reads its frequency about 40 clocks later and stage 3 its threshold and pulse bank about 250 clocks later. Writes for the next plan made just after the strobe leaked into the current plan.
     - high
     - The plan stays locked from the arm until its marker has passed the last unit that reads it. Writes and a new arm are refused during the lock, and a status bit shows it.
     - ``tb-test:plan_lock`` and ``tb-test:pulse_race`` (plan and pulse writes throughout the lock and the drain, each answer against the model), ``cfr-unit:plan_change_mid_symbol`` (writes refused from the lock to the end of the drain, old and new pulses land on their own side of the marker)
     - pass
   * - R7
     - A chain reset flushed the ``sym`` markers in flight, so later units never switched and the plan stayed split. A LUT swap requested for a chain held in reset never completed and stalled the round robin.
     - high
     - A chain reset completes every plan flip whose strobe has passed. Armed plans and pending swaps wait for the first strobe after the reset. The sequencer skips a chain in reset and withdraws its swap.
     - ``tb-test:chain_reset_plan`` (chain resets before, at and after the strobe of an armed plan with a swap pending), ``tb-test:chain_reset_swap`` (a chain reset during a pending engine swap, every chain keeps adapting), ``cfr-unit:flush_in_flight_plan``, ``dpd-unit:flush_edges``
     - pass
   * - R8
     - An all-zero or uplink-only capture reached the solver without a flag. Damping turned a zero matrix into a scaled identity with equal pivots, the solver returned zero coefficients, and the all-zero LUT was swapped in and silenced the chain for good.
     - high
     - The solver flags an undamped diagonal or a cross-vector norm under an absolute floor. The alignment engine flags a zero-power gain. The sequencer never swaps in an all-zero coefficient set.
     - ``tb-test:zero_capture`` (all-zero and uplink-only captures with the checks off end as ill-conditioned, with no swap and the bank unchanged), ``solver-unit:zero_matrix``, ``solver-unit:zero_cross``
     - pass
   * - R9
     - With a 1,024-sample ramp the gate would have to start its down ramp 512 clocks before the ``dl`` fall, which it cannot see, so it could not both ramp and be zero while ``dl`` is low.
     - medium
     - The down ramp starts at the ``dl`` fall or at a protection trip and the output is exactly zero from 2^k samples later. A timing block that needs zero at the boundary moves its ``dl`` fall earlier by the ramp length.
     - ``oc-unit:ramps``, ``oc-unit:ramp_turns``, ``tb-test:tdd_ramp`` (the longest zero stretch of every uplink period for ramp codes 0, 1, 3, 6 and 10)
     - pass
   * - R10
     - The full design holds about 3,000 multipliers. Per-landing simulation, mutants and a flattened synthesis of the shipped size do not fit the machine or the CI time.
     - medium
     - Unit and most top-level tests run at reduced parameters. Lint, elaboration, the target measurements and a few top-level tests use the shipped build. Synthesis keeps the hierarchy.
     - ``make test`` (the reduced builds, with ``tb-smoke``, ``stats-smoke``, ``tb-throughput`` and the three closed-loop runs on the shipped build), ``make synth`` (bottom-up, timed unit by unit)
     - see Verification, sections Results and Synthesis and pre-placement timing
   * - S1
     - At light traffic the captured peak amplitude is 0.25 while the mean power still passes its threshold. The fit sees only amplitudes up to 0.25, but the synthesizer evaluates the polynomial up to 1.0, so an error of 0.001 in a seventh-power term becomes a gain error of 0.46 at 0.6. This stays inside Q2.14, no saturation is counted and the table is swapped in.
     - high
     - A capture whose peak amplitude is under a programmed level is rejected. The synthesizer holds each branch polynomial at its value at the fitted peak for all higher entries.
     - ``tb-test:capture_checks`` (a capture under PEAK_MIN is rejected for a low peak). The held entries have no test of their own. The engine-written tables are compared with the model only through the DAC data of the engine tests and of ``make adapt-target``.
     - pass (rejection), held entries not checked on their own
   * - S2
     - The actuator output still depends on the last downlink input sample for up to five samples after it. A protection window that starts in that gap sees zero input power and positive output power, the ratio check trips, and the next downlink goes out without predistortion.
     - medium
     - The input power is delayed to match the actuator's data delay, and the ratio is evaluated only when the window's input power is above a programmed floor.
     - ``stats-test:prot_burst_end`` (every alignment of the burst end against 64- and 256-sample windows, no trip, and at least one trip with the floor at zero)
     - pass
   * - S3
     - Beamformed chains share one NCO frequency. A chain reset cleared that chain's phase accumulators while the others kept advancing, which left it at an arbitrary phase offset that software cannot see or correct.
     - high
     - The NCO phase accumulators are not cleared by a chain reset. They keep advancing with those of the other chains, and only the full reset clears them.
     - ``tb-test:chain_reset_phase`` (two chains with one plan and one input are equal again after chain resets of one of them)
     - pass
   * - S4
     - A LUT is valid only for the branch delays it was computed for, but a swap flipped only the table. Samples between a delay write and the swap used a table with the wrong delays for up to a symbol.
     - high
     - The branch delays are held in shadow and active sets and change together with the LUT bank at the swap marker. The adaptation engine copies its basis table at capture start and uses that copy for the whole iteration.
     - ``dpd-unit:tap_while_pending``, ``dpd-unit:swap_edges``, ``tb-test:lut_swap`` (new branch delays swapped under traffic), ``tb-test:basis_midway`` (a basis-table write during an iteration takes effect at the next)
     - pass
   * - S5
     - A protection trip during a capture closes the gate part way through the gain estimation window while every rejection check still passes. The loop gain is underestimated, and the accepted table transmits about 2.7 dB low until another iteration succeeds.
     - high
     - The conditioner reports whether its gate is fully open, and the adaptation engine rejects a capture during which the gate was not fully open at any time, including the observation delay.
     - ``tb-test:capture_checks`` (a capture during which the gate closes is rejected for the gate)
     - pass

Concurrent dual-band DPD
------------------------

The plan for concurrent dual-band DPD was reviewed against the requirements in the same way before its design began, and each fault below was fixed in the plan. D2 and D3 concern two-band adaptation, which is not built yet (known issues), so they have no covering test. The outcomes of D1, D4 and D5 are those of the tests named, run in the ``make test`` of revision ``45365a0``.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 24 22 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Outcome
   * - D1
     - A band mode switched at a plan strobe while the branch routing changed at a LUT swap. A chain on one-band tables under engine ownership that was given a two-band plan sent band B only as the splitter's leakage, because every branch still read one band, and software could not pair a swap with the plan while the engine owned the bank. The reverse change applied one band's tables to the whole composite.
     - high
     - No band mode. The splitter always runs, and each branch's signal source and index source are fields of its branch settings, held in the shadow and active sets and changed only with the LUT bank at the swap beat. One-band tables use u and the magnitude of u and give the release 1.0 output.
     - ``tb-test:dualband_swap_plan`` (software and engine swaps between one-band and two-band tables with a plan change at the same strobe, both halves on air in every block), ``tb-throughput:throughput_dualband``
     - pass
   * - D2
     - Alignment on the total signals fails for bands at ±fs/4. The correlation magnitude is modulated at the band spacing, so the lags either side of the peak say nothing about the fractional delay, and a cubic fractional delay droops 1 to 3 dB at a quarter of the sample rate.
     - high
     - A two-band iteration splits the observation, mixes each band to baseband, takes the coarse lag and the parabola on the sum of the per-band correlation magnitudes, applies the fractional delay at baseband and estimates gain and quality per band.
     - none yet, two-band adaptation is not built
     - open
   * - D3
     - With one band's carriers off, total power and the largest diagonal still pass, damping lifts the idle band's pivots and its block exponents scale noise until its tables saturate, so iterations are rejected under a misleading reason.
     - medium
     - Power, alignment quality and the ill-conditioning floors are tested per band, and a two-band iteration with a band under its threshold is rejected as low power.
     - none yet, two-band adaptation is not built
     - open
   * - D4
     - An antisymmetric filter with every other tap zero has an odd delay (21 samples for 43 taps), so the through path would move ``sym`` and ``dl`` from ``sample[0]`` to ``sample[1]`` and every flip and ramp after it would land one sample off.
     - low
     - The splitter delays whole beats (18 clocks), so every marker stays on the sample it came with. The one-lane splitter of the engine pads to an even number of samples too.
     - ``tb-test:dualband_markers`` (swaps and downlink ramps at the DAC on the marked sample at L = 314, ``make test`` of revision ``45365a0``), ``band-unit`` (marker and sample delay at one and two lanes)
     - pass
   * - D5
     - Holding only the other band 60 dB down allows about 11 taps, whose transitions of about ±134 MHz cover the adjacent channels that each band's correction must reach.
     - low
     - The rule is 60 dB outside guard bands of ±34.32 MHz around 0 and ±fs/2, met with 43 taps.
     - ``tables-check`` (the generator's response of the rounded coefficients), ``band-unit`` (tone sweep through the RTL), ``model-test`` (floating-point twin), ``tb-test:dualband_split_response`` (tones at the DAC)
     - pass

Faults found after release
--------------------------

These faults were found after release by tests against the requirements. The outcome of each is that of the named tests in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 24 22 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Outcome
   * - F1
     - The last CFR stage left samples above its threshold with no dropped peak counted. Peak cancellation brings only the peak point down to the threshold, so shoulders of allocated peaks, the other candidates of a grouping window and regrowth from neighbouring pulses passed on above it. A top-level test with one carrier and thresholds of 9500, 9000 and 8500 found 15 of them at the DAC port, up to 436 LSB (5.1 %) over 8500, the crest-factor run found 159, up to 627 LSB over, and a reduced-build test with both carriers at a power that makes the generators drop peaks found 15 and 30 at seeds 1 and 2 that no counted, dropped peak covered (revision ``478b639``). A build of the CFR stage bench without the clip flagged 5,592 such samples and failed 21 of its 26 tests.
     - high
     - The last stage clips its output to its threshold. A sample whose power is above T^2 is scaled by T / \|y\| less a margin that keeps every clipped sample under the threshold, and each clipped sample counts in CRB_CH_CNT_CFR_CLIP. The clip adds 13 clocks, so the last stage takes 89 clocks and the latency from strobe to DAC port is 314.
     - ``cfr-unit`` (the clip build judges the invariant on every valid sample of every test, with clip_threshold_edges, clip_full_scale, clip_power_edges, clip_bypass, clip_plan_marker, clip_close_markers, clip_markers_lock_spacing, clip_flush and clip_dense_drops), ``cfr-target`` and ``cfr-bound`` (every valid sample of the last stage judged), ``tb-smoke:shipped_cfr_clip`` and ``tb-test:cfr_clip_drops`` (every DAC sample within 8500 + 1 LSB unless a counted, dropped peak lies within 64 samples, the counter equal to the model's), ``model-test`` (clip arithmetic, clip stage, twin and counter)
     - pass (``make test`` of revision ``45365a0``). ``cfr-unit:clip_marker_burst_g2`` (four markers 20 clocks apart, outside the two-marker limit of the CFR chapter) fails and is listed as a known issue
