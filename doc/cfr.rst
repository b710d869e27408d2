Crest factor reduction
======================

Each chain reduces its crest factor in ``NUM_STAGES`` peak cancellation stages
(``crb_cfr_stage``), one after the other. A stage finds the peaks of its own
input that exceed its threshold, computes for each peak the complex excess
over the threshold, and subtracts a scaled and rotated copy of a 128-tap
cancellation pulse, centred on the peak, from a delayed copy of the input.
Up to ``NUM_GENERATORS`` pulses (1 to 8) can be played at once. A peak that
finds every pulse generator busy is dropped, counted and reported.

The stage is built from the peak detector (``crb_cfr_peak_detect``, with the
interpolator ``crb_cfr_halfband``, the excess unit ``crb_cfr_excess`` and the
reciprocal square root ``crb_cfr_rsqrt``), the cancellation
(``crb_cfr_cancel``, with one ``crb_cfr_pulse_gen`` per generator) and the
pulse memory port (``crb_cfr_mem_port``). The last stage of a chain is built
with ``CLIP`` = 1 and also clips its output to its threshold
(``crb_cfr_clip``, see Output clip), so the output of the CFR never exceeds
the last stage's threshold. The stage has a fixed latency of ``LATENCY``
clocks from ``i_stream`` to ``o_stream`` in every mode, 76 without the clip
and 89 with it.

Notation
--------

A beat is the content of the stream in one clock. Beat ``t`` is the beat that
is on ``i_stream`` in clock ``t``, and it leaves on ``o_stream`` in clock
``t`` + ``LATENCY`` with its ``valid``, ``sym``, ``flip`` and ``dl`` unchanged. Sample
``2t`` is ``sample[0]`` of beat ``t`` and sample ``2t + 1`` is ``sample[1]``.
A beat whose ``valid`` is low, and every beat that is on ``i_stream`` in a
clock where ``i_flush`` is high, has zero samples for every purpose below.

Integers are written in two's complement. ``x >> n`` on a signed value is an
arithmetic shift. ``round(v, n)`` is ``(v + 2^(n-1)) >> n`` and ``sat16(v)``
clamps ``v`` to -32768 to 32767. Samples, pulse taps and the excess are
signed Q1.15 for I and Q. The threshold ``T`` is unsigned Q1.15 (0 to 65535,
0 to 1.99997).

Peak detection
--------------

Interpolation
~~~~~~~~~~~~~

The detector doubles the sample rate with a fixed six-tap half-band, so it
examines four points per beat. Point ``j`` is sample ``x[j/2]`` for even
``j``, and for odd ``j`` it is the midpoint between ``x[n]`` and ``x[n+1]``,
``n = (j-1)/2``, computed for I and Q alike as

``m = sat16((150 s0 - 25 s1 + 3 s2 + 128) >> 8)``

with ``s0 = x[n] + x[n+1]``, ``s1 = x[n-1] + x[n+2]`` and
``s2 = x[n-2] + x[n+3]``. The coefficients are 3/256, -25/256 and 150/256
(the six-point Lagrange midpoint). Beat ``t`` holds points ``4t`` to
``4t + 3``, that is ``x[2t]``, ``m(2t + 1/2)``, ``x[2t+1]`` and
``m(2t + 3/2)``.

Power and candidates
~~~~~~~~~~~~~~~~~~~~

The power of point ``j`` is ``P[j] = I^2 + Q^2``, an unsigned 32-bit integer
(Q2.30), and the power threshold is ``T^2`` (32 bits). Point ``j`` is a
candidate when

* its beat has ``valid`` high and ``bypass`` low (see Configuration),
* ``P[j] > T^2``,
* ``P[j] >= P[j-1]`` and ``P[j] > P[j+1]``.

On a plateau the last point of the plateau can therefore be a candidate. Two
adjacent points are never both candidates. ``P[j-1]`` and ``P[j+1]`` are taken
from the neighbouring beats whatever their ``valid`` (a point of an invalid
beat is computed from its zero samples, so a midpoint beside a valid sample
need not be zero).

Every beat is compared with the active threshold. The beat that carries
``sym`` and ``flip`` both high and every later beat are compared with the new
threshold (see Plan changes).

Grouping
~~~~~~~~

Candidates are grouped in windows. The window length ``W`` is
``i_cfg.window`` clamped to 2 to 16 (0 and 1 act as 2, 17 to 31 act as 16). A
window is opened by a candidate while no window is open, and the value of
``W`` is the one carried by the beat of that candidate. With the opening
candidate at point ``a = 4t_a + k_a`` (``k_a`` 0 to 3), the window closes at
the end of beat

``t_close = t_a + ((k_a + 2W - 1) >> 2)``

so it holds the ``2W`` points from ``a`` on, extended to the end of the beat
that contains the last of them. Every candidate in beats ``t_a`` to
``t_close`` belongs to the window, and a new window can open in beat
``t_close + 1`` at the earliest. Windows are counted in beats, whatever their
``valid``.

Each window yields exactly one peak, its candidate with the largest ``P``. On
a tie the earlier candidate wins. The peak's centre is the sample
``c = floor(j/2)``, which is the sample itself for an even point and the
earlier neighbour for a midpoint. The excess uses the value of point ``j``
itself. Because windows never share a beat, at most one peak has its centre in
any beat.

Excess
~~~~~~

For a peak with point value ``(I, Q)``, power ``P`` and the threshold ``T``
that its beat was compared with, the excess is ``a = x_p (1 - T/|x_p|)``,
computed exactly as below. All values are unsigned unless stated.

.. list-table:: Excess computation
   :header-rows: 1
   :widths: 8 44 48

   * - Step
     - Value
     - Meaning
   * - 1
     - ``e = clz32(P) >> 1`` (0 to 15), ``M = P << 2e`` (32 bits)
     - normalization, ``M`` at least 2^30
   * - 2
     - ``idx = M >> 24`` (64 to 255), ``m16 = M >> 16``
     - table index and Q2.14 mantissa
   * - 3
     - ``y0 = SEED[idx] = floor(2^15 / sqrt((idx + 0.5) / 64) + 0.5)``
     - seed, Q1.15
   * - 4
     - ``u = (y0 * y0) >> 15``
     - Q1.15
   * - 5
     - ``v = m16 * u``
     - Q3.29, 32 bits
   * - 6
     - ``w16 = (3 * 2^29 - v) >> 15``, 0 if the difference is negative
     - Q2.14
   * - 7
     - ``y1 = (y0 * w16) >> 15``
     - ``2^15 / sqrt(M / 2^30)`` within 3 LSB, Q1.15
   * - 8
     - ``Z = T * y1``, ``Zs = Z << e`` (47 bits)
     - ``T / |x_p|`` scaled by 2^30
   * - 9
     - ``G = 2^30 - Zs`` if ``Zs < 2^30``, else 0, and
       ``g15 = min(32767, G >> 15)``
     - ``1 - T/|x_p|``, Q0.15, 0 to 32767
   * - 10
     - ``a_i = round(I * g15, 15)``, ``a_q = round(Q * g15, 15)`` (signed)
     - excess, Q1.15, never saturates
   * - 11
     - ``mag = min(65535, round(m16 * y1, 14 + e))``
     - ``|x_p|``, unsigned Q1.15

``SEED`` is the table generated by ``dv/scripts/gen_rsqrt_seed.py``
(entries below 64 are never used). Steps 4 to 7 are one Newton step for
``1/sqrt``. ``mag`` is used only by the drop record.

Allocation
----------

The peak with centre sample ``c`` in beat ``t_c`` leaves the detector in clock
``t_c`` + 33 whatever its place in its window, and is allocated in that clock
to the lowest-numbered free generator. Generator ``g`` allocated to a peak in
beat ``t_c`` is free again for a peak in beat ``t_c`` + 64 if ``c`` is even and
``t_c`` + 65 if ``c`` is odd. If no generator is free the peak is dropped.
Every peak counts in ``o_peak_det``, and a dropped peak also counts in
``o_peak_drop`` and writes a drop record (see Events).

Pulse generators
----------------

A generator plays ``a * p[k]`` for ``k`` = 0 to 127, where ``p`` is the pulse
in the bank that the generator latched at allocation. Tap 64 falls on the
centre sample and tap ``k`` on sample ``c - 64 + k``, so an even centre covers
beats ``t_c - 32`` to ``t_c + 31`` and an odd centre beats ``t_c - 32`` to
``t_c + 32``. The contribution of tap ``k`` is the exact complex product

``r = a_i p_i - a_q p_q``, ``q = a_i p_q + a_q p_i``

(33 bits, Q3.30), with no rounding.

Cancellation and output
-----------------------

For every sample ``n`` the stage adds the contributions of all pulses that
cover it into ``S`` (36 bits, Q6.30) and outputs, for I and for Q,

``y[n] = sat16(((x[n] << 15) + 2^14 - S) >> 15)``

where ``x[n]`` is the input sample. A sample saturates when either component
is clamped. A beat with ``valid`` low leaves with zero samples, and a beat
with ``bypass`` set leaves with its input samples unchanged and never
saturates. Pulses of peaks from other beats still cover a bypassed beat's
neighbours in the normal way.

Pulse memories and banks
------------------------

Every stage holds two pulse banks of 128 taps. Bank 0 is active after reset.
``o_bank`` gives the active bank, and the other bank is the shadow bank, the
only one software can reach.

Each generator owns a 128 x 64 ``crb_ram_1r1w`` copy of both banks. Word
``64b + j`` of bank ``b`` holds tap ``2j`` in bits 31:0 and tap ``2j + 1`` in
bits 63:32, each as {Q[31:16], I[15:0]}. The read port belongs to the
generator alone. The stage also keeps a 256 x 32 ``crb_ram_1rw`` software copy
with tap ``k`` of bank ``b`` at word ``128b + k``. The memories are not reset,
so both banks must be written before a generator plays from them.

Memory bus
~~~~~~~~~~

``i_mem_req.addr[6:0]`` is the tap of the shadow bank, and the upper address
bits are ignored. The shadow bank of a request is the bank that is not active
in the request clock, also when the bank flips at the end of that clock. The response is on ``o_mem_rsp`` exactly four clocks after
the request, for reads and writes.

.. list-table:: Memory requests
   :header-rows: 1
   :widths: 20 80

   * - Request
     - Outcome
   * - read
     - ``rdata`` is the software copy word of the tap in the shadow bank, and
       ``err`` is 0.
   * - write while ``i_plan_lock`` or ``o_draining`` is high in the request
       clock
     - ``err`` is 1, ``rdata`` is 0 and nothing is written.
   * - any other write
     - The software copy and every generator copy of the shadow bank take the
       word (one half of the generator word, by the write mask). ``err`` and
       ``rdata`` are 0.

Bank switch
~~~~~~~~~~~

A generator latches the active bank when it is allocated and plays its whole
pulse from it. The active bank flips for the peak of the beat that carries
``sym`` and ``flip`` both high: that peak and every later one use the new
bank, and every earlier peak keeps the old one. ``o_bank`` shows the new bank
from clock ``t_m`` + 34 on, for a marker in beat ``t_m``.

``o_draining`` is high in every clock in which a generator still plays a
pulse from the bank that is not active, and writes are refused while it is
high. A generator allocated in clock ``s`` plays in clocks ``s + 1`` to
``s + 64`` for an even centre and ``s + 1`` to ``s + 65`` for an odd one.

Plan changes
------------

The threshold ``i_thresh`` and the pulse bank belong to the carrier plan. The
stage copies ``i_thresh`` into its active threshold where the marker beat
reaches the power comparison, so the marker beat is the first beat compared
with the new threshold. The bank flips as above. ``o_plan_done`` is high for
one clock, ``t_m`` + 34, after the marker has passed the bank flip, which is
the last point of the stage that reads the plan.

In every clock in which ``i_flush`` and ``i_plan_inflight`` are both high, the
stage copies ``i_thresh`` into the active threshold, and it flips the bank at
once if the bank has not flipped since ``i_plan_inflight`` rose.
``o_plan_done`` does not pulse for such a flip.

Configuration
-------------

``i_cfg`` is not part of the plan. Each beat takes ``i_cfg.bypass`` and
``i_cfg.window`` as they are in its own clock on ``i_stream``. The window
matters only for a beat that opens a window, and bypass acts on the beat that
carries it, both for detection and for the output.

Flush and reset
---------------

``i_rst_n`` low resets everything below and also sets bank 0 active and the
active threshold to 0xFFFF. In every clock in which ``i_flush`` is high the
stage

* takes the input beat as invalid with zero samples and no markers,
* makes every beat in flight invalid, that is every beat that arrived in
  clocks ``f`` - ``LATENCY`` + 1 to ``f`` for a flush in clock ``f``, so ``o_stream`` is
  invalid, with zero samples and no markers, from clock ``f`` + 1 until the
  first beat that arrives after the flush leaves,
* sets the samples that the interpolator holds to zero, so beats that arrived
  up to clock ``f`` are zero for the interpolation of every later beat,
* closes any open window and forgets every candidate and peak in flight, so
  no peak centred in a beat that arrived in clocks ``f`` - 33 to ``f`` is
  allocated, dropped or counted,
* stops every generator,
* sets the sample index to zero.

The flush also removes the plan marker of every beat in flight, and the flip
described under Plan changes takes its place. Memory contents, the active bank
and threshold (apart from that flip) and the configuration survive a flush, and
the memory bus answers during a flush as at any other time.

Events and drop record
----------------------

.. list-table:: Event outputs
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Meaning
   * - ``o_sat``
     - number of saturated samples (0 to 2) of the beat on ``o_stream``
   * - ``o_clip``
     - number of clipped samples (0 to 2) of the beat on ``o_stream``, always
       0 without the clip
   * - ``o_peak_det``
     - 1 in clock ``t_c`` + 34 for every peak, allocated or dropped
   * - ``o_peak_drop``
     - 1 in clock ``t_c`` + 34 for a dropped peak
   * - ``o_drop_valid``, ``o_drop_rec``
     - the record of that dropped peak, in the same clock

The sample index of sample ``n`` counts the valid samples that the stage
received since the end of the last reset or flush, starting at 0, modulo
2^32. Every stage counts the same valid samples, so a sample has the same
index in every stage.

.. list-table:: Drop record
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``index``
     - sample index of the peak's centre sample
   * - ``stage``
     - the stage number ``STAGE``
   * - ``magnitude``
     - ``mag`` of the peak, the magnitude of its point value in unsigned Q1.15

Output clip
-----------

Peak cancellation scales each pulse so that the peak point itself comes down
to the threshold. The shoulders of a peak, candidates that grouping leaves
alone, regrowth from neighbouring pulses and dropped peaks can still leave a
stage above its threshold. An earlier stage passes them on to the next one,
which takes them as peaks. The last stage has no such successor, so it clips
its own output (``CLIP`` = 1). The clip acts on the output ``y[n]`` of
Cancellation and output and is the only difference between the two builds of
the stage.

A valid sample whose beat has ``bypass`` low, with ``P = I^2 + Q^2`` and the
threshold ``T`` that its beat was compared with, passes unchanged when
``P <= T^2``. Otherwise it is clipped as below and counts in ``o_clip``.
Beats with ``bypass`` set and invalid beats are never clipped.

.. list-table:: Clip computation
   :header-rows: 1
   :widths: 8 44 48

   * - Step
     - Value
     - Meaning
   * - 1
     - steps 1 to 7 of the excess on ``P``, giving ``y1`` and ``e``
     - ``2^30 / sqrt(M)``, Q1.15
   * - 2
     - ``Z = T * y1``, ``Zs = Z << e`` (47 bits)
     - ``T / |y|`` scaled by 2^30
   * - 3
     - ``h = min(32767, Zs >> 15) - 3``, and 0 if that is negative
     - ``T / |y|`` less a margin, Q0.15
   * - 4
     - ``I' = trunc(I * h, 15)``, ``Q' = trunc(Q * h, 15)``, where
       ``trunc(v, n)`` drops the ``n`` low bits of ``v`` towards zero
     - clipped sample

Step 7 of the excess gives ``y1`` at most a relative 6.4e-5 above
``2^30 / sqrt(M)`` for every ``M`` that shares its ``m16``, so ``Zs >> 15``
is less than 2.09 above ``2^15 T / |y|`` and the margin of 3 keeps ``h``
below it. Truncation towards zero only lowers each component, so a clipped
sample always has ``I'^2 + Q'^2 < T^2``, or is zero for a threshold of 0,
which clips every nonzero sample. It lies at most about 10 LSB under ``T``.
A threshold of 46341 or more clips nothing.

The clip has a fixed latency of 13 clocks. Saturation is decided before the
clip, so a sample can count in both ``o_sat`` and ``o_clip``. The stage
holds the thresholds of up to two plan markers between its power comparison
and its clip. The plan lock keeps markers far more than 32 clocks apart, also
with a single stage, so the two entries are never exceeded.

Output invariant
----------------

The stage accounts for every candidate. Each candidate belongs to exactly one
window, and each window gives exactly one peak, which counts in
``o_peak_det`` and is either allocated or dropped with a drop record.

Every valid output sample of the last stage whose beat has ``bypass`` low
satisfies ``I^2 + Q^2 <= T^2`` for the threshold ``T`` of its beat. The
requirement allows a sample above the threshold at a counted, dropped peak.
The clip removes those too, and the peak is still counted and recorded. The
testbenches judge the invariant with a tolerance of one LSB of magnitude
(``sqrt(I^2 + Q^2) <= T + 1``). A sample over that tolerance passes only when
a dropped peak of any stage, counted in ``o_peak_drop``, has its centre
within 64 samples of it, and it is reported with that peak.

Samples of a stage without the clip, and the samples of the last stage
before its clip, obey a looser bound. In the bound below, magnitudes are
real values in full-scale units, ``T`` is the threshold that the beat of
sample ``n`` was compared with, and pulse ``i`` has the excess ``a_i``, the
centre sample ``c_i`` and the played bank ``p_i``. The pulse covers ``n``
when ``k_i = n - c_i + 64`` is 0 to 127. A peak point is the centre sample of
an allocated peak whose point ``j`` is even, so the point is the sample
itself. The regrowth of sample ``n`` is

``E[n] = sum of |a_i| * |p_i[k_i]| over the pulses that cover n``

leaving out, at a peak point, the pulse of that peak. For a beat with
``bypass`` set, ``E[n]`` is 0.

.. list-table:: Output bound before the clip
   :header-rows: 1
   :widths: 30 70

   * - Sample
     - Bound on ``|y[n]|``
   * - peak point, with excess ``a`` and bank ``p``
     - ``(1 + 2^-13) T / 2^15 + |a| * |1 - p[64]| + E[n] + 3 * 2^-15``
   * - every other valid sample
     - ``max(T / 2^15, |x[n]|) + E[n] + 2^-15``

The bound is a check of the arithmetic, and it is not the invariant. The
second row holds by construction, because the output is ``x[n]`` minus the
exact pulse contributions, rounded once. The first row holds because the
excess brings the peak point itself down to the threshold. Over all 49,152
values of ``m16``, step 7 of the excess gives ``y1`` within a relative
6.4e-5 above and 8.7e-5 below ``2^30 / sqrt(M)`` (test ``rsqrt_accuracy`` of
``make cfr-unit``). The truncation to ``g15``, the rounding of the excess
and the output rounding are covered by the constant of 3 LSB.

Latency and timing summary
--------------------------

.. list-table:: Fixed timing, for a beat ``t`` on ``i_stream`` in clock ``t``
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Clock
   * - beat ``t`` on ``o_stream``
     - ``t`` + 76, or ``t`` + 89 with the clip
   * - peak centred in beat ``t`` allocated or dropped
     - ``t`` + 33
   * - ``o_peak_det``, ``o_peak_drop``, drop record for that peak
     - ``t`` + 34
   * - ``o_bank`` change and ``o_plan_done`` for a marker in beat ``t``
     - ``t`` + 34
   * - memory response to a request in clock ``t``
     - ``t`` + 4

Ports
-----

.. list-table:: Ports of crb_cfr_stage
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_flush``
     - in
     - logic
     - chain reset
   * - ``i_stream``, ``o_stream``
     - in, out
     - ``crb_stream_t``
     - samples and markers
   * - ``i_thresh``
     - in
     - 16 bits
     - threshold of the plan shadow
   * - ``i_cfg``
     - in
     - ``crb_cfr_cfg_t``
     - window and bypass
   * - ``i_plan_inflight``, ``i_plan_lock``
     - in
     - logic
     - plan state from the register file
   * - ``o_plan_done``
     - out
     - logic
     - marker passed the bank flip
   * - ``i_mem_req``, ``o_mem_rsp``
     - in, out
     - ``crb_mem_req_t``, ``crb_mem_rsp_t``
     - pulse shadow bank access
   * - ``o_bank``, ``o_draining``
     - out
     - logic
     - active bank, old bank still playing
   * - ``o_sat``, ``o_clip``, ``o_peak_det``, ``o_peak_drop``
     - out
     - ``crb_event_t``
     - event counts
   * - ``o_drop_valid``, ``o_drop_rec``
     - out
     - logic, ``crb_drop_rec_t``
     - drop record

Parameters are ``STAGE`` (0 to 2), written into the drop record,
``NUM_GENERATORS`` (1 to 8) and ``CLIP`` (0 or 1), set for the last stage of
the chain only.

Crest-factor results
--------------------

The requirement asks for a PAPR of at most 7.5 dB at 0.01 % CCDF with a
CFR-added EVM of at most 2.0 % rms per carrier on a two-carrier 100 + 100 MHz
NR signal with 256QAM. The stimulus of ``gen_ofdm.py`` places the two carriers
at -50.01 and +50.01 MHz, each with 3276 subcarriers of 30 kHz. It uses seed
20261220 and two slots (28 symbols, 737,280 samples at 737.28 Msps) at an rms
level 15 dB below full scale, and its own PAPR is 9.65 dB. ``make cfr-target``
and ``make cfr-sweep`` run on this same record.

Measurement
~~~~~~~~~~~

The PAPR is the 1 - 10^-4 quantile of the sample power over the whole record,
cyclic prefixes included, divided by the mean power. It is taken on the
737.28 Msps samples with no further interpolation. The carriers span
198.3 MHz, so the sample rate is 3.7 times the occupied span.

The EVM of a carrier is taken in the FFT window of every symbol (the useful
part, without the cyclic prefix). Each of the 3276 occupied subcarriers is
equalized with one least-squares complex gain over all 28 symbols and compared
with its transmitted 256QAM value. The CFR-added ACLR is the power of the
weaker carrier against the stronger of the two 100 MHz adjacent channels
outside the outer carriers, in the same FFT windows. The 16-bit stimulus
alone has 0.004 % EVM and 88.8 dB ACLR.

Peak cancellation
~~~~~~~~~~~~~~~~~

Every pulse below is the least-squares design of ``gen_cfr_pulse.py`` for the
carrier plan. With the centre tap held at 1.0, it has the least spectral
energy weighted by 1 over the occupied 98.28 MHz of each carrier, by 0 over
the guard bands inside the two channels and by the out-of-channel weight
``w`` everywhere else. A lower ``w`` moves more of the cancellation noise out
of the channels, where it costs no EVM but lowers the ACLR.
``make cfr-sweep`` runs the floating-point twin with eight generators, a
window of 16 and ``w`` from 3.5 to 30, over the threshold schedule (last
stage 7.41 to 7.47 dB over the input rms, steps of 0 to 0.1 dB between
stages, the first stage optionally 0.4 dB higher). It also runs a window of 8
and Kaiser-windowed pulses. For each ACLR floor the table gives, among all of
its points with eight generators, the one with the lowest EVM whose PAPR is
at most 7.5 dB and whose CFR-added ACLR is at or above the floor. The 58 dB
floor keeps the CFR noise 10 dB under the 48 dBc linearization target, and
its point is the operating point of ``make cfr-target``.

.. list-table:: Peak cancellation at PAPR 7.5 dB
   :header-rows: 1
   :widths: 16 10 22 12 12 16 12

   * - ACLR floor
     - ``w``
     - Thresholds (dB over rms)
     - PAPR (dB)
     - PAPR at 4x (dB)
     - EVM per carrier (%)
     - ACLR (dB)
   * - 58 dB, RTL (``cfr-target``)
     - 25
     - 7.95, 7.50, 7.45
     - 7.49
     - not measured
     - 2.59 / 2.58
     - 59.3
   * - 58 dB, twin
     - 25
     - 7.95, 7.50, 7.45
     - 7.50
     - 7.55
     - 2.59 / 2.58
     - 59.4
   * - 55 dB, twin
     - 14
     - 7.85, 7.45, 7.45
     - 7.49
     - 7.54
     - 2.48 / 2.48
     - 55.1
   * - 50 dB, twin
     - 7
     - 7.83, 7.43, 7.43
     - 7.49
     - 7.53
     - 2.31 / 2.31
     - 50.1
   * - 45 dB, twin
     - 3.5
     - 7.45, 7.45, 7.45
     - 7.48
     - 7.54
     - 2.07 / 2.06
     - 45.4

Every point of the table has a window of 16 and drops no peak. The PAPR at
4x is measured on the output interpolated by four through a zero-padded FFT
of the whole record and is given for comparison only. The RTL row includes
the output clip of the last stage, which acts on 498 of the 737,284 output
samples. The twin rows were measured with a twin whose last stage did not
clip, and ``make cfr-sweep`` has not been run again since.

In-band references
~~~~~~~~~~~~~~~~~~

Three references in the floating-point twin (``cfr_reference.py``, run by
``make cfr-sweep``) show how far a CFR can go when its correction, the output
minus the input, stays on the occupied subcarriers of each carrier. They work
on the useful part of every symbol and rebuild each cyclic prefix from it, so
the output is again a CP-OFDM signal and the prefix samples obey the same
limit as the samples they copy.

Clip and filter
  Every sample is clipped to the threshold magnitude. The clipping noise of
  each symbol is transformed, every bin outside the occupied subcarriers is
  set to zero, and the rest is added back. There is no pulse, window or
  generator limit. The passes repeat until the PAPR improves by less than
  0.0001 dB from one pass to the next.

Least noise
  The correction of least energy that keeps every sample at or under the
  threshold. It is found with Dykstra's alternating projection between the
  peak-limited signals and the input plus an occupied-subcarrier correction,
  which converges to the point of both sets closest to the input. It stops
  when no sample is more than a relative 10^-4 (0.0009 dB) over the
  threshold.

Least noise with allowance
  As above, but the largest input samples are left free, as many as the
  0.01 % level allows (73 samples, prefix copies counted). The free samples
  are chosen by size only, so this figure is not shown to be the least.

The threshold of each reference is found by eight bisection steps between 7.3
and 7.6 dB over the input rms, as the highest whose 16-bit output has a PAPR
of at most 7.5 dB.

.. list-table:: In-band references at PAPR 7.5 dB (``make cfr-sweep``)
   :header-rows: 1
   :widths: 24 12 16 10 12 16 10

   * - Reference
     - Threshold (dB)
     - Convergence
     - PAPR (dB)
     - PAPR at 4x (dB)
     - EVM per carrier (%)
     - ACLR (dB)
   * - clip and filter
     - 7.4570
     - 27 passes, last 0.00009 dB
     - 7.50
     - 7.70
     - 2.63 / 2.62
     - 85.8
   * - least noise
     - 7.4582
     - 168 iterations
     - 7.50
     - 7.72
     - 2.61 / 2.60
     - 85.8
   * - least noise with allowance
     - 7.4605
     - 158 iterations
     - 7.50
     - 8.21
     - 2.36 / 2.36
     - 85.8
   * - clip and filter over the whole channel width
     - 7.4582
     - 27 passes, last 0.00007 dB
     - 7.50
     - 7.70
     - 2.58 / 2.58
     - 85.8

The correction of every in-band reference, in floating point before the
16-bit rounding, has -327.7 dBc outside the occupied subcarriers in the
measurement's FFT windows, and ``make cfr-sweep`` fails if it exceeds
-100 dBc. The last row lets the correction into the guard bands inside the
two channels. It gives -49.4 dBc in the same check, and ``make cfr-sweep``
also fails if the check does not see it. The ACLR of the references is that
of the 16-bit rounding of their output.

The references limit the samples only and let the waveform between samples
rise, which peak cancellation does not (its detector also searches the
midpoints). Their figures are therefore lower than they would be at the same
PAPR after interpolation. The per-subcarrier equalizer lowers every figure by
about 3 % of its value (least noise 2.69 % before equalization).

None of the in-band references reaches 2.0 % at 7.5 dB on this signal. The
lowest is 2.36 %, and 2.0 % would need 28 % less correction energy than that,
so no CFR whose correction stays on the occupied subcarriers is expected to
meet the target. Peak cancellation at 58 dB lies between the references,
because the small part of its noise outside the occupied subcarriers costs no
EVM. It reaches 2.07 % at 45.4 dB ACLR, and 2.0 % needs an ACLR under 45 dB,
the limit for the radio. The crest-factor target is therefore listed as
missed.
