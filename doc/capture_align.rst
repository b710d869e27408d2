Capture and alignment engines
=============================

The capture engine ``crb_capture`` records 16,384 samples of one chain's DPD
output x and 16,384 samples of the observation receiver y into two buffers,
two samples per clock, and measures the figures that the sequencer uses to
accept or reject the capture. The alignment engine ``crb_align`` then reads
both buffers, finds the delay and the complex loop gain between y and x, and
streams the aligned pairs (v[n], x[n]) to the correlation accumulator once
per pass. Only the alignment engine reads the buffers while the engine owns
them, and software reads them through the memory port otherwise.

In this chapter every value is a signed or unsigned integer, ``>>`` is a
shift to the right that rounds toward minus infinity, and sat16 limits a
value to -32768 to +32767. A complex sample has the parts I and Q, and
conj() negates Q. The bit length bitlen(u) of an unsigned u is the number of
bits up to its highest one (bitlen(0) = 0).

Capture engine
--------------

Ports
~~~~~

.. list-table:: Ports of crb_capture
   :header-rows: 1
   :widths: 20 6 20 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``
     - in
     - logic
     - 368.64 MHz clock
   * - ``i_rst_n``
     - in
     - logic
     - synchronous reset of the engine, active low
   * - ``i_bus_rst_n``
     - in
     - logic
     - synchronous reset of the memory port response path, active low. It
       must be the full reset, which also holds ``i_rst_n`` low.
   * - ``i_start``
     - in
     - logic
     - one-clock start request, ignored while ``o_busy`` is high
   * - ``i_chain``
     - in
     - 2 bits
     - chain to capture, taken with ``i_start``
   * - ``i_cfg``
     - in
     - ``crb_cap_cfg_t``
     - capture settings, taken with ``i_start``
   * - ``i_dpd_out[c]``
     - in
     - ``crb_stream_t``
     - DPD output stream of chain c
   * - ``i_gate_open[c]``
     - in
     - logic
     - output conditioner gate of chain c fully open
   * - ``i_obs_chain_sel``
     - in
     - 2 bits
     - observation chain select driven to the RF switch
   * - ``i_obs_tdata``
     - in
     - 64 bits
     - observation beat {Q1, I1, Q0, I0}, sample 0 first in time
   * - ``i_obs_tvalid``
     - in
     - logic
     - observation beat valid
   * - ``o_obs_tready``
     - out
     - logic
     - high in clock t exactly when ``i_rst_n`` was high in clock t - 1
   * - ``o_busy``
     - out
     - logic
     - capture in progress
   * - ``o_done``
     - out
     - logic
     - one-clock pulse, both buffers written
   * - ``o_meas``
     - out
     - ``crb_cap_meas_t``
     - figures of the last capture
   * - ``i_own``
     - in
     - logic
     - the engine owns the buffers for the alignment reader
   * - ``i_rd``
     - in
     - ``crb_cap_rd_t``
     - word reads of the alignment engine
   * - ``o_rdata``
     - out
     - ``crb_cap_rdata_t``
     - read words, ``CAP_RD_LATENCY`` = 2 clocks after the read
   * - ``i_cap_req``
     - in
     - ``crb_cap_req_t``
     - memory port access to a capture region
   * - ``o_cap_rsp``
     - out
     - ``crb_mem_rsp_t``
     - memory port response, exactly 4 clocks after the request

The module has the parameter ``NUM_CHAINS`` (1 to 4). An ``i_chain`` value
not below ``NUM_CHAINS`` must not be given.

Capture start
~~~~~~~~~~~~~

Three counters run in every clock, whether a capture is in progress or not.
All of them are zero after reset and saturate at 65,535.

* The select register S holds ``i_obs_chain_sel`` of the previous clock.
* The settling counter G is cleared at the end of a clock in which
  ``i_obs_chain_sel`` differs from S, and counts up by one at the end of
  every other clock.
* For each chain c, the downlink counter R_c counts up by one at the end of
  a clock in which ``i_dpd_out[c].dl`` is high and is cleared at the end of a
  clock in which it is low.

A start request in clock s copies ``i_chain`` and ``i_cfg``, and the engine
waits from clock s + 1. The first clock t >= s + 1 in which
G >= ``holdoff`` and R_chain >= ``lead_in`` hold (both counters as they
stand in clock t) ends the wait, and the capture starts in clock
T0 = t + 1. With a ``holdoff`` of H, a change of the select in clock u
therefore allows T0 = u + H + 2 at the earliest.

Windows and buffers
~~~~~~~~~~~~~~~~~~~

With the observation delay D (``obs_delay``, 0 to 1,023 clocks) the two
windows are

* TX window: clocks T0 to T0 + 8,191,
* observation window: clocks T0 + D to T0 + D + 8,191.

Word k of the TX buffer holds ``{sample[1], sample[0]}`` of
``i_dpd_out[chain]`` in clock T0 + k. Word k of the observation buffer holds
``i_obs_tdata`` of clock T0 + D + k, or zero when ``i_obs_tvalid`` is low in
that clock. Sample m of a buffer (0 to 16,383) is bits 31:0 of word m >> 1
for even m and bits 63:32 for odd m, each as {Q[31:16], I[15:0]}. In this
chapter x[m] is sample m of the TX buffer and y[m] sample m of the
observation buffer.

Each buffer is one ``crb_ram_1rw`` of 8,192 words of 64 bits. In the ASAP7
build the wrapper maps it to eight ``fakeram7_2048x39`` macros, two wide and
four deep, with the row select registered beside the macros so that the read
latency stays one clock.

Measurements
~~~~~~~~~~~~

The figures are taken over the stored values of the capture, so a sample
with ``i_obs_tvalid`` low counts as zero.

.. list-table:: Fields of crb_cap_meas_t
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Rule
   * - ``uplink``
     - ``i_dpd_out[chain].dl`` is low in any clock of the TX window.
   * - ``gap``
     - ``i_obs_tvalid`` is low in any clock of the observation window.
   * - ``switch_moved``
     - ``i_obs_chain_sel`` differs from S in any clock from s + 1 to
       T0 + D + 8,191, the wait included.
   * - ``gate_closed``
     - ``i_gate_open[chain]`` is low in any clock from T0 to T0 + D + 8,191.
   * - ``clip_count``
     - number of observation samples with abs(I) >= ``clip_level`` or
       abs(Q) >= ``clip_level`` (abs(-32768) = 32768), 0 to 16,384
   * - ``tx_power``
     - (sum of I^2 + Q^2 over x[0] to x[16383]) >> 14
   * - ``obs_power``
     - (sum of I^2 + Q^2 over y[0] to y[16383]) >> 14
   * - ``obs_peak``
     - largest I^2 + Q^2 of y[0] to y[16383]

A ``clip_level`` of zero counts every sample. The sums are exact (46 bits),
so both powers fit their 32 bits.

Timing
~~~~~~

``o_done`` is high in clock F = T0 + D + 8,192 alone, the clock after the
last observation beat. From T0 to F inclusive a capture takes D + 8,193
clocks, at most 9,216. Both buffers are complete for reads from clock F + 1.
The figures follow four clocks later, and ``o_meas`` is valid from clock
F + 4 until the next accepted start request, after which its fields are
cleared and build up during the capture. ``o_busy`` is high from clock s + 1
to clock F + 4, so the next start request is taken from F + 5.

Buffer reads
~~~~~~~~~~~~

The alignment engine reads one word of each buffer at the addresses
``tx_addr`` and ``obs_addr`` in every clock in which ``i_rd.en`` is high, and
``o_rdata`` carries both words two clocks later. ``i_rd.en`` must be low
unless ``i_own`` is high, and ``i_own`` must be low from the clock of
``i_start`` to clock F, so the alignment engine can start reading in F + 1.
``o_rdata`` is undefined in clocks that follow no read.

A memory port request in clock q reads sample ``addr`` of the observation
buffer when ``obs`` is set and of the TX buffer otherwise. The response is
valid in clock q + 4 and carries the sample as {Q[31:16], I[15:0]}. The
request is refused with ``err`` and zero data when it is a write, or when
``i_own`` or ``o_busy`` is high in clock q, or when ``i_rst_n`` is low in
clock q. The valid bits of the response path are cleared by ``i_bus_rst_n``
alone, so a request that meets a reset of the engine alone still gets its
response four clocks later. A request in clock q gets no response if
``i_bus_rst_n`` is low in any of clocks q to q + 3, and no response leaves
the unit after a full reset without a request.

Reset
~~~~~

Reset ends a capture at once without ``o_done``, clears ``o_meas`` and the
counters S, G and R_c, and drives ``o_obs_tready`` low from the first edge at
which ``i_rst_n`` is sampled low. The buffers keep their contents.

Alignment engine
----------------

Ports
~~~~~

.. list-table:: Ports of crb_align
   :header-rows: 1
   :widths: 16 6 20 58

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``
     - in
     - logic
     - 368.64 MHz clock
   * - ``i_rst_n``
     - in
     - logic
     - synchronous reset of the engine, active low
   * - ``i_start``
     - in
     - logic
     - one-clock request to estimate, ignored while ``o_busy`` is high
   * - ``i_cfg``
     - in
     - ``crb_align_cfg_t``
     - quality threshold rho in Q0.16, taken with ``i_start``
   * - ``o_rd``
     - out
     - ``crb_cap_rd_t``
     - buffer reads, registered
   * - ``i_rdata``
     - in
     - ``crb_cap_rdata_t``
     - read words, two clocks after the read
   * - ``o_busy``
     - out
     - logic
     - estimation or pass in progress
   * - ``o_est_done``
     - out
     - logic
     - one-clock pulse, estimates valid in ``o_res``
   * - ``o_res``
     - out
     - ``crb_align_res_t``
     - estimates, changed only in the clock of ``o_est_done``
   * - ``i_pass_req``
     - in
     - logic
     - one-clock pass request of the accumulator
   * - ``o_pair``
     - out
     - ``crb_fit_pair_t``
     - aligned pairs, all fields zero outside a pass

A pass request is served only after an ``o_est_done`` since the last start,
while ``o_busy`` is low and without a start request in the same clock. A
request at any other time, or a start request while ``o_busy`` is high, is
ignored and reported by an assertion.

Coarse lag
~~~~~~~~~~

The correlation for lag L (0 to 255) is

   c(L) = sum over n = 7,168 to 9,215 of y[n] conj(x[n + 128 - L])

so that a capture in which y[n] follows g x[n - d] peaks at L = d + 128.
The real part sums I_y I_x + Q_y Q_x, the imaginary part Q_y I_x - I_y Q_x,
both exactly (44 bits).

Each lag gets a truncated squared magnitude Q(L) = m 4^e with

* e = max(0, bitlen(abs(Re c) OR abs(Im c)) - 15), OR taken bitwise,
* r = abs(Re c) >> e and i = abs(Im c) >> e, each below 2^15,
* m = r^2 + i^2.

The peak lag P is the smallest L at which Q(L) is largest, the values
compared exactly as the integers m 4^e. ``lag_edge`` is set when P is 0 or
255.

Fine delay
~~~~~~~~~~

The fine delay is found in two steps. The first fits a parabola through the
magnitudes at the three integer lags around the peak. The second fits a
parabola through the magnitudes of three interpolated correlations spaced a
quarter sample apart around the first result, which removes most of the bias
that the shape of the correlation peak gives the first step.

When P is not on the edge, the values Q(P - 1), Q(P) and Q(P + 1), written
(m1, e1), (m2, e2) and (m3, e3), are brought to the largest exponent
E = max(e1, e2, e3), giving n1 = m1 >> (2 (E - e1)), and n2 and n3 in the same
way. Their square roots with eight fraction bits, rk = floor(sqrt(nk 2^16)),
turn the squared magnitudes into magnitudes, which bias the vertex less.
Then

* N = r3 - r1
* W = 2 r2 - r1 - r3, which is never negative
* q = floor((64 abs(N) + W) / (2 W)), which lies from 0 to 32
* delta = q with the sign of N, or 0 when W = 0

and delta = 0 when P is on the edge. This is the vertex of the parabola
through the three magnitudes, (N / (2 W)) samples, rounded half away from zero
to 1/64 sample. The first estimate in 1/64 sample is J0 = 64 P + delta.

Refinement
~~~~~~~~~~

When P lies from 6 to 249, the exact lag sums c(P - 6) to c(P + 6) are brought
to 16 bits by one shift,

* f = max(0, bitlen(OR of abs(Re c(L)) and abs(Im c(L)) over L = P - 6 to
  P + 6) - 15),
* b(L) = (Re c(L) >> f, Im c(L) >> f), each part from -32,768 to 32,767.

For s = -1, 0 and +1, with J_s = J0 + 16 s, L_s = J_s >> 6 and
mu_s = J_s mod 64, the interpolated correlation is

   z_s = sum over t = 0 to 11 of H_t(mu_s) b(L_s - 5 + t)

separately for the real and the imaginary part, exactly. Both parts of z_s
lie within plus and minus 2^30. z_s approximates the correlation of the
observation delayed to J_s / 64 sample with the TX samples, because the
correlation is linear in the observation. The taps reach from lag P - 6 to
lag P + 6 for every J0.

Each z_s gets a truncated squared magnitude (m, e) by the rule of the coarse
lag, with abs(Re z_s) and abs(Im z_s) in the place of the parts of c. The
values of s = -1, 0 and +1 take the places of Q(P - 1), Q(P) and Q(P + 1) in
the steps above (common exponent, roots with eight fraction bits, N and W),
with two changes:

* q2 = min(16, floor((16 abs(N) + W) / (2 W))),
* delta2 = q2 with the sign of N, or 0 when W is zero or negative.

The refined delay is J = J0 + delta2. When P is below 6 or above 249, the
refinement is skipped and J = J0. The estimates are ``lag`` = J >> 6 and
``frac`` = J mod 64, so ``lag`` is P - 1 or P. The quotients are formed by
compare and subtract steps, without a divide operator.

The weights H_t(mu) (t = 0 to 11, mu = 0 to 63) are a Kaiser-windowed sinc in
Q2.14. With x = t - 5 - mu/64,

* h_t = sinc(x) I0(6 sqrt(1 - (x/6)^2)) / I0(6) for abs(x) < 6 and 0
  otherwise, with sinc(x) = sin(pi x) / (pi x) and sinc(0) = 1,
* H_t(mu) = floor(16,384 h_t / (h_0 + ... + h_11) + 1/2),

computed in double precision, with I0 summed as its power series over the
terms k = 0 to 39. No weight lies within 0.001 of a rounding boundary. The
weights of mu = 0 are 16,384 at t = 5 and zero elsewhere, and the sum of the
absolute weights of one mu is at most 30,410. The script
``dv/scripts/gen_align_interp.py`` writes the table into the package
``crb_align_interp_pkg`` and prints it as a C++ array with ``--cpp``.

Accuracy
~~~~~~~~

For a capture in which y[n] is g x[n - d] of a band-limited noise-like signal
(occupied bandwidth from 0.25 to 0.3 of the sample rate, flat or tilted by up
to 10 dB, one or two carriers), with an rms of 2,000 to 8,000 LSB, observation
noise of 1.5 LSB rms and P = d + 128 from 6 to 249, J lies within 1 of
64 (d + 128). Narrower signals can give larger errors, because the 2,048
samples of the correlation then hold few independent samples. The estimate
is the delay of the correlation peak, so the group delay of the PA's linear
response over the signal band is part of it.

Aligned samples
~~~~~~~~~~~~~~~

With B = 3,968 + ``lag`` and mu = ``frac``, the aligned observation sample
of pair n (0 to 8,191) is

   a[n] = sat16((C_0 s_0 + C_1 s_1 + C_2 s_2 + C_3 s_3 + 2^13) >> 14)

separately for I and Q, with the taps s_j = y[n + B - 1 + j] and the cubic
Lagrange weights C_j(mu) of the output conditioner (Output conditioner and
DAC port, Delay), applied so that a[n] is the value between y[n + B] and
y[n + B + 1] at mu/64 sample from y[n + B]. The TX sample of pair n is
x[4,096 + n]. For mu = 0, a[n] = y[n + B] exactly, so a capture with
y[m] = x[m - d] and d = ``lag`` - 128 gives a[n] = x[4,096 + n].

Loop gain
~~~~~~~~~

One gain pass over the 8,192 pairs forms the exact sums

* C = sum of a[n] conj(x[4,096 + n]) (46 bits, signed parts Cr and Ci),
* Px = sum of abs(x[4,096 + n])^2 and Py = sum of abs(a[n])^2 (45 bits),
* K = largest abs(a[n])^2 (32 bits).

The four values are brought to 22 bits by one shift,

* k = max(0, bitlen(abs(Cr) OR abs(Ci) OR Px OR Py) - 22),
* cr = abs(Cr) >> k, ci = abs(Ci) >> k, px = Px >> k, py = Py >> k,

and from them follow A = cr^2 + ci^2, Nr = px cr and Ni = px ci. The
inverse gain 1/g = Px conj(C) / abs(C)^2 is returned in Q3.14 as

* gi with the magnitude (floor(Nr 2^15 / A) + 1) >> 1, limited to 131,071,
  and the sign of Cr,
* gq with the magnitude (floor(Ni 2^15 / A) + 1) >> 1, limited to 131,071,
  and the sign opposite to that of Ci (a zero part stays zero).

The quotients come from a compare and subtract step per bit. A quotient of
2^19 or more (Nr >= 16 A) counts as over the limit. ``gain_sat`` is set when
a part is limited or when A is zero. When A is zero, which includes a TX
power of zero, the gain is (131,071, 0).

Quality
~~~~~~~

``quality_low`` is set unless A 2^16 >= rho px py, with rho from ``i_cfg``
and the values of the loop gain step. This is the normalized correlation of
the aligned pairs compared with rho. The engine decides it without a
division from T = (rho px py) >> 16 and the low 16 bits of the product, as
A > T, or A = T with the low bits zero.

Peak bound
~~~~~~~~~~

With the final gain parts gi and gq,

* u = floor(sqrt(gi^2 + gq^2)) and w = floor(sqrt(K)),
* ``v_peak`` = min(46,341, ((u + 1) (w + 1) >> 14) + 2).

This bounds abs(v[n]) from above for every pair, rounding and saturation
included, in Q1.15 amplitude.

Pair stream
~~~~~~~~~~~

Pair n carries x = x[4,096 + n] and v = (vi, vq) with

* vi = sat16((gi aI - gq aQ + 2^13) >> 14)
* vq = sat16((gi aQ + gq aI + 2^13) >> 14)

where a = a[n] and (gi, gq) is the gain in ``o_res``. ``valid`` is set on
every pair, ``first`` on pair 0 and ``last`` on pair 8,191. Every pass
carries the same pairs until the next start.

Timing
~~~~~~

A start request in clock s gives the schedule below. ``o_busy`` is high from
s + 1 to E = s + 21,118, and ``o_est_done`` is high in clock E alone, with
``o_res`` changed in the same clock. The estimation takes 21,118 clocks
whatever the data, also when the refinement is skipped.

.. list-table:: Buffer reads of one estimation
   :header-rows: 1
   :widths: 30 34 36

   * - Clock of ``o_rd.en``
     - ``obs_addr``
     - ``tx_addr``
   * - s + 1 + i, i = 0 to 16,511, with p = i div 1,032 and j = i mod 1,032
     - 3,576 + j
     - 3,640 - 8 p + j
   * - s + 16,712 + g, g = 0 to 4,097
     - h + g
     - 2,046 + g

Here h = (3,967 + ``lag``) >> 1 with the new ``lag``. The first row covers
the 16 correlation passes of 16 lags each, the second the gain pass.

A pass request in clock r reads at clock r + 1 + 2 g for g = 0 to 4,097,
with the addresses of the gain pass, and puts pair n on ``o_pair`` in clock
r + 18 + n. ``o_busy`` is high from r + 1 to r + 8,209. ``o_rd.en`` is low
in every other clock.

Structure
~~~~~~~~~

The correlator has 16 lanes of two complex multiply-accumulates each, one
lane per lag of a pass, fed from a nine-word line of TX words. The lag
values of a pass are handed to a pipeline that forms Q(L) one lag per clock
and keeps the first largest value with its two neighbours and the exact lag
sums of the six lags on each side. The refinement forms the three
interpolated correlations with one complex multiply-accumulate lane, its
weights read from a constant table one tap per clock, and hands their
magnitudes to the fine delay unit for a second vertex. The fine delay
(three square roots side by side, then the vertex), the loop gain, the
quality test and the peak bound are worked out by small serial units
(compare and subtract, shift and add, one root bit from two radicand bits per step)
whose step counts do not depend on the data. The aligned samples come from
two Farrow lanes over a three-word window of the observation buffer, and a
pass runs them at half rate and interleaves the two lanes into one pair per
clock before the gain multiply.

Reset
~~~~~

Reset ends an estimation or a pass at once without ``o_est_done``, drops
``o_pair.valid`` from the first edge at which ``i_rst_n`` is sampled low and
requires a new start before the next pass. ``o_res`` keeps its value.
