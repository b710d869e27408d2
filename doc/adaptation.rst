Adaptation engine
=================

The adaptation engine rebuilds the predistortion tables of one chain at a time
by indirect learning. It captures the chain's DPD output x and the observation
receiver's view y of the PA output, aligns y to x and divides it by the loop
gain to give v, fits a postdistorter from v to x over up to 24 basis functions,
and loads the fitted polynomial into the chain's LUT shadow bank, which the
actuator swaps in at the next symbol marker. The engine is one instance,
``crb_adapt_engine``, shared by all chains, and its units work in sequence.

.. list-table:: Units of one iteration
   :header-rows: 1
   :widths: 18 58 24

   * - Unit
     - Work
     - Budget (clocks, K = 24)
   * - ``crb_capture``
     - 16,384 samples of x and of y into two buffers, two per clock, with the
       capture figures of the acceptance checks
     - 9,216
   * - ``crb_align``
     - coarse lag, fine delay, inverse loop gain, quality, then six passes of
       aligned pairs (v[n], x[n])
     - 22,000
   * - ``crb_corr_accum``
     - block exponents, upper triangle of R = Phi^H Phi and r = Phi^H x into
       the problem memory
     - 52,000
   * - ``crb_solver``
     - damped Cholesky solution of R c = r into the coefficient store
     - 8,000
   * - ``crb_lut_synth``
     - twelve branch tables of 256 entries into the shadow bank
     - 4,000
   * - ``crb_adapt_seq``
     - chain selection, settling, acceptance, swap request
     - swap within one symbol

The whole iteration, from capture start to the LUT swap, must end within
150,000 clocks.

Basis and model
---------------

Basis entry j of the 24-entry basis table names a branch b_j and a power k_j
(0 to 7), or is unused. With the data delay m_b and the lag l_b of branch b,

   phi_j[n] = v[n - m_b] abs(v[n - m_b - l_b])^k_j

and the fitted predistorter is LUT_b(r) = sum of c_j r^k_j over the used
entries j with b_j = b. Samples of v outside the 8,192 pairs of a pass are
zero in the basis. The basis table and the branch table are copied at capture
start into the iteration configuration (``crb_fit_cfg_t``), and every unit of
the iteration uses that copy.

Besides its delays, each branch of the branch table carries a signal source
and an index source (CRB_ADAPT_TAP SOURCE and INDEX), with the values and
meaning of the actuator's branch settings (DPD actuator, Transfer function).
The engine copies them with the delays and hands all four fields to the
actuator at an engine swap. The fit does not read them. It forms every basis
function from v and abs(v) as above, whatever SOURCE and INDEX say, so a
branch table with band sources goes to the actuator as written while its
tables are fitted as if every branch used u and abs(u).

Block scaling
-------------

Each basis function j has a block exponent e_j, and the DPD output has its own
exponent e_x (entry 24 of the exponent list), chosen by the accumulator so
that the scaled values phi~_j = phi_j 2^e_j and x~ = x 2^e_x fill their
mantissas. The accumulator builds R~ and r~ from the scaled values, the solver
solves R~ c~ = r~, and the synthesizer undoes the scaling with

   c_j = c~_j 2^(e_j - e_x)

Interfaces between the units
----------------------------

The types are defined in the package ``crb_adapt_pkg``.

.. list-table:: Unit boundaries
   :header-rows: 1
   :widths: 22 22 56

   * - From, to
     - Signals
     - Rule
   * - capture to alignment
     - ``crb_cap_rd_t``, ``crb_cap_rdata_t``
     - Word reads of both buffers at independent addresses, data
       ``CAP_RD_LATENCY`` clocks after the request. The alignment engine is
       the only reader while the engine owns the buffers.
   * - alignment to accumulator
     - ``crb_fit_pair_t``
     - The accumulator pulses a pass request, and the alignment engine answers
       with exactly 8,192 pairs on consecutive clocks, ``first`` on pair 0 and
       ``last`` on pair 8,191. Every pass of an iteration carries the same
       pairs. There is no backpressure.
   * - accumulator to solver
     - problem memory read port, ``crb_prob_entry_t``, ``crb_block_exp_t``
     - Entry (a, b) of the upper triangle, a <= b, is at address
       24 a - a (a - 1) / 2 + (b - a), and r~_a at 300 + a. A read returns
       its entry ``PROB_RD_LATENCY`` clocks later. An entry holds the real and
       imaginary parts as 48-bit integers in units of 2^-30. The 25 block
       exponents are held stable from accumulation done to the next start.
   * - solver to synthesizer and registers
     - ``crb_scomplex_t`` coefficient store
     - 24 coefficients c~_j in the solver format, zero for unused entries,
       held from solution done to the next solver start.
   * - synthesizer to the chains
     - ``crb_lut_wr_t``
     - One entry of all twelve branches per clock into the shadow bank of the
       named chain. A branch word holds {Q[31:16], I[15:0]} in Q2.14, as a
       software write does.

Engine ports
------------

``crb_adapt_engine`` has the parameters ``NUM_CHAINS`` (1 to 4) and
``NUM_BRANCHES`` (1 to 12). Array ports are indexed by chain c.

.. list-table:: Ports of crb_adapt_engine
   :header-rows: 1
   :widths: 24 6 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock and full reset
   * - ``i_dpd_out[c]``
     - in
     - ``crb_stream_t``
     - DPD actuator output of chain c, the TX reference and its ``dl``
   * - ``i_gate_open[c]``
     - in
     - logic
     - output conditioner gate of chain c fully open
   * - ``i_chain_flush[c]``
     - in
     - logic
     - chain reset of chain c
   * - ``i_swap_pending[c]``, ``i_swap_done[c]``
     - in
     - logic
     - swap state of the actuator of chain c
   * - ``o_lut_own[c]``
     - out
     - logic
     - the engine owns the LUT shadow bank and branch settings of chain c
   * - ``o_swap_req[c]``
     - out
     - logic
     - one-clock swap request, only while owned
   * - ``o_swap_withdraw[c]``
     - out
     - logic
     - one-clock withdrawal of an outstanding engine request
   * - ``o_lut_tap[c][b]``
     - out
     - ``crb_dpd_tap_t``
     - branch settings of the engine's table, valid while owned
   * - ``o_lut_wr``
     - out
     - ``crb_lut_wr_t``
     - shadow bank writes of the synthesizer, a register
   * - ``i_obs_tdata``, ``i_obs_tvalid``
     - in
     - 64 bits, logic
     - observation beat
   * - ``o_obs_tready``
     - out
     - logic
     - high in clock t exactly when ``i_rst_n`` was high and RESET was clear
       in clock t - 1
   * - ``i_sw_obs_chain_sel``
     - in
     - 2 bits
     - CRB_OBS_CTRL.CHAIN_SEL
   * - ``o_obs_chain_sel``
     - out
     - 2 bits
     - RF switch select
   * - ``i_reg_cmd[k]``, ``o_reg_rsp[k]``
     - in, out
     - ``crb_reg_cmd_t``, ``crb_reg_rsp_t``
     - register blocks 0x8000 (k = 0) and 0x9000 (k = 1)
   * - ``o_irq``
     - out
     - logic
     - any enabled pending interrupt of block 0x8000
   * - ``i_cap_req``, ``o_cap_rsp``
     - in, out
     - ``crb_cap_req_t``, ``crb_mem_rsp_t``
     - capture regions of the memory port, answered four clocks later

Every unit of the engine is reset by the full reset and by the adaptation
reset. The register blocks, the ownership logic and the response path of the
capture regions are reset by the full reset alone, so a memory port request
that meets the adaptation reset still gets its response four clocks later.

Solver number format
--------------------

The solver format has a sign bit, an 8-bit exponent with bias 127 and a 27-bit
fraction behind a hidden one, so the significand has 28 bits. An exponent of
zero is the value zero, and there are no subnormals, infinities or NaNs.
Registers that hold a solver value use the binary32 layout: a write sets the
top 23 fraction bits and clears the other four (a zero exponent reads as zero),
and a read shows the top 23 fraction bits. An exponent of 255 is a finite
solver value but reads as an infinity or NaN image in binary32. The ranges
of the solver's 48-bit inputs keep a coefficient below 2^128 without the
overflow flag, so a coefficient register is not expected to show that
exponent. No test drives a coefficient there.

Ownership
---------

While a chain's adaptation is enabled, the engine owns that chain's LUT shadow
bank and the branch settings that go with it. Memory port accesses to the bank
and register writes of CRB_CH_SWAP and CRB_CH_DPD_TAP for the chain answer an
error. The engine writes the bank only through the synthesizer and requests
the swap itself. Clearing the enable, a chain reset of that chain or the
adaptation reset aborts the chain's iteration and withdraws a swap that the
engine requested and the actuator has not yet performed. Ownership returns to
software once the engine has stopped writing and has withdrawn its request,
and a status bit shows it.

A swap takes the branch settings of the side that requested it. The chain
records, with every request that makes a swap pending, whether
``o_lut_own[c]`` is high, and the swap beat then takes ``o_lut_tap[c]`` if it
was and CRB_CH_DPD_TAP otherwise. A software swap that is still pending when
ENABLE[c] is set therefore completes with the software settings, as the
interface chapter requires of a pending swap.

The handshake runs per chain on the register bit ENABLE[c] of CRB_ADAPT_ENABLE
and the bit RESET of CRB_ADAPT_CTRL. The engine holds chain ``c`` while
ENABLE[c] is set and RESET is clear. For a register write applied in clock a
the timing is as follows.

.. list-table:: Ownership timing of chain c
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Clocks
   * - ENABLE[c] set (RESET clear)
     - ``o_lut_own[c]`` high from a + 2
   * - ENABLE[c] cleared, or RESET set
     - the last synthesizer write to the chain is in a + 1 at the latest,
       ``o_swap_withdraw[c]`` is high in a + 2 if a request is outstanding,
       and ``o_lut_own[c]`` is low from a + 3
   * - chain reset, ``i_chain_flush[c]`` first high in clock f
     - the last synthesizer write to the chain is in f at the latest and
       ``o_swap_withdraw[c]`` is high in f + 1 if a request is outstanding.
       Ownership is kept.

A request is outstanding from the clock of ``o_swap_req[c]`` until the clock
before ``i_swap_done[c]``. After an ENABLE[c] clear or a RESET set, a swap done
in the clock of the withdrawal or in the clock after it was decided before the
withdrawal reached the actuator. It has taken place, and the withdrawal then
has no effect. Under a chain reset the actuator decides no swap while the
flush is high, so a swap done in f + 1 at the latest stands and a later one
is never made. ``o_swap_req[c]`` and
``o_lut_wr`` for chain ``c`` occur only while ``o_lut_own[c]`` is high. An ENABLE[c] that is set
again while its release runs takes effect after the release, so
``o_lut_own[c]`` is low for at least one clock. ``o_lut_tap[c]`` is loaded
with the branch table of the iteration copy when the synthesizer starts on
chain ``c`` while the chain is still held, and is kept until the next such
start. A start decided in the clock before the release begins loads nothing. It is zero
after the full reset.

Sequencer
---------

The sequencer ``crb_adapt_seq`` picks a chain, sets the RF switch, waits for
the switch to settle and for a downlink period, and then runs the units one
after the other. Each unit starts with a one-clock start pulse and ends with a
one-clock done pulse. The clock after every done pulse is a check clock, in
which the sequencer evaluates the acceptance checks of that step, so the next
unit starts two clocks after the done pulse of the unit before it. The capture
is the exception. Its figures settle after its done pulse, so its check clock
follows the first clock after the done pulse in which the capture engine is
no longer busy.

Modes
~~~~~

CRB_ADAPT_CTRL.MODE selects one of three modes. The sequencer reads MODE only
while it is idle, so a change takes effect with the next iteration.

.. list-table:: Modes
   :header-rows: 1
   :widths: 18 82

   * - MODE
     - Behavior
   * - 0, continuous
     - Iterations follow each other over the eligible chains in round robin
       for as long as one chain is eligible.
   * - 1, single
     - A write of CRB_ADAPT_START.START runs one iteration on the chain in
       CRB_ADAPT_START.CHAIN.
   * - 2, capture only
     - A write of CRB_ADAPT_START.START runs the settling, the lead-in and the
       capture on the chain in CRB_ADAPT_START.CHAIN, records the capture
       figures and then holds the capture buffers for software (state HOLD)
       until a write of CRB_ADAPT_START.RELEASE. No acceptance check is
       applied and nothing is counted. The one exception is a lead-in
       time-out, which is rejected and counted as uplink and goes from END to
       IDLE, so the buffers are not held. The chain need not be enabled.

A chain is eligible while the engine holds it (ENABLE[c] set, RESET clear,
``o_lut_own[c]`` high) and it is not in chain reset (``i_chain_flush[c]``
low). In continuous mode the sequencer, while idle, selects the first eligible
chain in the order l + 1, l + 2, and so on modulo ``NUM_CHAINS``, where l is
the chain of the last iteration (``NUM_CHAINS`` - 1 after either reset). A
chain in chain reset is thereby skipped. In single mode the start pulse reaches the sequencer
in the clock after the apply clock. If the chain is not eligible in that clock
the request is dropped and nothing is counted. In capture-only mode the same
holds for a chain in chain reset.

Steps of an iteration
~~~~~~~~~~~~~~~~~~~~~

Clock t0 is the idle clock in which the sequencer selects chain c. The table
gives the steps in order. "Done" is the done pulse of the unit of that step.

.. list-table:: Iteration steps
   :header-rows: 1
   :widths: 14 8 78

   * - State
     - Code
     - Clocks and exit
   * - IDLE
     - 0
     - at least one clock, the selection is made in its last clock t0
   * - SETTLE
     - 1
     - exactly HOLDOFF + 1 clocks, t0 + 1 to t0 + 1 + HOLDOFF.
       ``o_obs_chain_sel`` shows c from t0 + 1.
   * - LEAD_IN
     - 2
     - from t1 = t0 + 2 + HOLDOFF to the first clock t2 in which ``dl`` of
       ``i_dpd_out[c]`` is high in t2 and in each of the LEAD_IN clocks before
       it, all of them in this state. With CHECK_OFF set, t2 = t1. If no such
       clock comes by t1 + T - 1, where T is LEAD_IN_TIMEOUT, the lead-in
       times out.
   * - CAPTURE
     - 3
     - capture start pulse in s = t2 + 1, until the first clock tf after the
       capture's done pulse in which the capture engine is not busy. The
       sequencer gives the capture engine a holdoff and a lead-in of zero, so
       the TX window starts in s + 2.
   * - CHECK
     - 11
     - one clock, tf + 1 after the capture and the clock after the done pulse
       of every other unit, acceptance checks of the step
   * - ALIGN
     - 4
     - start in tf + 2, until the alignment estimates are done
   * - ACCUM
     - 5
     - start two clocks after the alignment estimates, until done
   * - SOLVE
     - 6
     - start two clocks after the accumulation, until done
   * - SYNTH_WAIT
     - 7
     - from two clocks after the solution to the first clock with
       ``i_swap_pending[c]`` low, at least one clock
   * - SYNTH
     - 8
     - start in the clock after SYNTH_WAIT, until done
   * - SWAP
     - 9
     - ``o_swap_req[c]`` in the first clock, two clocks after the synthesis
       done pulse, until ``i_swap_done[c]`` in clock ts
   * - END
     - 12
     - one clock, after ts, after a rejecting check, or after the check clock
       of the capture in capture-only mode. Counters, interrupt status and
       CRB_ADAPT_LAST_RESULT change at its end.
   * - HOLD
     - 10
     - capture-only mode after a capture that was not rejected, from the
       clock after END to the clock after the apply clock of RELEASE
   * - DRAIN
     - 13
     - after an abort, until the first clock in which no unit is busy, at
       least one clock

IDLE follows END, DRAIN and HOLD. In continuous mode the next selection can
therefore be made in the clock after END. The configuration copy of the
iteration is taken at the edge between t2 and t2 + 1, so it holds the register
values of clock t2. CRB_ADAPT_LAST_CLOCKS receives ts - s.

Lead-in time-out
~~~~~~~~~~~~~~~~

The lead-in wait lasts at most T clocks, t1 to t1 + T - 1, where T is the
value of CRB_ADAPT_LEAD_IN_TIMEOUT held in the selection clock t0. A
qualifying clock in t1 + T - 1 still starts the capture. Otherwise the
iteration is rejected as uplink (reason 0) in that clock, and END follows in
t1 + T. The rejection is counted, sets REJECT and is recorded in
CRB_ADAPT_LAST_RESULT like any other, and LAST_CAPTURE keeps its figures
because no capture ran. In capture-only mode the buffers are not held. In
continuous mode the next selection can be made in the clock after END and
starts from the chain after c, so a chain without downlink costs the round
robin HOLDOFF + T + 3 clocks per visit, 11.4 ms with the reset values. With
CHECK_OFF set there is no wait and therefore no time-out.

Because the first qualifying clock is t1 + LEAD_IN at the earliest, every wait
times out when T is not above LEAD_IN. T should exceed LEAD_IN by the longest
uplink stretch of the TDD pattern, so that a chain with downlink is never
rejected for want of a lead-in.

The waits on ``dl`` in LEAD_IN, on ``i_swap_pending`` in SYNTH_WAIT and on the
symbol marker in SWAP are the only variable parts of an iteration. The other
steps take the fixed durations stated in the unit chapters. The LUT synthesizer
takes 53 + 256 ``NUM_BRANCHES`` clocks from its start to its done pulse, 3,125
clocks in the shipped build.

Abort
~~~~~

An iteration on chain c is aborted in any clock from SETTLE to SWAP, the check
clocks included, in which ``i_chain_flush[c]`` is high or, outside
capture-only mode, the engine does not hold the chain. The sequencer is in
DRAIN from the next clock, starts no unit, requests no swap and stops the
synthesizer, which writes nothing from the next clock on. A swap done in the
abort clock completes the iteration instead. A swap that the actuator decided
before the withdrawal reached it still completes, as the ownership section
gives, and since the sequencer has left the iteration by then, that iteration
is not counted. The capture, alignment, accumulator and solver units have no
abort of their own, so DRAIN waits for a running one to finish.
A start pulse or swap request in the abort clock still goes out. DRAIN waits
for that unit, and the request is withdrawn.
An aborted iteration is not counted, raises no interrupt and does not change
CRB_ADAPT_LAST_RESULT. The figures of a check clock in which the iteration is
aborted are written as in any other check clock. The next selection starts
after chain c.

Observation chain select
~~~~~~~~~~~~~~~~~~~~~~~~

``o_obs_chain_sel`` shows the sequencer's chain while the engine drives the
switch, and CRB_OBS_CTRL.CHAIN_SEL (``i_sw_obs_chain_sel``) otherwise. The
engine drives the switch in every clock in which the sequencer is not idle or
an ENABLE bit is set, unless CTRL.OBS_OVERRIDE is set. Both conditions are
register outputs. After a write of ENABLE, CTRL.OBS_OVERRIDE or CRB_OBS_CTRL
the port changes from the clock after the apply clock, and after a change of
sequencer state from the first clock of the new state. Between iterations the
port keeps the chain of the last iteration, which is chain 0 after either
reset. OBS_OVERRIDE gives the switch
to software at all times. The sequencer rejects an iteration whose switch
shows another chain during SETTLE or LEAD_IN, and the capture engine flags a
change of the switch from the capture start to the end of its windows.

Capture buffers
~~~~~~~~~~~~~~~

The engine owns the capture buffers (``i_own`` of the capture engine and
CRB_ADAPT_STATUS.BUFFERS) in exactly these clocks:

* the check clock after the capture, outside capture-only mode, whatever the
  checks decide,
* every clock of ALIGN and ACCUM,
* the check clocks after the alignment and after the accumulation, and
* every clock of DRAIN in which the capture engine is not busy, outside
  capture-only mode.

The buffers are free again from the clock of the solver start pulse, and from
END after a check that rejects. The capture engine refuses memory port
accesses while it is busy or owned, as its chapter states. Otherwise the
buffers hold the last capture and software reads them. In capture-only mode
the buffers are never owned, and HOLD keeps them from being overwritten until
RELEASE.

Capture acceptance
------------------

The sequencer rejects an iteration, counts the reason for the chain and goes
on with the next chain when one of the checks below fails. The checks of a step
are made in its check clock, and when several fail in one check clock the
first in the table is counted. Each rejected iteration is counted exactly once.

.. list-table:: Rejection reasons
   :header-rows: 1
   :widths: 5 17 10 68

   * - r
     - Reason
     - Check after
     - Test
   * - 0
     - uplink
     - lead-in, capture
     - ``dl`` was low in the capture window (capture figure UPLINK), or the
       lead-in timed out
   * - 1
     - switch moved
     - settling, capture
     - ``o_obs_chain_sel`` differed from the chain in a clock of SETTLE or
       LEAD_IN, which rejects at once, or changed during the capture (capture
       figure SWITCH_MOVED)
   * - 2
     - observation gap
     - capture
     - ``i_obs_tvalid`` dropped in the capture window (GAP)
   * - 3
     - ADC clipping
     - capture
     - clip count above CLIP.LIMIT
   * - 4
     - low power
     - capture
     - TX power under TX_POWER_MIN or observation power under OBS_POWER_MIN
   * - 5
     - low peak
     - alignment
     - v_peak under PEAK_MIN. A fit over a narrow amplitude range says nothing
       about the higher LUT entries.
   * - 6
     - gate closed
     - capture
     - The output conditioner's gate was not fully open (``i_gate_open``
       low) in a clock of the capture window, the observation delay included
       (GATE_CLOSED). A trip that closes the gate during the gain estimation
       would otherwise give a loop gain that is too low.
   * - 7
     - poor alignment
     - alignment
     - quality_low or lag_edge
   * - 8
     - ill-conditioned
     - solution
     - a solver flag, or a coefficient set that is all zero
   * - 9
     - LUT overflow
     - synthesis
     - saturated LUT entries above SAT_LIMIT

Reasons 0 to 7 are the capture checks. CTRL.CHECK_OFF disables them together
with the lead-in wait, so that a test can drive any capture into the solver.
Reasons 8 and 9 always apply. A coefficient set whose 48 parts all have a zero
exponent is never swapped in, whatever CHECK_OFF says, and an all-zero or
uplink-only capture therefore ends as ill-conditioned with no swap. Note that
the synthesizer has already written the shadow bank when reason 9 is found.
The bank is not swapped and the next accepted iteration rewrites it.

LUT synthesis
-------------

The synthesizer ``crb_lut_synth`` converts the coefficients to fixed point,
gathers them per branch and power, and evaluates every branch polynomial with
Horner's rule at the bin centres r_i = (i + 0.5)/256, one branch entry per
clock. It collects the branch values of one entry and writes them together as
one ``crb_lut_wr_t`` word into the shadow bank of the chain.

Coefficient conversion
~~~~~~~~~~~~~~~~~~~~~~

Each part (real or imaginary) of a coefficient c~_j with sign s, exponent E
and fraction f becomes an integer A in units of 2^-18 of c_j. With the block
exponents e_j and e_x,

   n = 136 + e_x - e_j - E

   M = 0 if E = 0

   M = 2^28 - 1 if E > 0 and n < 0

   M = floor((2^27 + f) 2^-n + 1/2) otherwise

   A = M, or -M if s = 1

Because the significand is below 2^28, M never exceeds 2^28 - 1. The parts of
the used entries are then added per branch b and power k in ascending j,

   a_b,k = sat(a_b,k + A_j)

where every sum is saturated to -(2^28 - 1) to 2^28 - 1. Unused entries, powers
without an entry and branches without an entry give zero.

Evaluation
~~~~~~~~~~

With the alignment result v_peak of the iteration, P = min(255,
floor(v_peak / 128)) and u = 2 min(i, P) + 1, each part of entry i of branch b
is

   p_7 = a_b,7

   p_k = floor((p_(k+1) u + 256) / 512) + a_b,k,  k = 6 down to 0

   LUT = sat16(floor((p_0 + 8) / 16))

where sat16 clamps to -32768 to 32767. Because every a_b,k lies within 2^28 -
1 of zero, every p_k fits in 32 bits and only the last step saturates. The
real part gives I[15:0] and the imaginary part Q[31:16] of the Q2.14 word.
Entries above bin P are computed at bin P, so they hold its value. A word
counts as saturated when either part clamps, and the count over all written
words, the held ones included, is compared with SAT_LIMIT. Branches from
``NUM_BRANCHES`` to 11 are written as zero.

Timing
~~~~~~

The synthesizer takes the chain and v_peak in its start clock s and reads the
coefficients, block exponents and basis copy in clocks s + 1 to s + 24.
``o_lut_wr`` of the engine carries entry i in clock s + 52 + ``NUM_BRANCHES``
(i + 1), and the done pulse follows in clock s + 53 + 256 ``NUM_BRANCHES``.
``crb_dfe_top`` registers ``o_lut_wr`` once per chain, so the entry reaches
the engine write port of the actuator one clock later and lands in the shadow
bank one clock after that, as the DPD actuator chapter gives. A stop from the
sequencer ends the work at once, and no write follows it.

Structure
~~~~~~~~~

Two converters, one per part, take one basis entry per clock through three
pipeline stages (shift amount, shift, rounding), and the result is added into
a table of 12 branches by 8 powers of 29-bit coefficients per part. The table
is held in flip-flops because every Horner step reads its own power in every
clock. The evaluator is one pipeline per part of seven Horner steps of three
stages each. A step splits p into two 16-bit halves, multiplies each by the
9-bit u, adds the partial products, and adds the coefficient together with the
rounding constant, which sits below the coefficient's lowest bit, so the
rounding costs no extra adder. The branch of each evaluation travels with it
and selects the coefficient of its step. Two output stages round and saturate,
and a collection register assembles the branches of one entry.

Configuration of an iteration
-----------------------------

The basis table and the branch table are copied when a capture starts, and
the whole iteration (accumulation, solution and synthesis) uses that copy.
Software writes during the iteration take effect at the next one. The branch
settings of a LUT bank are written with the table and change with it at the
swap marker, as the DPD actuator chapter describes, so a table and its
settings are never used apart. The capture, alignment and solver settings are
taken from the registers in the clock before the start pulse of the unit that
uses them.

Adaptation reset
----------------

CRB_ADAPT_CTRL.RESET resets the engine alone. The transmit path runs on, and
the active LUT banks and the chains' own registers are untouched. For a write
that sets RESET in apply clock a and a write that clears it in apply clock b,
the sequencer and the units see their reset in clocks a + 1 to b, so they are
idle from a + 2 and run again from b + 1. ``o_obs_tready`` is low from a + 2
to b + 1, and ownership is released as the ownership table gives. The engine
requests no swap while in reset, so a half-written shadow bank is never
swapped in. The bank belongs to software afterwards, and it must be rewritten
before software swaps it in.

.. list-table:: Registers during the adaptation reset
   :header-rows: 1
   :widths: 34 66

   * - Register
     - Behavior
   * - CTRL, ENABLE, capture settings, lead-in time-out, thresholds, solver
       settings, basis table and branch table
     - kept and writable. ENABLE bits stay set, and the chains are held again
       when RESET clears.
   * - CRB_ADAPT_START
     - writes of START or RELEASE refused
   * - CRB_ADAPT_STATUS
     - STATE reads IDLE and CHAIN 0, IN_RESET reads 1, SW_OWN follows the
       handshake
   * - interrupt status and enable, counters, last figures
     - kept, cleared only by software. Nothing counts during the reset.
   * - COEF_RE, COEF_IM
     - zero, because the reset clears the solver's store

Registers
---------

The engine answers two register blocks, 0x8000 (control, status and figures)
and 0x9000 (basis table, branch table and coefficients). Each answers one
clock after the command, with the access types and error rules of the
interface specification. Offsets not listed are unmapped, as are registers of
chains from ``NUM_CHAINS`` and branches from ``NUM_BRANCHES`` up. Bits not
listed read 0 and ignore writes. The interrupt of block 0x8000 is
CRB_IRQ_STATUS bit 16, and block 0x9000 has none.

Block 0x8000
~~~~~~~~~~~~

.. list-table:: Registers of block 0x8000
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - CRB_ADAPT_CTRL
     - RW
     - 0x00000000
     - mode, check disable, switch override, adaptation reset
   * - 0x004
     - CRB_ADAPT_ENABLE
     - RW
     - 0x00000000
     - adaptation enable per chain
   * - 0x008
     - CRB_ADAPT_START
     - WO
     - 0x00000000
     - start and release
   * - 0x00C
     - CRB_ADAPT_STATUS
     - RO
     - see fields
     - sequencer state and ownership
   * - 0x010
     - CRB_ADAPT_IRQ_STATUS
     - W1C
     - 0x00000000
     - sticky events
   * - 0x014
     - CRB_ADAPT_IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enables, same bits
   * - 0x020
     - CRB_ADAPT_HOLDOFF
     - RW
     - 0x00000200
     - switch settling in clocks, 15:0
   * - 0x024
     - CRB_ADAPT_LEAD_IN
     - RW
     - 0x00000100
     - downlink lead-in in clocks, 15:0
   * - 0x028
     - CRB_ADAPT_OBS_DELAY
     - RW
     - 0x00000000
     - observation delay in clocks, 9:0
   * - 0x02C
     - CRB_ADAPT_CLIP
     - RW
     - 0x00007FFF
     - clip level and clip count limit
   * - 0x030
     - CRB_ADAPT_TX_POWER_MIN
     - RW
     - 0x00000001
     - TX power threshold, 31:0
   * - 0x034
     - CRB_ADAPT_OBS_POWER_MIN
     - RW
     - 0x00000001
     - observation power threshold, 31:0
   * - 0x038
     - CRB_ADAPT_PEAK_MIN
     - RW
     - 0x00004000
     - v_peak threshold, 15:0
   * - 0x03C
     - CRB_ADAPT_RHO
     - RW
     - 0x0000E666
     - alignment quality threshold rho, Q0.16 in 15:0
   * - 0x040
     - CRB_ADAPT_SAT_LIMIT
     - RW
     - 0x00000000
     - saturated LUT entries allowed, 11:0
   * - 0x044
     - CRB_ADAPT_LEAD_IN_TIMEOUT
     - RW
     - 0x00400000
     - lead-in time-out in clocks, 23:0
   * - 0x050
     - CRB_ADAPT_LAMBDA
     - RW
     - 0x39000000
     - solver damping lambda (2^-13)
   * - 0x054
     - CRB_ADAPT_DAMP_FLOOR
     - RW
     - 0x33800000
     - solver damping floor (2^-24)
   * - 0x058
     - CRB_ADAPT_DIAG_FLOOR
     - RW
     - 0x37800000
     - solver diagonal floor (2^-16)
   * - 0x05C
     - CRB_ADAPT_CROSS_FLOOR
     - RW
     - 0x37800000
     - solver cross-vector floor (2^-16)
   * - 0x060
     - CRB_ADAPT_EPSILON
     - RW
     - 0x35800000
     - solver pivot ratio epsilon (2^-20)
   * - 0x080
     - CRB_ADAPT_LAST_RESULT
     - RO
     - 0x00000000
     - outcome of the last iteration
   * - 0x084
     - CRB_ADAPT_LAST_CAPTURE
     - RO
     - 0x00000000
     - capture flags and clip count
   * - 0x088
     - CRB_ADAPT_LAST_TX_POWER
     - RO
     - 0x00000000
     - capture TX power
   * - 0x08C
     - CRB_ADAPT_LAST_OBS_POWER
     - RO
     - 0x00000000
     - capture observation power
   * - 0x090
     - CRB_ADAPT_LAST_OBS_PEAK
     - RO
     - 0x00000000
     - capture observation peak
   * - 0x094
     - CRB_ADAPT_LAST_ALIGN
     - RO
     - 0x00000000
     - lag, fine delay and alignment flags
   * - 0x098
     - CRB_ADAPT_LAST_GAIN_I
     - RO
     - 0x00000000
     - inverse loop gain, real part, sign extended
   * - 0x09C
     - CRB_ADAPT_LAST_GAIN_Q
     - RO
     - 0x00000000
     - inverse loop gain, imaginary part, sign extended
   * - 0x0A0
     - CRB_ADAPT_LAST_V_PEAK
     - RO
     - 0x00000000
     - v_peak, 15:0
   * - 0x0A4
     - CRB_ADAPT_LAST_ILL
     - RO
     - 0x00000000
     - solver flags and the all-zero flag
   * - 0x0A8
     - CRB_ADAPT_LAST_SAT
     - RO
     - 0x00000000
     - saturated LUT entries, 11:0
   * - 0x0AC
     - CRB_ADAPT_LAST_CLOCKS
     - RO
     - 0x00000000
     - clocks from capture start to swap done
   * - 0x100 + 0x40 × c
     - CRB_ADAPT_CNT_DONE(c)
     - WC
     - 0x00000000
     - iterations of chain c that ended in a swap
   * - 0x104 + 0x40 × c + 4 × r
     - CRB_ADAPT_CNT_REJECT(c, r)
     - WC
     - 0x00000000
     - rejections of chain c for reason r (0 to 9)

.. list-table:: Fields of block 0x8000
   :header-rows: 1
   :widths: 26 10 16 48

   * - Register
     - Bits
     - Field
     - Meaning
   * - CTRL
     - 1:0
     - MODE
     - 0 continuous, 1 single, 2 capture only. A write of 3 is refused.
   * - CTRL
     - 4
     - CHECK_OFF
     - capture checks and the lead-in wait disabled
   * - CTRL
     - 5
     - OBS_OVERRIDE
     - ``o_obs_chain_sel`` always follows CRB_OBS_CTRL
   * - CTRL
     - 8
     - RESET
     - adaptation reset while set
   * - ENABLE
     - c
     - ENABLE[c]
     - adaptation of chain c enabled, the engine takes its LUT shadow bank
   * - START
     - 0
     - START
     - Writing 1 starts an iteration (single mode) or a capture (capture-only
       mode). Refused while MODE is 0, while STATE is not IDLE, and while
       RESET is set.
   * - START
     - 5:4
     - CHAIN
     - chain of the started iteration. A value not below ``NUM_CHAINS`` is
       refused when START is 1.
   * - START
     - 8
     - RELEASE
     - Writing 1 releases the held buffers. Refused while STATE is not HOLD.
   * - STATUS
     - 3:0
     - STATE
     - sequencer state code (table Iteration steps)
   * - STATUS
     - 5:4
     - CHAIN
     - chain of the current or last iteration. It reads 0 after either
       reset until the next selection.
   * - STATUS
     - 8
     - IN_RESET
     - RESET is set
   * - STATUS
     - 9
     - BUFFERS
     - the engine owns the capture buffers
   * - STATUS
     - 19:16
     - SW_OWN[c]
     - software owns the LUT shadow bank of chain c (``o_lut_own[c]`` low)
   * - IRQ_STATUS
     - 0
     - DONE
     - an iteration ended in a swap
   * - IRQ_STATUS
     - 1
     - REJECT
     - an iteration was rejected
   * - IRQ_STATUS
     - 2
     - ILL
     - an iteration was rejected as ill-conditioned
   * - IRQ_STATUS
     - 3
     - CAPTURED
     - a capture-only capture is held
   * - LEAD_IN_TIMEOUT
     - 23:0
     - T
     - lead-in time-out in clocks, 1 to 2^24 - 1, reset 2^22. A write that
       leaves T at zero is refused.
   * - CLIP
     - 14:0
     - LEVEL
     - clip level of the observation samples (capture chapter)
   * - CLIP
     - 30:16
     - LIMIT
     - clip count allowed
   * - LAST_RESULT
     - 1:0
     - CHAIN
     - chain of the iteration
   * - LAST_RESULT
     - 4
     - SWAPPED
     - the iteration ended in a swap
   * - LAST_RESULT
     - 5
     - REJECTED
     - the iteration was rejected
   * - LAST_RESULT
     - 11:8
     - REASON
     - rejection reason r, 0 unless REJECTED
   * - LAST_CAPTURE
     - 14:0
     - CLIP_COUNT
     - clipped observation samples
   * - LAST_CAPTURE
     - 16
     - UPLINK
     - capture figure uplink
   * - LAST_CAPTURE
     - 17
     - SWITCH_MOVED
     - capture figure switch moved
   * - LAST_CAPTURE
     - 18
     - GAP
     - capture figure observation gap
   * - LAST_CAPTURE
     - 19
     - GATE_CLOSED
     - capture figure gate closed
   * - LAST_ALIGN
     - 7:0
     - LAG
     - coarse lag
   * - LAST_ALIGN
     - 13:8
     - FRAC
     - fine delay
   * - LAST_ALIGN
     - 16
     - GAIN_SAT
     - inverse gain saturated
   * - LAST_ALIGN
     - 17
     - QUALITY_LOW
     - correlation quality under rho
   * - LAST_ALIGN
     - 18
     - LAG_EDGE
     - lag on the edge of the search window
   * - LAST_ILL
     - 0
     - PIVOT
     - solver flag pivot
   * - LAST_ILL
     - 1
     - NO_CROSS
     - solver flag no_cross
   * - LAST_ILL
     - 2
     - NO_SIGNAL
     - solver flag no_signal
   * - LAST_ILL
     - 3
     - ZERO
     - The coefficient set was all zero. This is also the case whenever a
       solver flag is set, because the solver then leaves its store at zero.

The meaning and units of the capture and alignment figures are given in the
capture and alignment chapter. The figures of a step are written at the end of
its check clock, also in capture-only mode. LAST_RESULT is written at the end
of every END, and LAST_CLOCKS only at the end of an END that follows a swap.
A rejected iteration leaves the figures of the steps it did not reach
unchanged. LAST_CLOCKS saturates at 0xFFFFFFFF.

In capture-only mode, LAST_RESULT after a held capture shows its chain with
SWAPPED, REJECTED and REASON at 0. After a lead-in time-out in that mode it
shows the chain, REJECTED at 1 and REASON 0, as in the other modes.

Interrupt bits are set at the end of END, and a rejection for reason 8 sets
both REJECT and ILL. ``o_irq`` is the OR over IRQ_STATUS AND IRQ_ENABLE,
without a further register. Counters are 32 bits wide, saturate at 0xFFFFFFFF,
count at the end of END and are cleared by any write. The solver settings are
binary32 images as the solver number format gives, so a write with a zero
exponent reads back as zero.

Block 0x9000
~~~~~~~~~~~~

.. list-table:: Registers of block 0x9000
   :header-rows: 1
   :widths: 20 24 10 14 32

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000 + 4 × j
     - CRB_ADAPT_BASIS(j)
     - RW
     - default table
     - basis entry j, 0 to 23
   * - 0x080 + 4 × b
     - CRB_ADAPT_TAP(b)
     - RW
     - default table
     - settings of branch b for the engine's tables
   * - 0x100 + 8 × j
     - CRB_ADAPT_COEF_RE(j)
     - RO
     - 0x00000000
     - real part of c~_j, binary32 image
   * - 0x104 + 8 × j
     - CRB_ADAPT_COEF_IM(j)
     - RO
     - 0x00000000
     - imaginary part of c~_j, binary32 image

.. list-table:: Fields of block 0x9000
   :header-rows: 1
   :widths: 22 10 14 54

   * - Register
     - Bits
     - Field
     - Meaning
   * - BASIS(j)
     - 3:0
     - BRANCH
     - branch b_j. A value not below ``NUM_BRANCHES`` is refused.
   * - BASIS(j)
     - 6:4
     - POWER
     - power k_j, 0 to 7
   * - BASIS(j)
     - 8
     - USED
     - the entry is part of the basis
   * - TAP(b)
     - 1:0
     - MEM
     - data delay m_b, 0 to 3 samples
   * - TAP(b)
     - 6:4
     - LAG
     - lag l_b, two's complement, -2 to +2 (3, -3 and -4 are refused)
   * - TAP(b)
     - 9:8
     - SOURCE
     - signal source: 0 u, 1 u_A, 2 u_B (3 is refused)
   * - TAP(b)
     - 13:12
     - INDEX
     - index source: 0 abs(u), 1 abs(u_A), 2 abs(u_B), 3 joint magnitude

A refusal is decided on the fields after the byte lanes are merged. The
coefficient registers read the solver's store. It holds the last solution
from the clock of the solver's done pulse through the clock of the next start
pulse. It reads zero from the clock after a start pulse to the clock before
the done pulse, and after either reset.

The reset values form a memory polynomial over four branches with data delays
0 to 3, lag 0, three powers on the first branch and fewer on the others. Every
branch resets to source u and index abs(u).

.. list-table:: Default basis and branch table
   :header-rows: 1
   :widths: 14 14 12 12 16 32

   * - Entry j
     - BASIS(j)
     - Branch
     - Power
     - TAP of branch
     - Note
   * - 0, 1, 2
     - 0x100, 0x110, 0x120
     - 0
     - 0, 1, 2
     - 0x00
     - m = 0
   * - 3, 4
     - 0x101, 0x111
     - 1
     - 0, 1
     - 0x01
     - m = 1
   * - 5, 6
     - 0x102, 0x112
     - 2
     - 0, 1
     - 0x02
     - m = 2
   * - 7
     - 0x103
     - 3
     - 0
     - 0x03
     - m = 3
   * - 8 to 23
     - 0x000
     -
     -
     -
     - unused, TAP of branches 4 to 11 is 0x00

In a build with fewer branches, an entry whose default branch is not below
``NUM_BRANCHES`` resets to 0x000.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table:: Outcomes in the engine's registers
   :header-rows: 1
   :widths: 36 64

   * - Requests that meet
     - Outcome
   * - Counter clear and count at the end of END
     - The counter holds the count of the clearing edge.
   * - W1C write and an interrupt set at the end of END
     - The bit stays set.
   * - Read of a figure, counter or status and its update
     - The read returns the value held in the apply clock.
   * - START and a change of MODE, RESET or STATE
     - Decided by MODE, RESET and STATE in the apply clock of START.
   * - START of single mode and a chain that leaves eligibility
     - Decided in the clock after the apply clock. A chain that is not
       eligible then drops the request.
   * - RELEASE and HOLD
     - Decided by STATE in the apply clock.
   * - BASIS or TAP write and the capture start
     - The copy holds the values of clock t2. A write applied in t2 reaches
       the next iteration.
   * - Write of a setting during an iteration
     - HOLDOFF, LEAD_IN and LEAD_IN_TIMEOUT are taken in the selection
       clock t0, so a write applied in t0 or later, one during a running
       lead-in wait included, reaches the next iteration. A unit takes
       its own settings (the capture unit OBS_DELAY and the clip level, the
       alignment unit RHO, the solver LAMBDA, DAMP_FLOOR, DIAG_FLOOR,
       EPSILON and CROSS_FLOOR) held in the clock before its start pulse
       p, so a write applied in p - 2 or earlier reaches it and one applied
       in p - 1 or p reaches the next iteration. A check uses
       the thresholds of its check clock.
   * - ENABLE[c] cleared with apply clock a and a swap done of chain c
     - The iteration is aborted in a + 1 and the withdrawal is sent in
       a + 2. A swap done in a + 1 or earlier completes the iteration, which
       counts as done. A swap done in a + 2 or a + 3 stands, but the
       iteration has already been aborted and is not counted. A swap that
       would have been done in a + 4 or later is withdrawn.
   * - RESET set and the end of an iteration (END in clock a + 1)
     - Nothing counts. No interrupt is set, LAST_RESULT and LAST_CLOCKS keep
       their values, no counter counts, and a capture-only capture is not
       held. Figures written at the end of the check clock stay written.
   * - RESET set with apply clock a and a swap done of the engine's
       request
     - A swap done in a + 1 to a + 3 stands and is not counted, as nothing
       counts during the reset. A swap that would have been done in a + 4
       or later is withdrawn.
   * - ENABLE[c] cleared and set again before ownership has returned
     - The release completes first, then ownership returns.
   * - ENABLE[c] cleared, RESET set or chain reset, and a synthesizer write
     - The writes stop as the ownership table gives. Writes already made stay
       in the shadow bank.
   * - CRB_OBS_CTRL write while the engine drives the switch
     - The value is stored and reaches the port when the engine stops driving
       it.
