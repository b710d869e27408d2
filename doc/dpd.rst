DPD actuator
============

The actuator ``crb_dpd_actuator`` predistorts one chain with a generalized
memory polynomial built from look-up tables. Every output sample is the sum of
``NUM_BRANCHES`` branch terms, and each term is a delayed input sample
multiplied by a complex gain that a table looks up from the magnitude of
another delayed input sample. The tables sit in ping-pong banks. Software
fills the shadow bank through the memory bus and swaps it in on a symbol
marker, together with the branch delays, so that every output sample sees
one complete table set. While the adaptation engine owns the chain's tables,
it writes the shadow bank through its own write port instead of software.

Ports
-----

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
     - ``crb_stream_t``
     - input samples u, two per clock
   * - ``o_stream``
     - out
     - ``crb_stream_t``
     - output samples y, two per clock
   * - ``i_bypass``
     - in
     - logic
     - pass the input through unchanged (in the chain, CRB_CH_CTRL.DPD_BYPASS
       OR the bypass output of the protection unit)
   * - ``i_tap[b]``
     - in
     - ``crb_dpd_tap_t``
     - shadow branch delays (``mem_delay`` m, ``lag`` l), from the engine
       for a swap that the engine requested and from CRB_CH_DPD_TAP for one
       that software requested
   * - ``o_tap_active[b]``
     - out
     - ``crb_dpd_tap_t``
     - branch delays in use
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

The input samples are numbered u[n] in time order, u[2k] being ``sample[0]``
and u[2k+1] being ``sample[1]`` of the k-th input beat. A sample of a beat
whose ``valid`` is low counts as zero. Each branch b has a data delay m_b
(0 to 3) and a lag l_b (-2 to +2), taken from its active tap. The output is

   y[n] = sum over b of u[n - 2 - m_b] x LUT_b(idx(u[n - 2 - m_b - l_b]))

so the samples reach back from u[n] to u[n - 7]. Output sample y[n] is carried
by the output beat with the same number as the input beat of u[n]. The look-ahead
of two samples keeps a lead (negative l_b) causal, and it makes the data delay
of the predistorted path ``LATENCY`` clocks plus two samples.

Magnitude index
~~~~~~~~~~~~~~~

For a sample with signed 16-bit parts I and Q (Q1.15), the table index is

   P = I x I + Q x Q (unsigned, 0 to 2^31)

   idx = 255 if P >= 2^30, otherwise isqrt(P >> 14)

where isqrt(x) is the largest integer r with r x r <= x. For P < 2^30 the
shifted value is below 65536, so idx is never above 255. The index is the
magnitude m of the sample quantized to 8 bits with full scale 1.0, that is
the bin floor(256 m) clamped to 255. The hardware computes the square root
with the exact digit-by-digit method, two result bits per clock, and needs no
divide.

Table word and product
~~~~~~~~~~~~~~~~~~~~~~

A table word holds the gain g = gI + j gQ as {gQ[31:16], gI[15:0]}, each part
signed Q2.14. For a data sample d = dI + j dQ each branch forms the exact
products

   pI_b = dI x gI - dQ x gQ

   pQ_b = dI x gQ + dQ x gI

which are signed integers in units of 2^-29 (33 bits). The branch terms are
summed exactly (37 bits), and each part of the output is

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
clocks later with its own two input samples unchanged, which puts the bypassed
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
   * - select stage (branch delays used)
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

A swap exchanges the banks and copies ``i_tap`` into the active delays at one
beat, the swap beat, so that a table and its delays always change together.

1. ``i_swap_req`` is high for one clock. ``o_swap_pending`` is high from the
   next clock on. A request while ``o_swap_pending`` is high changes nothing.
2. The swap beat is the first beat with ``sym`` set that is in the decision
   stage, seven clocks after it entered, in a clock where ``o_swap_pending``
   is high and ``i_flush`` and ``i_swap_withdraw`` are low. It is therefore the first ``sym`` beat that
   entered in clock t with ``o_swap_pending`` high in clock t + 7.
3. The swap beat and every later beat take their branch delays from ``i_tap``
   as it is in clock t + 8 and read their tables from the new active bank.
   The reads of all branches and both samples of a beat always come from one
   bank.
4. In clock t + 9 ``o_bank`` has flipped, ``o_tap_active`` holds the new
   delays, ``o_swap_done`` is high for one clock and ``o_swap_pending`` is
   low. The new shadow bank accepts writes from that clock on.

``i_swap_withdraw`` high in clock w cancels the pending swap, and
``o_swap_pending`` is low from clock w + 1. No swap beat is decided in clock
w. The one exception is a swap beat decided in clock w - 1, which is in the
select stage in clock w. That swap completes as above (``o_swap_done`` in
clock w + 1) and the withdrawal has no effect. A withdrawal in the clock of
``i_swap_req`` cancels the request. A withdrawal without a pending swap
changes nothing.

Software must have the response of its last write before it requests a swap.
The register file refuses changes to ``CRB_CH_DPD_TAP`` while a swap is
pending, so ``i_tap`` is stable from the request to the swap.

Reset and chain reset
---------------------

The full reset sets bank 0 active, the active delays to zero
(m_b = 0, l_b = 0), ``o_swap_pending`` low, the sample history to zero and every
beat in flight to idle. A memory request presented in a reset clock is
ignored. A request in clock t gets no response if ``i_rst_n`` is low in any of
clocks t + 1 to t + 3, but an accepted write is still applied when clock t
itself was not a reset clock. The same holds for an engine write.

``i_flush`` high in clock c has these effects:

* Every beat that entered in clocks c - 17 to c leaves as an idle beat (all
  fields zero), and its ``o_sat`` is zero.
* Every sample of a beat that entered in or before clock c counts as zero in
  the history of the beats that enter after clock c.
* ``o_bank``, the active delays, the table contents and a pending swap are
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
