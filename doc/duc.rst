Carrier upconverter and slot timing
===================================

Each transmit chain has one carrier upconverter (``crb_duc``). It takes up to
four carriers at 122.88 Msps from their AXI4-Stream ports, applies a gain per
carrier, interpolates each carrier by two in a half-band filter and by three
in a polyphase filter, shifts it to its frequency with a 32-bit NCO and adds
the carriers into the chain stream at 737.28 Msps, two samples per clock. A
carrier is processed by ``crb_duc_carrier``, one instance per carrier in a
generate loop. The slot timing unit (``crb_timing``) is shared by all chains
and turns the symbol strobe into the input slot schedule.

Clocks are counted at the ports. In this chapter "clock t" is the clock in
which a port has the value named, and a register written at the end of clock t
shows its new value in clock t + 1.

Slot timing
-----------

.. list-table:: ``crb_timing`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_symbol_strobe``
     - in
     - symbol strobe, every clock in which it is high counts as a strobe
   * - ``i_tdd_dl_en``
     - in
     - TDD downlink enable
   * - ``o_slot_start``
     - out
     - high in the first clock of every input slot
   * - ``o_slot_sym``
     - out
     - high with ``o_slot_start`` in the slot that carries a strobe
   * - ``o_slot_dl``
     - out
     - downlink enable of the current slot
   * - ``o_started``
     - out
     - high from the first slot on
   * - ``o_strobe_err``
     - out
     - one-clock pulse for each strobe that falls off the slot grid

Both inputs are registered once, and every output is a register. After the
full reset all outputs are low and the schedule has not started.

The first strobe after the full reset starts the schedule. If it is high in
clock u0, ``o_started`` rises in clock u0 + 2 and stays high until the next
full reset, and ``o_slot_start`` is high in clocks u0 + 2 + 3m for every
m >= 0. These are the slot clocks. The first slot (clock u0 + 2) also carries
``o_slot_sym``, so an armed plan can be taken there. The schedule never moves
after that, and a chain reset does not affect it.

A later strobe in clock u is on the grid when u + 2 is a slot clock, that is
when u - u0 is a multiple of 3. It then sets ``o_slot_sym`` in slot clock
u + 2. A strobe off the grid sets ``o_slot_sym`` in the first slot clock after
u + 2 and pulses ``o_strobe_err`` in clock u + 2. Several strobes that reach
the same slot clock give one ``o_slot_sym``. ``o_strobe_err`` is a pulse, and
the sticky status bit and interrupt are kept by the register file. The first
strobe never sets ``o_strobe_err``.

``o_slot_dl`` changes only in slot clocks. In slot clock S it equals
``i_tdd_dl_en`` of clock S - 2, and it holds that value until the next slot
clock. ``o_slot_sym`` and ``o_slot_start`` are low outside slot clocks.

Upconverter ports
-----------------

.. list-table:: ``crb_duc`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_flush``
     - in
     - chain reset, a level
   * - ``i_slot_start``, ``i_slot_sym``, ``i_slot_dl``
     - in
     - slot schedule from ``crb_timing``
   * - ``i_car_tdata[k]``, ``i_car_tvalid[k]``, ``o_car_tready[k]``
     - in, in, out
     - AXI4-Stream port of carrier k, ``tdata`` = {Q[31:16], I[15:0]}, each
       signed Q1.15
   * - ``i_car_cfg[k]``
     - in
     - shadow plan of carrier k: ``enable``, ``gain``, ``freq``, ``phase``
   * - ``i_plan_armed``, ``i_plan_inflight``
     - in
     - carrier plan state from the register file
   * - ``o_plan_taken``
     - out
     - one-clock pulse when the armed plan is taken
   * - ``o_stream``
     - out
     - chain stream, ``crb_stream_t``
   * - ``o_underflow[k]``
     - out
     - one-clock pulse when carrier k had no sample for its slot
   * - ``o_comb_sat``
     - out
     - number of samples of the current output pair that the combiner
       saturated, 0 to 2

Every output is a register except ``o_car_tready``, which is a register gated
with ``i_flush``.

The parameter ``NUM_CARRIERS`` (1 to 4) sets the number of carriers.
``localparam int LATENCY = 22`` is the number of clocks from a slot clock to
the output pair that carries the first two samples of that slot.

Slots and validity
------------------

The upconverter works on the slots of ``crb_timing``. A slot clock s is the
clock in which ``i_slot_start`` is high. In that slot every carrier consumes
one input sample and the chain produces three output pairs. The slot is valid
when ``i_flush`` is low in clock s. An invalid slot consumes nothing, takes no
plan, reports no underflow and produces pairs with ``valid`` low.

Each carrier numbers its slots with n. The input sample of slot n is x[n]. It
is zero unless the slot is valid, the carrier is enabled and its FIFO has a
sample. The filter histories hold zero after the full reset and after every
flush, so x[n] is also zero for every slot before the most recent flush.
``i_slot_sym`` and ``i_slot_dl`` are sampled in the slot clock.

Input FIFO and ``tready``
-------------------------

Every carrier port feeds an 8-entry FIFO. A beat is accepted in clock t when
``tvalid`` and ``tready`` are both high in clock t. ``tready`` never depends
on ``tvalid`` in the same clock.

The active enable A_en(t) of carrier k is its enable as used by the data path
(see the carrier plan below). The port is open in clock t when

  E(t) = A_en(t) or (``i_plan_armed`` and ``i_car_cfg[k].enable``, both in
  clock t - 1).

A disabled carrier accepts nothing, and a carrier that the armed plan enables
fills its FIFO before the plan is taken, so that its first sample is ready at
the strobe. The source must follow AXI4-Stream and hold ``tvalid`` and
``tdata`` until the beat is accepted, also while ``tready`` is low for a flush
or a closed port. An assertion checks this.

Let count(t) be the FIFO occupancy at the start of clock t. Then

  ``tready``\ (t) = not ``i_flush``\ (t) and not ``i_flush``\ (t - 1) and
  E(t - 1) and count(t) < 8.

``tready`` is low in the clock after the full reset ends.

At the end of clock t the FIFO is emptied when ``i_flush`` is high in clock t
or E(t) is low. Otherwise it adds the beat accepted in clock t and removes the
sample popped in clock t. A beat accepted in a clock that empties the FIFO is
discarded.

The pop for slot s happens in clock s + 1. It takes the oldest entry when the
slot is valid, the carrier is enabled for the slot and count(s + 1) > 0. A
beat accepted in clock s or earlier is therefore available to slot s. When
the slot is valid and the carrier is enabled but count(s + 1) = 0, x[n] is
zero and ``o_underflow[k]`` is high in clock s + 2. A disabled carrier never
underflows.

Carrier data path
-----------------

All rounding in the upconverter adds half of the dropped weight and shifts
right arithmetically (round half up). sat16(v) limits v to -32768 to 32767.
The I and Q rails are computed alike.

Gain
~~~~

The FIFO sample d (16-bit signed, Q1.15) is scaled by the 16-bit unsigned
gain g (Q2.14, 0x4000 is unity) of the slot:

  x[n] = sat16((d * g + 2^13) >> 14)

A sample whose I or Q part saturates is a gain saturation event of the carrier,
which the statistics chapter counts.

Half-band interpolator
~~~~~~~~~~~~~~~~~~~~~~

The 47-tap half-band filter doubles the rate to 245.76 Msps. Its centre tap is
one half, and its other odd-distance taps are zero, so each input sample
gives one filtered and one delayed output sample:

  u[2n] = sat16((sum over i = 0 to 23 of HB_COEF[i] * x[n - i] + 2^14) >> 15)

  u[2n + 1] = x[n - 11]

HB_COEF holds 24 signed Q1.15 coefficients, symmetric and summing to exactly
32768. The sum is exact, and u[2n] is rounded and saturated once. A saturated u[2n]
is a half-band saturation event of the carrier. The filter is folded over the three clocks of a
slot with 8 multipliers per rail.

.. list-table:: Half-band coefficients, Q1.15
   :header-rows: 1

   * - i
     - HB_COEF[i]
     - HB_COEF[i + 8]
     - HB_COEF[i + 16]
   * - 0
     - -12
     - -2225
     - 1422
   * - 1
     - 38
     - 3600
     - -902
   * - 2
     - -88
     - -6596
     - 556
   * - 3
     - 178
     - 20739
     - -326
   * - 4
     - -326
     - 20739
     - 178
   * - 5
     - 556
     - -6596
     - -88
   * - 6
     - -902
     - 3600
     - 38
   * - 7
     - 1422
     - -2225
     - -12

x3 interpolator
~~~~~~~~~~~~~~~

The x3 polyphase interpolator produces six output samples per slot at
737.28 Msps. Output sample y[3m + p] with phase p = 0, 1, 2 is

  y[3m + p] = sat16((sum over i = 0 to 7 of X3_COEF[3i + p] * u[m - i] + 2^14) >> 15)

X3_COEF holds 24 signed Q1.15 coefficients, symmetric, and the eight taps of
every phase sum to exactly 32768.

.. list-table:: x3 coefficients, Q1.15
   :header-rows: 1

   * - i
     - X3_COEF[3i]
     - X3_COEF[3i + 1]
     - X3_COEF[3i + 2]
   * - 0
     - -46
     - -140
     - -83
   * - 1
     - 406
     - 1045
     - 641
   * - 2
     - -1700
     - -4348
     - -2927
   * - 3
     - 5938
     - 19827
     - 30539
   * - 4
     - 30539
     - 19827
     - 5938
   * - 5
     - -2927
     - -4348
     - -1700
   * - 6
     - 641
     - 1045
     - 406
   * - 7
     - -83
     - -140
     - -46

A saturated output sample is an x3 saturation event of the carrier. The six
samples of slot n are y[6n] to y[6n + 5], two per clock on this schedule:

.. list-table:: x3 phase schedule of slot n
   :header-rows: 1

   * - clock of the slot (c)
     - ``sample[0]``
     - ``sample[1]``
   * - 0
     - y[6n], m = 2n, p = 0
     - y[6n + 1], m = 2n, p = 1
   * - 1
     - y[6n + 2], m = 2n, p = 2
     - y[6n + 3], m = 2n + 1, p = 0
   * - 2
     - y[6n + 4], m = 2n + 1, p = 1
     - y[6n + 5], m = 2n + 1, p = 2

NCO
~~~

Each carrier has a 32-bit phase accumulator A, an active frequency word F and
an active phase offset P. The NCO clock of an output pair is its ``o_stream``
clock minus 9. In NCO clock t the pair uses the phases

  theta0 = (A(t) + P(t)) mod 2^32 for ``sample[0]``

  theta1 = (A(t) + F(t) + P(t)) mod 2^32 for ``sample[1]``

and the accumulator advances by two steps per clock:

  A(t + 1) = (A(t) + 2 * F(t)) mod 2^32

The full reset sets A, F and P to zero, so A stays zero until the first plan
reaches the NCO. A flush does not touch A, which keeps advancing so that the
chain keeps its phase relation with the other chains. The phase offset is
added after the accumulator and never enters it.

A phase theta gives cosine and sine as follows. The 2-bit quadrant is
q = theta[31:30], the table index is i = theta[29:22], the fraction is
r = theta[21:15], and theta[14:0] is dropped. With the generated table
NCO_TABLE (256 unsigned entries, NCO_TABLE[j] = round(65534 *
sin((j + 0.5) * pi / 512))):

  S = NCO_TABLE[i], C = NCO_TABLE[255 - i]

  D = (2r + 1 - 128) * 201

  s = (S * 2^23 + D * C + 2^23) >> 24

  c = (C * 2^23 - D * S + 2^23) >> 24

D is the offset of theta from the centre of table interval i, in units of
2^-23 rad (201 is pi * 64 rounded). s and c are the first-quadrant sine and
cosine, and for every i and r they lie between 1 and 32767, so no saturation
is needed. The quadrant then gives

.. list-table:: quadrant mapping
   :header-rows: 1

   * - q
     - cos(theta)
     - sin(theta)
   * - 0
     - c
     - s
   * - 1
     - -s
     - c
   * - 2
     - -c
     - -s
   * - 3
     - s
     - -c

Mixer and combiner
~~~~~~~~~~~~~~~~~~

Every output sample y (I and Q) of carrier k is rotated by its NCO phase
without rounding:

  I_k = y_I * cos - y_Q * sin

  Q_k = y_I * sin + y_Q * cos

The combiner adds the exact products of all carriers and rounds once:

  I = sat16((sum over k of I_k + 2^14) >> 15), and Q likewise

A sample is saturated when its I or its Q was limited, and ``o_comb_sat``
counts the saturated samples of the pair on ``o_stream`` in the same clock. A
pair with ``valid`` low counts zero.

Every carrier takes part in the sum. A disabled carrier contributes zero
input samples, so its output is zero once the filter tail of its last enabled
sample has passed. An input sample of slot n reaches output samples up to
y[6n + 161], in slot n + 26.

Coefficients and measured figures
---------------------------------

HB_COEF, X3_COEF and NCO_TABLE are generated by ``gen_duc_tables.py`` into
the package ``crb_duc_coef_pkg`` and the model header
``crb_duc_tables.h``, which hold the same integers. The header also holds the
unquantized coefficients for the floating-point twin. The filters are minimax
designs for NR carriers up to 100 MHz: the passband is the occupied band of
plus and minus 49.14 MHz, and the stopbands cover every image of that band.

The figures below are measured by ``make duc-tables-check`` on the quantized
coefficients and the bit-exact NCO. An image is the level of the output at
f + k * 122.88 MHz (k = 1 to 5) relative to the carrier at f, for every input
frequency f in the occupied band. NCO spurs are measured on the complex NCO
output over 48 frequency words, each coherent over 2^20 samples with the
dropped phase bits in use.

.. list-table:: filter and NCO figures
   :header-rows: 1

   * - figure
     - target
     - measured
   * - worst image, half-band and x3 together
     - at most -70 dBc
     - -79.3 dBc
   * - half-band image alone
     - at most -70 dBc
     - -78.9 dBc
   * - x3 stopband alone, relative to its passband gain
     - at most -70 dB
     - -82.8 dB
   * - passband ripple over plus and minus 49.14 MHz
     - within plus and minus 0.05 dB (design limit for "flat")
     - -0.0016 to +0.0022 dB
   * - worst NCO spur
     - at most -90 dBc
     - -102.1 dBc
   * - NCO peak error against 32767 * exp(j theta)
     - none set
     - 1.04 LSB

Output stream and latency
-------------------------

The three pairs of slot s leave on ``o_stream`` in clocks s + 22, s + 23 and
s + 24, the pair of clock s + 22 + c holding y[6n + 2c] in ``sample[0]`` and
y[6n + 2c + 1] in ``sample[1]`` after mixing and combining. From a strobe on
``i_symbol_strobe`` to its ``sym`` on the stream takes 24 clocks.

.. list-table:: stream fields
   :header-rows: 1

   * - field
     - value on a pair of slot s
   * - ``valid``
     - high when slot s was valid and ``i_flush`` was low in every clock from
       s to the pair's clock minus 2
   * - ``sym``
     - high on the first pair (c = 0) when ``i_slot_sym`` was high in slot s
   * - ``flip``
     - high with ``sym`` when the plan was taken in slot s
   * - ``dl``
     - ``i_slot_dl`` of slot s, on all three pairs
   * - ``sample``
     - the combined samples

Wherever ``valid`` is low the samples, ``sym``, ``flip``, ``dl`` and
``o_comb_sat`` are zero. ``valid`` rises with the first pair of the first
valid slot and stays high, two samples per clock without a gap, until a flush
or the full reset. The filter delay is part of the data (the centre of the
combined impulse response lies 80.5 output samples after its input sample),
and ``sym`` marks the pair of the strobe slot itself, not a pair delayed by
the group delay.

Carrier plan
------------

A plan is taken in a valid slot s in which ``i_slot_sym`` and
``i_plan_armed`` are high. ``o_plan_taken`` is then high in clock s + 1, and
``flip`` is set with ``sym`` on the first pair of slot s.

The gain and enable of ``i_car_cfg`` in clock s apply from the input sample
of slot s on. The active copies A_en and the gain change in clock s + 2, and
slot s itself already uses the new values. A slot in which no plan is taken
uses the active copies.

The frequency word and phase offset apply from the marked pair on. F and P
take the values of ``i_car_cfg`` from NCO clock s + 13, the NCO clock of the
marked pair. The register file keeps the shadow locked from the arm until the
plan is done, so these are the values of clock s. Both samples of the marked
pair use the new F and P, and A(s + 14) = A(s + 13) + 2F with the new F. The
step into the marked pair is still the old one, so theta0 of the marked pair
minus theta1 of the pair before it is F_old + P_new - P_old (mod 2^32). The
accumulator is not reset.

Pipeline
--------

The stages below are given for reference when comparing waveforms. Only the
port timing above is specified.

.. list-table:: positions of slot s, in clocks after the slot clock
   :header-rows: 1

   * - clock
     - step
   * - s + 1
     - controls registered, plan taken, FIFO pop
   * - s + 2 to s + 4
     - gain multiply, rounding, x[n] written into the half-band history
   * - s + 5 to s + 11
     - half-band, one group of eight taps per clock, accumulated over three
       clocks
   * - s + 12
     - u[2n] and u[2n + 1] written into the x3 history, NCO load of a marked
       pair
   * - s + 13 to s + 20
     - x3 pairs c = 0, 1, 2 (operands, multiply, two adder stages,
       saturation)
   * - s + 18 to s + 22
     - mixer multiply and rotation
   * - s + 21 to s + 24
     - combiner sum, rounding and output register

The NCO of each carrier runs five clocks ahead of its mixer: accumulator,
phase adds, table read, correction products, first-quadrant sum and
quadrant mapping.

Flush and reset
---------------

``i_flush`` is the chain reset. It is a level, and the clock of its first high
value is t_f.

* ``tready`` is low in every clock in which ``i_flush`` is high and in the
  clock after, and the FIFOs are emptied at the end of every such clock in
  which ``i_flush`` is high.
* Slots with ``i_flush`` high are invalid. They take no plan, so an armed plan
  stays armed and is taken at the first strobe slot after the flush ends.
* ``valid`` is low from clock t_f + 2 until the first pair of the first valid
  slot after the flush, which leaves LATENCY clocks after that slot.
* Filter histories are zero after the flush. Markers in flight are removed.
* The NCO accumulators keep running. Active copies keep their values.

When ``i_flush`` is high in clock t, and ``i_plan_inflight`` is high in clock t
or a plan was taken in a slot s with t - 11 <= s < t and ``i_flush`` was low
in clocks s to t - 1, the active gain, enable,
frequency word and phase offset are loaded from ``i_car_cfg`` of clock t. The
gain and enable change in clock t + 2, and F and P apply from NCO clock t + 2.
For a plan taken in slot s and a flush first high in clock t_f > s, F and P
therefore switch at NCO clock s + 13 or t_f + 2, whichever is earlier.

The full reset clears the FIFOs, the active copies (all carriers disabled,
gain, F and P zero), A, the filter histories and every marker, and ``valid``
is low until the first valid slot reaches the output.
