DPD actuator
============

The actuator ``crb_dpd_actuator`` predistorts one chain with a generalized
memory polynomial built from look-up tables. It is fed by the band splitter
``crb_band_split``, which passes on the output u of the last CFR stage
together with its negative-frequency half u_A and its positive-frequency half
u_B. Every output sample is the sum of ``NUM_BRANCHES`` branch terms, and each
term is a delayed sample of u, u_A or u_B multiplied by a complex gain that a
table looks up from the magnitude of another delayed sample. The tables sit in
ping-pong banks. Software fills the shadow bank through the memory bus and
swaps it in on a symbol marker, together with the branch settings, so that
every output sample sees one complete table set. While the adaptation engine
owns the chain's tables, it writes the shadow bank through its own write port
instead of software.

A table set for one band runs every branch on u and the magnitude of u. A
table set for two bands predistorts each band with terms driven by the
envelopes of both. The splitter always runs and has no mode, so whether a
chain predistorts one band or two is set by the branch settings of its active
bank alone.

Band splitter
-------------

In each chain the splitter is placed between the last CFR stage and the
actuator. It divides the composite signal at 0 Hz and at ±fs/2 (fs =
737.28 MHz). Band A is the negative half of the spectrum and band B the
positive half. u_B is half of u plus j times the Hilbert transform of u, and
u_A is u minus u_B, so u_A + u_B equals u exactly.

The splitter also passes u on, delayed, and this delayed u is the actuator's
input. The chain exports it as its observed actuator input (``o_dpd_in`` of
``crb_tx_chain``). The protection unit therefore compares the actuator's
input and output over windows aligned as before, and the statistics unit's CFR
output tap sees the same samples as the last CFR stage delivers, 18 clocks
later.

.. list-table:: Ports of crb_band_split
   :header-rows: 1
   :widths: 18 6 26 50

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
     - synchronous full reset, active low
   * - ``i_flush``
     - in
     - logic
     - chain reset, a level
   * - ``i_valid``
     - in
     - logic
     - the input samples are real
   * - ``i_mark``
     - in
     - logic [``MARK_W``-1:0]
     - side bits delayed with the beat (in the chain ``sym``, ``flip`` and
       ``dl``)
   * - ``i_sample[k]``
     - in
     - ``crb_iq_t``
     - input samples u, ``i_sample[0]`` first in time
   * - ``o_valid``, ``o_mark``
     - out
     - as the inputs
     - ``i_valid`` and ``i_mark`` of the beat that leaves
   * - ``o_sample[k]``
     - out
     - ``crb_iq_t``
     - u, delayed
   * - ``o_band_a[k]``
     - out
     - ``crb_band_iq_t``
     - u_A, two signed 17-bit parts (Q2.15)
   * - ``o_band_b[k]``
     - out
     - ``crb_band_iq_t``
     - u_B, two signed 17-bit parts (Q2.15)

The parameter ``NUM_LANES`` sets the samples per clock, 2 in the chain and 1
in the adaptation engine, and ``MARK_W`` the number of side bits, 3 in the
chain. The chain packs the outputs into ``crb_split_stream_t`` for the
actuator, with ``valid``, ``sym``, ``flip`` and ``dl`` beside the fields
``sample`` (u), ``band_a`` (u_A) and ``band_b`` (u_B).

Split arithmetic
~~~~~~~~~~~~~~~~

The samples are numbered u[n] = I[n] + j Q[n] in time order, with signed
16-bit parts (Q1.15). A sample of a beat whose ``valid`` is low counts as zero.
The Hilbert filter is fixed and antisymmetric, with 43 taps of which every
other one is zero. Its 11 coefficients c_0 to c_10 are positive 16-bit
integers in units of 2^-15, c_m belonging to the offsets ±(2m + 1). They are
the constant ``BAND_COEF`` of the package ``crb_band_coef_pkg``, which the
script ``dv/scripts/gen_band_coef.py`` generates.

.. list-table:: Hilbert coefficients, units of 2^-15
   :header-rows: 1

   * - m
     - offsets
     - c_m = BAND_COEF[m]
   * - 0
     - ±1
     - 20740
   * - 1
     - ±3
     - 6598
   * - 2
     - ±5
     - 3602
   * - 3
     - ±7
     - 2227
   * - 4
     - ±9
     - 1421
   * - 5
     - ±11
     - 900
   * - 6
     - ±13
     - 551
   * - 7
     - ±15
     - 319
   * - 8
     - ±17
     - 170
   * - 9
     - ±19
     - 80
   * - 10
     - ±21
     - 33

The filter output of each part is the exact integer

   H_I[n] = sum over m = 0 to 10 of c_m x (I[n - 2m - 1] - I[n + 2m + 1])

   H_Q[n] = sum over m = 0 to 10 of c_m x (Q[n - 2m - 1] - Q[n + 2m + 1])

and the two halves are

   B_I[n] = (I[n] x 2^15 - H_Q[n] + 2^15) >> 16

   B_Q[n] = (Q[n] x 2^15 + H_I[n] + 2^15) >> 16

   A_I[n] = I[n] - B_I[n]

   A_Q[n] = Q[n] - B_Q[n]

with arithmetic shifts, so the rounding is half up. u_B[n] = B_I[n] + j B_Q[n]
and u_A[n] = A_I[n] + j A_Q[n]. Every part is a signed 17-bit value (Q2.15)
and never saturates, because the generator requires 0.5 + 2^-15 x (c_0 + ... +
c_10) < 2 - 2^-14, which keeps both halves inside 17 bits for every input.

Response
~~~~~~~~

The generator designs the coefficients in floating point and rounds them to
16 bits. With the rounded coefficients the other half must lie at least 60 dB
below the wanted half at every frequency f with 34.32 MHz <= abs(f) <= fs/2 -
34.32 MHz, that is outside guard bands of ±34.32 MHz around 0 and around
±fs/2. Inside the guard bands the split is not specified. A two-band carrier
plan must therefore keep each band's corrected region (the band and its
adjacent channels) inside its own half and outside the guard bands.

The generator prints the worst level of the other half relative to the wanted
half outside the guard bands and the ripple of each half there, for the
coefficients in the package. ``make tables-check`` runs it and fails when that
level is less than 60 dB down or the package differs from its output.

Splitter latency and markers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output beat of clock t + 18 carries the input beat of clock t
(``LATENCY`` = 18 for two lanes). Its u samples are exactly those input
samples, its u_A and u_B are the halves of the same samples, and ``valid``
and the side bits leave with it. The filter reaches 21 samples before and
after the sample it splits, an odd number, while a marker of the chain stream
belongs to ``sample[0]`` of its beat. The unit therefore pads its delay to an
even number of samples, so that every output beat carries the samples of
exactly one input beat and every marker stays on the sample it came with. A
one-lane splitter pads its delay to an even number of samples as well, and
the function ``band_split_latency`` of the package ``crb_band_pkg`` gives
``LATENCY`` for each lane count (28 for one lane).

The output samples u, u_A and u_B of a beat whose ``valid`` is low are zero.
A clock c with the full reset (``i_rst_n`` low) or with ``i_flush`` (the chain
reset, a level) high has these effects:

* Every beat that entered in clocks c - 17 to c leaves as an idle beat, with
  ``valid``, the side bits and all samples zero.
* Every sample that entered in or before clock c counts as zero in the halves
  of the samples that enter after clock c.

Actuator ports
--------------

.. list-table:: Ports of crb_dpd_actuator
   :header-rows: 1
   :widths: 18 6 22 54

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
     - synchronous full reset, active low
   * - ``i_flush``
     - in
     - logic
     - chain reset, a level
   * - ``i_stream``
     - in
     - ``crb_split_stream_t``
     - input beat from the band splitter, two samples per clock of each of
       u, u_A and u_B
   * - ``o_stream``
     - out
     - ``crb_stream_t``
     - output samples y, two per clock
   * - ``i_bypass``
     - in
     - logic
     - pass u through unchanged (in the chain, CRB_CH_CTRL.DPD_BYPASS OR
       the bypass output of the protection unit)
   * - ``i_tap[b]``
     - in
     - ``crb_dpd_tap_t``
     - shadow branch settings (``mem_delay`` m, ``lag`` l, ``source`` s,
       ``index`` q), from the engine for a swap that the engine requested and
       from CRB_CH_DPD_TAP for one that software requested
   * - ``o_tap_active[b]``
     - out
     - ``crb_dpd_tap_t``
     - branch settings in use
   * - ``i_swap_req``
     - in
     - logic
     - one-clock swap request
   * - ``i_swap_withdraw``
     - in
     - logic
     - one-clock withdrawal of a pending swap
   * - ``o_swap_pending``
     - out
     - logic
     - a swap is waiting for its symbol marker
   * - ``o_swap_done``
     - out
     - logic
     - one-clock pulse, the swap has taken place
   * - ``o_bank``
     - out
     - logic
     - active bank (0 after reset)
   * - ``i_mem_req``
     - in
     - ``crb_mem_req_t``
     - software access to the shadow bank
   * - ``o_mem_rsp``
     - out
     - ``crb_mem_rsp_t``
     - response, four clocks after the request
   * - ``i_lut_own``
     - in
     - logic
     - the adaptation engine owns the shadow bank
   * - ``i_lut_wr``
     - in
     - ``crb_lut_wr_t``
     - engine write of one entry of every branch, ``valid`` already decoded
       for this chain
   * - ``o_sat``
     - out
     - ``crb_event_t``
     - saturated output samples in the output beat (0 to 2)

The parameter ``NUM_BRANCHES`` (1 to 12, 12 in the shipped build) sets the
number of branches. The latency does not depend on it.

Transfer function
-----------------

The input samples are numbered u[n], u_A[n] and u_B[n] in time order, index
2k being ``sample[0]``, ``band_a[0]`` and ``band_b[0]`` and index 2k+1 being
lane 1 of the k-th input beat. A sample of a beat whose ``valid`` is low
counts as zero in all three signals. Each branch b has four settings, taken
from its active tap: a data delay m_b (0 to 3), a lag l_b (-2 to +2), a signal
source s_b and an index source q_b. The output is

   y[n] = sum over b of s_b[n - 2 - m_b] x LUT_b(q_b[n - 2 - m_b - l_b])

so the samples reach back from index n to n - 7. Output sample y[n] is carried
by the output beat with the same number as the input beat of u[n]. The look-ahead
of two samples keeps a lead (negative l_b) causal, and it makes the data delay
of the predistorted path ``LATENCY`` clocks plus two samples.

.. list-table:: Branch sources
   :header-rows: 1
   :widths: 14 20 20 46

   * - Value
     - ``source`` (s_b)
     - ``index`` (q_b)
     - Note
   * - 0
     - u
     - idx(u)
     - reset value
   * - 1
     - u_A
     - idx(u_A)
     -
   * - 2
     - u_B
     - idx(u_B)
     -
   * - 3
     - never used
     - joint index
     - a signal source of 3 is refused by the registers and never reaches the
       actuator

With every branch at source u and index idx(u), the output is exactly that of
release 1.0 for the same input u.

Magnitude index
~~~~~~~~~~~~~~~

For a sample with signed parts I and Q, of 16 bits for u and of 17 bits for
u_A and u_B, the table index is computed from the exact integers

   P = I x I + Q x Q

   idx = 255 if P >= 2^30, otherwise isqrt(P >> 14)

where isqrt(x) is the largest integer r with r x r <= x. For P < 2^30 the
shifted value is below 65536, so idx is never above 255. The index is the
magnitude m of the sample quantized to 8 bits with full scale 1.0, that is
the bin floor(256 m) clamped to 255.

The joint index of a sample is computed by the same rule from P_J = P_A + P_B,
the sum of the powers of its u_A and u_B. It is the quantized magnitude
sqrt(abs(u_A)^2 + abs(u_B)^2), which carries the cross terms of the two bands
that a sum of one-band tables cannot hold. The four indices are computed for
both samples of every clock. A part of 2^15 or more in magnitude makes its
index 255 in any case, so saturating the 17-bit parts to 16 bits before
squaring gives the same indices. The hardware computes the square root with
the exact digit-by-digit method, two result bits per clock, and needs no
divide.

Table word and product
~~~~~~~~~~~~~~~~~~~~~~

A table word holds the gain g = gI + j gQ as {gQ[31:16], gI[15:0]}, each part
signed Q2.14. The data sample d = dI + j dQ of a branch is its signal source
sample with 17-bit parts, u being sign-extended. Each branch forms the exact
products

   pI_b = dI x gI - dQ x gQ

   pQ_b = dI x gQ + dQ x gI

which are signed integers in units of 2^-29 (34 bits). The branch terms are
summed exactly, and each part of the output is

   y = sat16((sum + 2^13) >> 14)

with an arithmetic shift and saturation to -32768 and +32767. A part that
saturates marks its sample as saturated. ``o_sat`` counts the samples of the
output beat that are marked, and it is zero when the output beat is not valid
or is bypassed.

Branches above ``NUM_BRANCHES`` do not exist and contribute nothing. A table
that holds 16384 (1.0) in every entry of branch 0, with m_0 = 0 and l_0 = 0,
and zero in every other branch, gives y[n] = u[n - 2].

Bypass
~~~~~~

``i_bypass`` is sampled in the clock in which a beat enters and travels with
the beat, so it may change in any clock. A bypassed beat leaves ``LATENCY``
clocks later with its own two u samples unchanged, which puts the bypassed
signal two samples ahead of the predistorted one. The samples of a bypassed
beat still count as history for later beats.

Latency and markers
-------------------

.. list-table:: Timing figures
   :header-rows: 1
   :widths: 40 12 48

   * - Figure
     - Value
     - Note
   * - ``LATENCY``
     - 18
     - clocks from a beat at ``i_stream`` to the same beat at ``o_stream``
   * - data delay of the predistorted path
     - 38
     - samples, ``LATENCY`` clocks plus two samples
   * - swap decision stage
     - 7
     - clocks after the beat entered
   * - select stage (branch settings used)
     - 8
     - clocks after the beat entered
   * - table read stage (bank used)
     - 9
     - clocks after the beat entered
   * - memory response
     - 4
     - clocks after the request

``valid``, ``sym``, ``flip`` and ``dl`` leave with their beat. The output
samples of a beat whose ``valid`` is low are zero.

Table banks
-----------

Every branch has two banks, and each bank is two 256 x 32 one-port memories
(``crb_ram_1rw``) with the same contents, one for each sample of the clock.
The bank named by ``o_bank`` is active. The datapath reads it, always both
copies in the same clock, and nothing else reaches it. The other bank is the
shadow bank, which only the memory bus and the engine write port reach.
Every memory output is registered before use.

Memory bus
~~~~~~~~~~

The bus addresses the shadow bank with ``addr[11:8]`` as the branch and
``addr[7:0]`` as the entry. A request in clock t is answered on ``o_mem_rsp``
in clock t + 4, one response per request, for reads and writes alike.

.. list-table:: Memory bus responses
   :header-rows: 1
   :widths: 40 14 46

   * - Request in clock t
     - err
     - Effect
   * - branch at or above ``NUM_BRANCHES``
     - 1
     - nothing
   * - read or write while ``i_lut_own`` is high in clock t
     - 1
     - nothing
   * - write while ``o_swap_pending`` is high in clock t
     - 1
     - nothing
   * - other write
     - 0
     - the word is written into both copies of the shadow bank
   * - other read
     - 0
     - ``rdata`` is the word from copy 0 of the shadow bank

``rdata`` is zero for writes and for refused requests. Reads are accepted
while a swap is pending. A write in the same clock as ``i_swap_req`` is
accepted, because ``o_swap_pending`` is still low, and it lands in the bank that
the swap brings in. The bus works normally during a chain reset.

The bank is chosen in clock t + 1, where the memory is accessed. It is the
bank that is shadow during clock t, except for a read in the clock just before
``o_swap_done``. Such a read is served from the bank that has just become
shadow, which is the bank that was active until then. A write can never meet
that case, because ``o_swap_pending`` is still high. A read that follows a
write to the same word by one clock or more returns the new word. Memory
contents are not reset.

Engine write port
~~~~~~~~~~~~~~~~~

An engine write in clock t (``i_lut_wr.valid`` high) is registered and lands
in clock t + 1. It writes ``data[b]`` into entry ``i_lut_wr.entry`` of both
copies of the shadow bank of every branch b below ``NUM_BRANCHES``, in the one
clock. Data of branches at or above ``NUM_BRANCHES`` and the ``chain`` field
are ignored. The engine must keep ``i_lut_own`` high and ``o_swap_pending``
low in clock t, so the bank cannot flip before the write lands. A write in the
clock of ``i_swap_req`` is allowed and goes active with that swap.

The memory bus and the engine reach the shadow bank through the same access
port of each branch. They never meet, because the bus decides ownership in the
clock its request arrives and also lands one clock later. A bus request in the
last clock with ``i_lut_own`` low is accepted and lands before any engine write
can, and every later request is refused until ``i_lut_own`` falls. Reads and
writes of the engine and the bus therefore never share a clock.

Swap
----

A swap exchanges the banks and copies ``i_tap`` into the active settings at
one beat, the swap beat, so that a table and its settings always change
together.

1. ``i_swap_req`` is high for one clock. ``o_swap_pending`` is high from the
   next clock on. A request while ``o_swap_pending`` is high changes nothing.
2. The swap beat is the first beat with ``sym`` set that is in the decision
   stage, seven clocks after it entered, in a clock where ``o_swap_pending``
   is high and ``i_flush`` and ``i_swap_withdraw`` are low. It is therefore the first ``sym`` beat that
   entered in clock t with ``o_swap_pending`` high in clock t + 7.
3. The swap beat and every later beat take all four settings of every branch
   from ``i_tap`` as it is in clock t + 8 and read their tables from the new
   active bank.
   The reads of all branches and both samples of a beat always come from one
   bank.
4. In clock t + 9 ``o_bank`` has flipped, ``o_tap_active`` holds the new
   settings, ``o_swap_done`` is high for one clock and ``o_swap_pending`` is
   low. The new shadow bank accepts writes from that clock on.

``i_swap_withdraw`` high in clock w cancels the pending swap, and
``o_swap_pending`` is low from clock w + 1. No swap beat is decided in clock
w. The one exception is a swap beat decided in clock w - 1, which is in the
select stage in clock w. That swap completes as above (``o_swap_done`` in
clock w + 1) and the withdrawal has no effect. A withdrawal in the clock of
``i_swap_req`` cancels the request. A withdrawal without a pending swap
changes nothing.

A swap between tables built for one band and tables built for two bands is an
ordinary swap. The tables and the four settings of every branch change
together at the swap beat, and nothing else in the chain changes, so no
sample is predistorted with tables of one kind and the sources of the other.

Software must have the response of its last write before it requests a swap.
The register file refuses changes to ``CRB_CH_DPD_TAP`` while a swap is
pending, so ``i_tap`` is stable from the request to the swap.

Reset and chain reset
---------------------

The full reset sets bank 0 active, the active settings to zero
(m_b = 0, l_b = 0, source u, index idx(u)), ``o_swap_pending`` low, the sample history to zero and every
beat in flight to idle. A memory request presented in a reset clock is
ignored. A request in clock t gets no response if ``i_rst_n`` is low in any of
clocks t + 1 to t + 3, but an accepted write is still applied when clock t
itself was not a reset clock. The same holds for an engine write.

``i_flush`` high in clock c has these effects:

* Every beat that entered in clocks c - 17 to c leaves as an idle beat (all
  fields zero), and its ``o_sat`` is zero.
* Every sample of a beat that entered in or before clock c counts as zero in
  the history of the beats that enter after clock c, in u, u_A and u_B alike.
* ``o_bank``, the active settings, the table contents and a pending swap are
  kept. A pending swap completes at the first ``sym`` beat that reaches the
  decision stage after the flush. A swap that was decided in clock c - 1 (its
  beat in the decision stage, no flush) still completes in clock c + 1 even
  though its beat is removed.

Assertions
----------

The module carries concurrent assertions for these rules:

* the datapath never reads the shadow bank,
* the memory bus never writes the active bank,
* the bank selects of all branches are equal in every clock, so one sample
  never mixes banks,
* the bank flips only at a swap beat that carries ``sym``,
* ``o_swap_done`` and a flip of ``o_bank`` occur in the same clock, and
  ``o_swap_pending`` is high in the clock before,
* every request gets its response exactly four clocks later, and a write
  while a swap is pending is refused,
* an engine write arrives only while ``i_lut_own`` is high and no swap is
  pending,
* a bus write lands only when its request arrived with ``i_lut_own`` low, a
  request that arrives while ``i_lut_own`` is high is refused, and the engine
  and the bus never reach the shadow bank in the same clock,
* a withdrawal clears the pending swap unless the swap beat is in the select
  stage.

Protection rule
---------------

The protection unit (``crb_protect``) compares the mean power of the
actuator's output with that of its input over the same window. The input
power must be delayed by the actuator's data delay (2 x ``LATENCY`` + 2
samples) so that both windows cover the same signal. The ratio is evaluated
only when the window's input power is above a programmed floor, because at
the end of a downlink burst the input falls to zero first and the ratio of
two small powers would trip the unit falsely.
