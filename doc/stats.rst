Statistics and protection
=========================

Two units watch the sample streams of the chains. The statistics unit
``crb_stats`` measures the power distribution of one selected stream over a
window that software starts, and it keeps free-running counters of CFR peaks
and of the saturation points inside the upconverter. The protection unit
``crb_protect`` checks the mean power at the output of every predistorter and
the power gain of the predistorter in consecutive windows. It closes the
output gate or bypasses the predistorter when a limit is exceeded.

Both units are external register blocks of ``crb_regs``. The statistics unit
is block 4 at 0xC000 and the protection unit is block 5 at 0xD000. Each
answers a register command in the clock after it, exactly as the chain
registers do. The clock in which ``crb_regs`` presents a command is the apply
clock of the APB transfer. Writes take effect at the end of it, and reads
return the values held in it. Offsets that are not listed below answer with
an error, including those of chains, stages and carriers beyond the build
parameters. Bits not listed in a field table read 0 and ignore writes. Access
types and errors are those of the interface specification, and a refused
write changes nothing.

In this chapter "clock t" is the clock in which a port of the unit has the
value named. A register written at the end of clock t shows its new value in
clock t + 1. The power of a sample with signed 16-bit parts I and Q is

   p = I x I + Q x Q

an unsigned integer from 0 to 2^31. The power of a beat is the sum of the
powers of its two samples, or zero when the beat's ``valid`` is low.

Statistics unit
---------------

Ports
~~~~~

.. list-table:: Ports of crb_stats
   :header-rows: 1
   :widths: 28 6 20 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock and synchronous full reset, active low
   * - ``i_cfr_in[c]``
     - in
     - ``crb_stream_t``
     - upconverter output of chain ``c`` (CFR input)
   * - ``i_dpd_in[c]``
     - in
     - ``crb_stream_t``
     - actuator input of chain ``c`` (CFR output), the output of the last
       CFR stage delayed by the band splitter's 18 clocks
   * - ``i_dpd_out[c]``
     - in
     - ``crb_stream_t``
     - predistorter output of chain ``c``
   * - ``i_peak_det[c][s]``
     - in
     - ``crb_event_t``
     - peaks detected by CFR stage ``s``, 0 to 2 per clock
   * - ``i_peak_drop[c][s]``
     - in
     - ``crb_event_t``
     - peaks dropped by CFR stage ``s``, never more than detected in the same
       clock
   * - ``i_duc_sat[c][k]``
     - in
     - ``crb_duc_sat_t``
     - saturation events of carrier ``k`` of the upconverter
   * - ``i_reg_cmd``
     - in
     - ``crb_reg_cmd_t``
     - register command of block 0xC000
   * - ``o_reg_rsp``
     - out
     - ``crb_reg_rsp_t``
     - register response, one clock after the command
   * - ``o_irq``
     - out
     - logic
     - level, DONE AND its enable

The parameters ``NUM_CHAINS``, ``NUM_CARRIERS`` and ``NUM_STAGES`` size the
arrays.

Window measurement
~~~~~~~~~~~~~~~~~~

A window measures one stream, given by the CHAIN and TAP fields of
CRB_STATS_CTRL. It lasts LENGTH counted beats. A beat is counted when its
``valid`` is set and, if DL_ONLY is set, its ``dl`` is set as well. Beats of
the stream that are not counted leave every result unchanged, so a window
waits while its chain is in reset or idle. Over the 2 x LENGTH samples of
the counted beats the window gives these results:

.. list-table:: Window results
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Value
   * - SAMPLES
     - number of counted samples, always 2 x LENGTH
   * - POWER (HI and LO)
     - sum of p over the counted samples, 64 bits
   * - PEAK
     - largest p among the counted samples
   * - CCDF(j), j = 0 to 15
     - number of counted samples with p at or above THRESH(j), compared as
       unsigned 32-bit integers

LENGTH is limited to 0x7FFFFFFF, so SAMPLES fits in 32 bits and POWER below
2^63. None of these results can saturate.

Software writes CRB_STATS_CTRL, CRB_STATS_LENGTH and the thresholds, then
writes 1 to CRB_STATS_CMD.START. The unit copies CHAIN, TAP, DL_ONLY, LENGTH
and all sixteen thresholds at the end of the apply clock of the START. The
running window uses only these copies, so writes to the settings during a
window take effect at the next START.

Window timing
~~~~~~~~~~~~~

Let clock a be the apply clock of the START. The window takes the counted
beats of the selected port from clock a + 1 on. The beat counted as number
LENGTH is the last beat, and it arrives in clock t_e. Beats after clock t_e
are not taken. The results registers are loaded at the end of clock t_e + 5,
DONE is set at the same edge, and both read with their new values from clock
t_e + 6. BUSY reads 1 from clock a + 1 to clock t_e + 5.

Until the results registers are loaded, a read returns the results of the
previous completed window, or zero after the full reset. The results stay
unchanged until the next window completes, so software can read POWER_LO and
POWER_HI at any time after DONE without tearing.

Restart and abort
~~~~~~~~~~~~~~~~~

CRB_STATS_CMD has two action bits, START and ABORT, both taken from byte lane
0. A write of 1 to START while BUSY is 1 restarts the measurement. The
running window is discarded, nothing is loaded into the results registers
for it and DONE is not set for it, and a new window begins as given above.
A write of 1 to ABORT discards the running window in the same way and starts
none, so BUSY reads 0 from the clock after its apply clock. When both bits
are written as 1 the write acts as a START. A START or ABORT that finds BUSY at
0 discards nothing. The decision uses BUSY in the apply clock, so a START
whose apply clock is t_e + 5 discards the window that would have completed at
that edge.

Peak counters
~~~~~~~~~~~~~

For every chain ``c`` and CFR stage ``s`` the unit counts the detected,
allocated and dropped peaks. The allocated count adds
``i_peak_det[c][s]`` - ``i_peak_drop[c][s]`` of each clock. The counters
follow the rules of the Counters section of the interface specification.
They are 32 bits wide and saturate at 0xFFFFFFFF, the events at the ports of
``crb_stats`` in clock t are in the counter from clock t + 2, and any write
to a counter clears it. The counter then holds the events that would have
been added at the clearing edge. Only software and the full reset clear the
counters, and they keep counting during a chain reset.

Upconverter saturation counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gain, half-band and x3 stages of each carrier limit their results
without reporting them in the chain registers. ``crb_duc`` reports them on
``o_car_sat[k]`` (``crb_duc_sat_t``), one entry per carrier, and the
statistics unit counts them per chain, carrier and stage with the same
counter rules as the peak counters. A sample counts as saturated when its I
part, its Q part or both were limited. For a slot s of carrier ``k`` (slot
clock s at the upconverter ports, see the upconverter chapter) the events
are reported as follows.

.. list-table:: Saturation events of crb_duc
   :header-rows: 1
   :widths: 16 28 12 44

   * - Field
     - Limited value
     - Count
     - Clock at ``o_car_sat``
   * - ``gain``
     - x[n] after the carrier gain
     - 0 or 1
     - s + 5, when slot s was valid and ``i_flush`` was low in clocks s to
       s + 2
   * - ``halfband``
     - u[2n] of the half-band filter
     - 0 or 1
     - s + 13, when slot s was valid and ``i_flush`` was low in clocks s to
       s + 10
   * - ``interp``
     - the two samples of x3 pair c = 0, 1, 2
     - 0 to 2
     - s + 22 + c, the clock in which the pair leaves ``o_stream``, when
       the pair has ``valid`` set

In every other clock a field is zero. The half-band sample u[2n + 1] is a
delayed input sample and never saturates. The x3 events of a pair arrive
together with the pair, as ``o_comb_sat`` does.

Statistics interrupt
~~~~~~~~~~~~~~~~~~~~

CRB_STATS_IRQ_STATUS.DONE is set when a window loads its results. It stays
set until software writes 1 to it, and a load at the edge of the clearing
write keeps it set. ``o_irq`` is DONE AND CRB_STATS_IRQ_ENABLE.DONE, taken
from the two registers without a further flop.

Statistics registers
~~~~~~~~~~~~~~~~~~~~

In the table ``j`` is the threshold (0 to 15), ``c`` the chain, ``s`` the CFR
stage and ``k`` the carrier.

.. list-table:: Registers of block 0xC000
   :header-rows: 1
   :widths: 24 26 8 12 30

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - CRB_STATS_CTRL
     - RW
     - 0x00000000
     - stream selection
   * - 0x004
     - CRB_STATS_LENGTH
     - RW
     - 0x00001000
     - window length in counted beats
   * - 0x008
     - CRB_STATS_CMD
     - WO
     - 0x00000000
     - START and ABORT
   * - 0x00C
     - CRB_STATS_STATUS
     - RO
     - 0x00000000
     - bit 0 BUSY
   * - 0x010
     - CRB_STATS_IRQ_STATUS
     - W1C
     - 0x00000000
     - bit 0 DONE
   * - 0x014
     - CRB_STATS_IRQ_ENABLE
     - RW
     - 0x00000000
     - bit 0 DONE
   * - 0x020
     - CRB_STATS_SAMPLES
     - RO
     - 0x00000000
     - SAMPLES of the last window
   * - 0x024
     - CRB_STATS_POWER_LO
     - RO
     - 0x00000000
     - POWER bits 31:0
   * - 0x028
     - CRB_STATS_POWER_HI
     - RO
     - 0x00000000
     - POWER bits 63:32
   * - 0x02C
     - CRB_STATS_PEAK
     - RO
     - 0x00000000
     - PEAK of the last window
   * - 0x040 + 0x4 × j
     - CRB_STATS_THRESH(j)
     - RW
     - 0x00000000
     - power threshold j, compared with p
   * - 0x080 + 0x4 × j
     - CRB_STATS_CCDF(j)
     - RO
     - 0x00000000
     - CCDF(j) of the last window
   * - 0x100 + 0x40 × c + 0x10 × s
     - CRB_STATS_PEAK_DET(c, s)
     - WC
     - 0x00000000
     - peaks detected
   * - 0x104 + 0x40 × c + 0x10 × s
     - CRB_STATS_PEAK_ALLOC(c, s)
     - WC
     - 0x00000000
     - peaks given a pulse generator
   * - 0x108 + 0x40 × c + 0x10 × s
     - CRB_STATS_PEAK_DROP(c, s)
     - WC
     - 0x00000000
     - peaks dropped
   * - 0x200 + 0x40 × c + 0x10 × k
     - CRB_STATS_SAT_GAIN(c, k)
     - WC
     - 0x00000000
     - carrier gain saturations
   * - 0x204 + 0x40 × c + 0x10 × k
     - CRB_STATS_SAT_HALFBAND(c, k)
     - WC
     - 0x00000000
     - half-band saturations
   * - 0x208 + 0x40 × c + 0x10 × k
     - CRB_STATS_SAT_INTERP(c, k)
     - WC
     - 0x00000000
     - x3 interpolator saturations

.. list-table:: Fields of the statistics registers
   :header-rows: 1
   :widths: 24 10 12 54

   * - Register
     - Bits
     - Field
     - Meaning
   * - CRB_STATS_CTRL
     - 1:0
     - CHAIN
     - chain of the measured stream. A value not below ``NUM_CHAINS`` is
       refused.
   * - CRB_STATS_CTRL
     - 5:4
     - TAP
     - 0 CFR input (``i_cfr_in``), 1 CFR output (``i_dpd_in``), 2 DPD output
       (``i_dpd_out``). The value 3 is refused.
   * - CRB_STATS_CTRL
     - 8
     - DL_ONLY
     - count only beats with ``dl`` set
   * - CRB_STATS_LENGTH
     - 31:0
     - LENGTH
     - 1 to 0x7FFFFFFF beats. Other values are refused.
   * - CRB_STATS_CMD
     - 0
     - START
     - writing 1 starts a window, discarding a running one
   * - CRB_STATS_CMD
     - 1
     - ABORT
     - writing 1 discards a running window
   * - CRB_STATS_STATUS
     - 0
     - BUSY
     - a window runs or its results are not loaded yet
   * - CRB_STATS_IRQ_STATUS, CRB_STATS_IRQ_ENABLE
     - 0
     - DONE
     - a window loaded its results

The range checks apply to the value after the byte lanes are merged. A write
to CRB_STATS_CMD with ``i_pstrb[0]`` clear, or with bits 1:0 zero, has no
effect and no error.

Protection unit
---------------

Ports
~~~~~

.. list-table:: Ports of crb_protect
   :header-rows: 1
   :widths: 24 6 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock and synchronous full reset, active low
   * - ``i_chain_flush[c]``
     - in
     - logic
     - chain reset of chain ``c``, a level
   * - ``i_dpd_in[c]``
     - in
     - ``crb_stream_t``
     - predistorter input of chain ``c``
   * - ``i_dpd_out[c]``
     - in
     - ``crb_stream_t``
     - predistorter output of chain ``c``
   * - ``o_trip[c]``
     - out
     - logic
     - the POWER alarm of chain ``c``, to the trip input of its output
       conditioner
   * - ``o_bypass[c]``
     - out
     - logic
     - the RATIO alarm of chain ``c``, ORed with DPD_BYPASS into the bypass
       of its predistorter
   * - ``i_reg_cmd``
     - in
     - ``crb_reg_cmd_t``
     - register command of block 0xD000
   * - ``o_reg_rsp``
     - out
     - ``crb_reg_rsp_t``
     - register response, one clock after the command
   * - ``o_irq``
     - out
     - logic
     - level, any alarm AND its enable

The parameter ``NUM_CHAINS`` sizes the arrays. Every chain is checked by its
own instance of ``crb_protect_chain`` and is independent of the others.

Windows
~~~~~~~

Each chain checks consecutive windows of W = 2^WINDOW_LOG2 samples (64 to
4,096), that is B = W / 2 clocks, counted at ``i_dpd_out``. A clock in which
``i_chain_flush[c]`` is high, or which is the apply clock of an accepted
write to CRB_PROT_CH_CTRL(c), is a restart clock. A restart clock belongs to
no window, abandons the window that was running and cancels every decision
of the chain that is not yet made. Every other clock belongs to a window,
whatever ``valid`` and ``dl`` are. The next window starts in the first clock
after the restart clock that is not a restart clock itself, and after the
full reset in the first clock with ``i_rst_n`` high. Windows then follow each
other without a gap.

For the window of clocks t_0 to t_e = t_0 + B - 1 the unit forms two sums.

* S_out is the sum of the beat powers of ``i_dpd_out`` in clocks t_0 to t_e.
* S_in is the sum of PI(t) over the same clocks. PI(t) is the beat power of
  ``i_dpd_in`` in clock t - 19, or zero when ``i_chain_flush[c]`` was high or
  ``i_rst_n`` was low in any clock from t - 19 to t - 1.

The 19 clocks are the predistorter's data delay of 2 x ``DPD_LATENCY`` + 2 =
38 samples (the DPD actuator chapter, Protection rule), so that both sums
cover the same signal. S_in and S_out are at most 2^43 and are held in 44
bits.

Power check
~~~~~~~~~~~

The power check trips when POWER_EN is set and

   S_out > POWER_LIMIT x 2^WINDOW_LOG2

that is, when the mean power of the window exceeds POWER_LIMIT. The check is
decided in clock t_e + 5 with the register values of that clock. A trip sets
ALARM.POWER[c] at the end of clock t_e + 5, so ``o_trip[c]`` is high from
clock t_e + 6. The output conditioner then ramps its gate down as its chapter
gives (``i_trip`` acts like ``dl`` low).

Ratio check
~~~~~~~~~~~

RATIO_LIMIT R is an unsigned Q4.12 number, so the limit on the power gain of
the predistorter is R / 4096. The ratio check trips when RATIO_EN is set and
both of these hold:

   S_in > FLOOR x 2^WINDOW_LOG2

   4096 x S_out > R x S_in

The first condition keeps the check off when the input of the window is too
weak for a meaningful ratio. At the end of a downlink burst the input falls
to zero before the output, and without the floor the ratio of two small
powers would trip the unit. The product R x S_in is formed exactly over
several clocks from 16-bit partial products, and no division is used. The
enables, R, FLOOR and WINDOW_LOG2 are taken in clock t_e + 5, and the
decision is made in clock t_e + 9. A trip sets ALARM.RATIO[c] at the end of
clock t_e + 9, so ``o_bypass[c]`` is high from clock t_e + 10.

Decisions and alarms
~~~~~~~~~~~~~~~~~~~~

A window that ends in clock t_e makes its power decision in clock t_e + 5
and its ratio decision in clock t_e + 9. A decision is cancelled when any
clock from t_0 to the decision clock, inclusive, is a restart clock. At the
power decision of every window that is not cancelled, CRB_PROT_CH_OUT_POWER
and CRB_PROT_CH_IN_POWER are loaded with floor(S_out / W) and floor(S_in /
W), whether or not a check is enabled. They read the new values from clock
t_e + 6.

An alarm stays set until software writes 1 to its bit in CRB_PROT_ALARM.
``o_trip[c]`` and ``o_bypass[c]`` are the alarm bits themselves, so they fall
in the clock after the apply clock of the clearing write, and the gate ramps
up again if ``dl`` is high. A trip decided at the edge of the clearing write
keeps the alarm set. While the cause remains, the next window trips again.
Clearing an enable does not clear its alarm. A chain reset keeps the alarms.
``o_irq`` is the OR over the alarm bits AND their enables, taken from the
registers without a further flop.

Protection registers
~~~~~~~~~~~~~~~~~~~~

In the table ``c`` is the chain (0 to ``NUM_CHAINS`` - 1).

.. list-table:: Registers of block 0xD000
   :header-rows: 1
   :widths: 22 28 8 12 30

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - CRB_PROT_ALARM
     - W1C
     - 0x00000000
     - latched alarms, also the interrupt status
   * - 0x004
     - CRB_PROT_IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enables, same bits as CRB_PROT_ALARM
   * - 0x040 + 0x20 × c
     - CRB_PROT_CH_CTRL(c)
     - RW
     - 0x00000C00
     - enables and window length
   * - 0x044 + 0x20 × c
     - CRB_PROT_CH_POWER_LIMIT(c)
     - RW
     - 0xFFFFFFFF
     - mean power limit, in units of p
   * - 0x048 + 0x20 × c
     - CRB_PROT_CH_RATIO_LIMIT(c)
     - RW
     - 0x0000FFFF
     - bits 15:0 R, power gain limit in Q4.12
   * - 0x04C + 0x20 × c
     - CRB_PROT_CH_FLOOR(c)
     - RW
     - 0x00000000
     - mean input power floor of the ratio check, in units of p
   * - 0x050 + 0x20 × c
     - CRB_PROT_CH_OUT_POWER(c)
     - RO
     - 0x00000000
     - mean output power of the last decided window
   * - 0x054 + 0x20 × c
     - CRB_PROT_CH_IN_POWER(c)
     - RO
     - 0x00000000
     - mean delayed input power of the last decided window

.. list-table:: Fields of the protection registers
   :header-rows: 1
   :widths: 28 10 16 46

   * - Register
     - Bits
     - Field
     - Meaning
   * - CRB_PROT_ALARM, CRB_PROT_IRQ_ENABLE
     - c
     - POWER[c]
     - the power check of chain ``c`` tripped
   * - CRB_PROT_ALARM, CRB_PROT_IRQ_ENABLE
     - 8 + c
     - RATIO[c]
     - the ratio check of chain ``c`` tripped
   * - CRB_PROT_CH_CTRL(c)
     - 0
     - POWER_EN
     - power check enabled
   * - CRB_PROT_CH_CTRL(c)
     - 1
     - RATIO_EN
     - ratio check enabled
   * - CRB_PROT_CH_CTRL(c)
     - 11:8
     - WINDOW_LOG2
     - window of 2^WINDOW_LOG2 samples, 6 to 12. Other values are refused.

Bits of chains beyond ``NUM_CHAINS`` read 0 and ignore writes in
CRB_PROT_ALARM and CRB_PROT_IRQ_ENABLE.

Concurrent requests
-------------------

.. list-table:: Outcomes in both units
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - START or ABORT and the loading of a window's results
     - Decided by BUSY in the apply clock. A START or ABORT with apply clock
       t_e + 5 or earlier discards the window.
   * - Write to CRB_STATS_CTRL, CRB_STATS_LENGTH or a threshold during a
       window
     - Written at once, used from the next START.
   * - Read of a results register in the clock of its loading
     - Returns the old value, the value held in the apply clock.
   * - W1C write to DONE and a window loading its results
     - DONE stays set.
   * - Counter clear and increment
     - The counter holds the increment of the clearing edge.
   * - W1C write to an alarm and a trip of that alarm
     - The alarm stays set and its output stays high.
   * - Write to CRB_PROT_CH_CTRL(c) and a window of chain ``c``
     - The apply clock is a restart clock. The running window and every
       decision of the chain not yet made are cancelled, and the next window
       starts in the clock after the apply clock.
   * - Write to a limit or the floor and a decision
     - The decision uses the value held in clock t_e + 5, so a write with
       apply clock t_e + 4 or earlier counts.
   * - Chain reset and a decision
     - A flush clock is a restart clock, so every decision not yet made is
       cancelled. Alarms already set are kept.

Assertions
----------

Both units carry concurrent assertions. In the statistics unit they check
that every register command gets its response in the next clock and no error
response carries data, that the settings stay in range, that no stage drops
more peaks than it detects in one clock, that a window loads exactly 2 x
LENGTH samples, that a window ends only after the previous one has loaded, and
that the window stops at its last beat. In the protection unit they check the
register responses, that an alarm falls only at a clearing write or a full reset and never
belongs to a chain that is not built, that the window count stays below B, that
a trip comes only from a decision, and that the window sums stay at or below
W x 2^31. The counters assert that they never wrap and hold at 0xFFFFFFFF.

Counter proof
-------------

No simulation reaches the saturation of a 32-bit counter, so the counter
module ``crb_sat_counter``, which serves the chain registers and the
statistics unit, is proved with SymbiYosys at the shipped width of 32 bits. ``make formal-counter`` runs the proofs in prove
mode (k-induction with the smtbmc engine and bitwuzla, induction depth 4), so
a pass holds for every reachable state and not only up to a depth. The inputs
are free, apart from the event count, which is assumed to be at most 2.

.. list-table:: Properties of the counter proof
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement, for the clock after a clock with ``i_rst_n`` high
   * - ``a_reset``
     - after a clock with ``i_rst_n`` low the count is zero
   * - ``a_never_wraps``
     - without a clear the count never decreases
   * - ``a_holds_full``
     - without a clear a count of 0xFFFFFFFF stays 0xFFFFFFFF
   * - ``a_saturating_add``
     - without a clear the count is the old count plus the events, limited
       to 0xFFFFFFFF
   * - ``a_clear_wins``
     - after a clear the count equals the events of the clearing clock

Each property is one expression over registered history, and the same
properties run as concurrent assertions in a Verilator simulation of an
8-bit counter that saturates thousands of times. Two cover statements show
that saturation and a clear of a full counter are reachable. Two deliberate
test bugs, applied to copies of ``crb_sat_counter`` in the build folder (the
saturation removed, and the clear ignored), must each make the proof fail
with a counterexample.

.. list-table:: Results of make formal-counter
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Result
   * - proof of ``crb_sat_counter``
     - pass (basecase and induction)
   * - covers of ``crb_sat_counter``
     - both reached
   * - test bug, saturation removed
     - proof fails, as required
   * - test bug, clear ignored
     - proof fails, as required
   * - simulation twin, 8-bit counter
     - no assertion fails in 20,000 clocks
