Crabapple-DFE interface specification
=====================================

Crabapple-DFE is a four-chain transmit digital front end. Each chain takes up
to four carriers at 122.88 Msps, upconverts and combines them, reduces the
crest factor in three peak cancellation stages, predistorts the result and
conditions it for the DAC. Every chain moves two samples per clock on one
368.64 MHz clock. One adaptation engine, shared by the chains, rebuilds the
predistortion tables from the observation receiver, and a statistics unit and
a protection unit watch the chains. Software sees the block through an APB4
register port and an AXI4 memory port, and the sample streams enter and leave
through AXI4-Stream ports.

The block is built with five parameters. The shipped build uses the largest
value of each, and reduced builds answer every register and memory address of
a missing chain, carrier, stage or branch with an error.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Shipped
     - Meaning
   * - ``NUM_CHAINS``
     - 1 to 4
     - 4
     - transmit chains
   * - ``NUM_CARRIERS``
     - 1 to 4
     - 4
     - carriers per chain
   * - ``NUM_STAGES``
     - 1 to 3
     - 3
     - CFR stages per chain
   * - ``NUM_GENERATORS``
     - 1 to 8
     - 8
     - pulse generators per CFR stage
   * - ``NUM_BRANCHES``
     - 1 to 12
     - 12
     - DPD branches per chain

Ports
-----

All ports are synchronous to ``i_clk``. Array ports are indexed by chain
``c`` and carrier ``k``.

.. list-table:: Ports of crb_dfe_top
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 368.64 MHz
   * - ``i_rst_n``
     - in
     - 1
     - full reset, synchronous, active low
   * - ``i_car_tdata[c][k]``
     - in
     - 32
     - carrier sample, Q in bits 31:16 and I in bits 15:0, signed Q1.15
   * - ``i_car_tvalid[c][k]``
     - in
     - 1
     - carrier sample valid
   * - ``o_car_tready[c][k]``
     - out
     - 1
     - carrier sample accepted, low in reset and chain reset
   * - ``o_dac_tdata[c]``
     - out
     - 64
     - two samples {Q1, I1, Q0, I0}, sample 0 first in time
   * - ``o_dac_tvalid[c]``
     - out
     - 1
     - DAC beat valid, high in clock t exactly when ``i_rst_n`` was high in
       clock t - 1
   * - ``i_dac_tready[c]``
     - in
     - 1
     - DAC sink ready, expected high
   * - ``i_obs_tdata``
     - in
     - 64
     - observation receiver, two samples {Q1, I1, Q0, I0}
   * - ``i_obs_tvalid``
     - in
     - 1
     - observation beat valid
   * - ``o_obs_tready``
     - out
     - 1
     - observation ready, driven by the adaptation engine and low while it is
       in any reset (Adaptation engine)
   * - ``o_obs_chain_sel``
     - out
     - 2
     - RF switch chain select, driven by the adaptation sequencer (Adaptation
       engine)
   * - ``i_tdd_dl_en``
     - in
     - 1
     - TDD downlink enable, referenced to the carrier inputs
   * - ``i_symbol_strobe``
     - in
     - 1
     - symbol strobe, referenced to the carrier inputs
   * - ``i_psel``
     - in
     - 1
     - APB select
   * - ``i_penable``
     - in
     - 1
     - APB enable
   * - ``i_pwrite``
     - in
     - 1
     - APB write
   * - ``i_paddr``
     - in
     - 16
     - APB byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``i_pstrb``
     - in
     - 4
     - APB write byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB read data, zero outside the clock with ``o_pready`` and for writes and errors
   * - ``o_pready``
     - out
     - 1
     - APB ready
   * - ``o_pslverr``
     - out
     - 1
     - APB error, valid with ``o_pready``
   * - ``i_awid``, ``i_arid``
     - in
     - 4
     - AXI transaction ID
   * - ``i_awaddr``, ``i_araddr``
     - in
     - 20
     - AXI byte address
   * - ``i_awlen``, ``i_arlen``
     - in
     - 8
     - AXI burst length minus one
   * - ``i_awsize``, ``i_arsize``
     - in
     - 3
     - AXI beat size, only 2 (4 bytes) is served
   * - ``i_awburst``, ``i_arburst``
     - in
     - 2
     - AXI burst type, FIXED, INCR or WRAP
   * - ``i_awvalid``, ``o_awready``
     - in, out
     - 1
     - AXI write address handshake
   * - ``i_wdata``
     - in
     - 32
     - AXI write data
   * - ``i_wstrb``
     - in
     - 4
     - AXI write strobes
   * - ``i_wlast``
     - in
     - 1
     - AXI last write beat
   * - ``i_wvalid``, ``o_wready``
     - in, out
     - 1
     - AXI write data handshake
   * - ``o_bid``
     - out
     - 4
     - AXI write response ID
   * - ``o_bresp``
     - out
     - 2
     - AXI write response
   * - ``o_bvalid``, ``i_bready``
     - out, in
     - 1
     - AXI write response handshake
   * - ``i_arvalid``, ``o_arready``
     - in, out
     - 1
     - AXI read address handshake
   * - ``o_rid``
     - out
     - 4
     - AXI read ID
   * - ``o_rdata``
     - out
     - 32
     - AXI read data, zero on beats with an error response
   * - ``o_rresp``
     - out
     - 2
     - AXI read response per beat
   * - ``o_rlast``
     - out
     - 1
     - AXI last read beat
   * - ``o_rvalid``, ``i_rready``
     - out, in
     - 1
     - AXI read data handshake
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

Chain stream
------------

The units of a chain pass one bundle per clock (``crb_stream_t`` in the
package ``crb_pkg``). The stream never stalls, and every unit delays the
markers together with the samples by its fixed latency.

.. list-table:: Stream fields
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - The samples are real. While it is low the samples are zero, and a unit
       treats its input samples as zero.
   * - ``sym``
     - 1
     - ``sample[0]`` is the first sample of a symbol.
   * - ``flip``
     - 1
     - Set with ``sym`` on the pair at which a newly armed carrier plan takes
       effect.
   * - ``dl``
     - 1
     - The samples belong to a downlink period.
   * - ``sample[0]``, ``sample[1]``
     - 2 × 32
     - two complex samples {Q[31:16], I[15:0]}, each signed Q1.15,
       ``sample[0]`` first in time

Between the band splitter and the DPD actuator the bundle also carries the
negative and positive frequency halves of both samples
(``crb_split_stream_t``, as the DPD actuator chapter gives).

The DAC port packs ``sample[1]`` into ``o_dac_tdata[63:32]`` and ``sample[0]``
into ``o_dac_tdata[31:0]``. Unless a unit chapter says otherwise, a result is
rounded half up (add 2^(n-1), then shift right arithmetically by n) and then
saturated to its width, and every saturated sample is counted.

Latency
-------

Every unit has a fixed latency in clocks, the ``LATENCY`` constant of its
module. A symbol strobe on ``i_symbol_strobe`` in clock u that falls on the
slot grid puts ``sym`` on the upconverter output in clock u + 24, and the pair
that carries it leaves on ``o_dac_tdata`` in clock u + L. The end-to-end
latency L is the sum of the rows below. The arithmetic delay of each unit
(filter centres, the predistorter look-ahead and the programmable output
delay) lies inside the data and is given in the unit chapters.

.. list-table:: Marker latency from strobe to DAC port
   :header-rows: 1
   :widths: 40 16 44

   * - Section
     - Clocks
     - Source
   * - strobe to slot clock
     - 2
     - Carrier upconverter and slot timing, Slot timing
   * - slot clock to upconverter output
     - 22
     - Carrier upconverter and slot timing, Output stream and latency
   * - CFR stage, each of ``NUM_STAGES`` - 1
     - 76
     - Crest factor reduction
   * - last CFR stage, with its output clip
     - 89
     - Crest factor reduction, Output clip
   * - band splitter
     - 18
     - DPD actuator, Splitter latency and markers
   * - DPD actuator
     - 18
     - DPD actuator, Latency and markers
   * - output conditioner
     - 12
     - Output conditioner and DAC port, Latency and configuration timing
   * - DAC port
     - 1
     - Output conditioner and DAC port, DAC port
   * - total L, shipped build
     - 314
     - 24 + 2 × 76 + 89 + 18 + 18 + 12 + 1

Register port
-------------

The register port is an APB4 completer with a 16-bit byte address and 32-bit
registers. Only word addresses are mapped, so an address with ``i_paddr[1:0]``
not zero answers ``o_pslverr``. ``i_pprot`` is ignored.

Transfer timing
~~~~~~~~~~~~~~~

Every transfer has exactly three wait states, whether it is a read, a write or
an error. The access phase lasts four clocks, and ``o_pready`` is high in the
fourth of them together with ``o_prdata`` and ``o_pslverr``. The second clock
of the access phase is called the apply clock in this document.

* A write changes its register at the end of the apply clock.
* A read returns the value that the register holds in the apply clock.
* Any hardware update of the same register at the end of the apply clock is
  resolved as given in the section on concurrent requests.

``o_pready``, ``o_prdata`` and ``o_pslverr`` are registered. ``o_prdata`` is
zero in every clock except the ready clock of a read without error.

Access types and errors
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behavior
   * - RW
     - Read and write. A write changes only the byte lanes with ``i_pstrb`` set.
   * - RO
     - Read only. A write is ignored and answers without error.
   * - W1C
     - A write of 1 clears the bit, in byte lanes with ``i_pstrb`` set. A write
       of 0 has no effect.
   * - WC
     - Any write clears the register, whatever ``i_pwdata`` and ``i_pstrb``.
   * - WO
     - Action on write. Reads return zero.

A transfer answers ``o_pslverr`` in the cases below. A refused write changes
nothing and starts no action, and an erroneous read returns zero.

.. list-table:: Error responses
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Transfers refused
   * - address not mapped, including chains, carriers, stages and branches beyond
       the build parameters and the external blocks that are not built
     - reads and writes
   * - ``i_paddr[1:0]`` not zero
     - reads and writes
   * - plan shadow register or CRB_CH_PLAN_ARM while the chain's plan is locked
     - writes
   * - CRB_CH_SWAP or CRB_CH_DPD_TAP while the chain's LUT swap is pending or
       the adaptation engine owns the chain's LUT bank
     - writes
   * - field value out of range after the byte lanes are merged (CFR window
       outside 2 to 16, DPD lag outside -2 to +2, DPD branch signal source 3,
       ramp length code above 10, observation chain select not below
       ``NUM_CHAINS``)
     - writes

An offset inside an external block that the block does not map, and a write
that the block refuses, also answer ``o_pslverr``, as the block's chapter
gives.

External register blocks
~~~~~~~~~~~~~~~~~~~~~~~~

The range 0x8000 to 0xFFFF holds eight external blocks of 4 KiB. Block ``k``
sits at 0x8000 + 0x1000 × ``k`` and is served by the unit in the table below.
The register file forwards a transfer to its block in the apply clock, and the
block answers in the next clock, so every transfer keeps the three wait states
of the port. The block applies a write at the end of the apply clock and
returns a read value as it is in the apply clock, like every other register.
The registers of blocks 0 and 1 are specified in the adaptation engine chapter and those of blocks 4 and 5 in the statistics and protection chapter, as part of this interface.

.. list-table:: External register blocks
   :header-rows: 1
   :widths: 10 14 76

   * - Block
     - Base
     - Unit
   * - 0
     - 0x8000
     - adaptation engine, first block
   * - 1
     - 0x9000
     - adaptation engine, second block
   * - 2, 3
     - 0xA000, 0xB000
     - reserved, every access answers ``o_pslverr``
   * - 4
     - 0xC000
     - statistics (``crb_stats``)
   * - 5
     - 0xD000
     - protection (``crb_protect``)
   * - 6, 7
     - 0xE000, 0xF000
     - reserved, every access answers ``o_pslverr``

Global registers
~~~~~~~~~~~~~~~~

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x0000
     - CRB_ID
     - RO
     - 0x43524244
     - block identifier
   * - 0x0004
     - CRB_VERSION
     - RO
     - 0x00010000
     - version, major in bits 31:16 and minor in bits 15:0
   * - 0x0008
     - CRB_CONFIG
     - RO
     - build
     - build parameters
   * - 0x0010
     - CRB_CTRL
     - RW
     - 0x00000000
     - chain resets
   * - 0x0014
     - CRB_OBS_CTRL
     - RW
     - 0x00000000
     - observation chain select
   * - 0x0018
     - CRB_STATUS
     - RO
     - 0x00000000
     - block status
   * - 0x0020
     - CRB_IRQ_STATUS
     - RO, W1C
     - 0x00000000
     - interrupt summary and strobe error
   * - 0x0024
     - CRB_IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enables

Every other offset below 0x1000 is unmapped.

.. list-table:: CRB_CONFIG fields
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Value
   * - 3:0
     - CHAINS
     - ``NUM_CHAINS``
   * - 7:4
     - CARRIERS
     - ``NUM_CARRIERS``
   * - 11:8
     - STAGES
     - ``NUM_STAGES``
   * - 15:12
     - GENERATORS
     - ``NUM_GENERATORS``
   * - 23:16
     - BRANCHES
     - ``NUM_BRANCHES``

The shipped build reads 0x000C8344.

.. list-table:: CRB_CTRL fields
   :header-rows: 1
   :widths: 12 20 8 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - c
     - CHAIN_RESET[c]
     - 0
     - Holds chain ``c`` in chain reset while set. ``o_chain_flush[c]``
       follows the bit from the second clock after the apply clock. Bits of
       chains beyond ``NUM_CHAINS`` read 0 and ignore writes.

.. list-table:: CRB_OBS_CTRL fields
   :header-rows: 1
   :widths: 12 20 8 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 1:0
     - CHAIN_SEL
     - 0
     - Drives ``o_obs_chain_sel`` from the clock after the apply clock while
       the adaptation engine does not drive the switch (Adaptation engine,
       Observation chain select). A value not below ``NUM_CHAINS`` is
       refused.

.. list-table:: CRB_STATUS fields
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 0
     - STARTED
     - The input slot schedule has been set by the first symbol strobe after
       reset.

.. list-table:: CRB_IRQ_STATUS and CRB_IRQ_ENABLE fields
   :header-rows: 1
   :widths: 12 20 18 50

   * - Bits
     - Field
     - Access (status)
     - Meaning
   * - c
     - CHAIN[c]
     - RO
     - Chain ``c`` has an enabled pending interrupt (the OR over
       CRB_CH_IRQ_STATUS AND CRB_CH_IRQ_ENABLE of that chain).
   * - 8
     - STROBE_ERR
     - W1C
     - A symbol strobe fell off an input slot boundary. Sticky.
   * - 16 + k
     - BLOCK[k]
     - RO
     - External block ``k`` holds its interrupt output high. Block 0 carries
       the interrupt of the whole adaptation engine, so bit 17 reads 0.

Both registers reset to zero. Enable bits of chains beyond ``NUM_CHAINS`` and
of external blocks that are not built (2, 3, 6 and 7) read 0 and ignore
writes. A STROBE_ERR pulse from the slot timing in clock t makes the bit read
1 from clock t + 2. A BLOCK bit shows the block's interrupt output without a
register, so a read returns the level of the apply clock. ``o_irq`` is the OR
over CRB_IRQ_STATUS AND CRB_IRQ_ENABLE, registered, so it follows a change of
either register one clock later.

Chain registers
~~~~~~~~~~~~~~~

The registers of chain ``c`` sit at 0x1000 + 0x1000 × ``c``, with the offsets
below. Offsets not in the table, and the blocks of chains from ``NUM_CHAINS``
up to 4, are unmapped, as are 0x5000 to 0x7FFF. In the table ``k`` is the
carrier (0 to ``NUM_CARRIERS`` - 1), ``s`` the CFR stage (0 to ``NUM_STAGES``
- 1), ``b`` the DPD branch (0 to ``NUM_BRANCHES`` - 1) and ``e`` the drop log
entry (0 to 15). The plan column marks the plan shadow registers, which are
refused while the plan is locked.

.. list-table:: Chain registers
   :header-rows: 1
   :widths: 16 24 8 13 6 33

   * - Offset
     - Name
     - Access
     - Reset
     - Plan
     - Meaning
   * - 0x000
     - CRB_CH_CTRL
     - RW
     - 0x00000001
     -
     - chain control
   * - 0x004
     - CRB_CH_STATUS
     - RO
     - see fields
     -
     - chain status
   * - 0x008
     - CRB_CH_IRQ_STATUS
     - W1C
     - 0x00000000
     -
     - sticky event flags
   * - 0x00C
     - CRB_CH_IRQ_ENABLE
     - RW
     - 0x00000000
     -
     - interrupt enables, same bits as the status
   * - 0x010
     - CRB_CH_PLAN_ARM
     - WO
     - 0x00000000
     - yes
     - bit 0 ARM arms the carrier plan
   * - 0x014
     - CRB_CH_SWAP
     - WO
     - 0x00000000
     -
     - bit 0 REQUEST requests a LUT swap
   * - 0x040 + 0x10 × k
     - CRB_CH_CAR_CTRL(k)
     - RW
     - 0x40000000
     - yes
     - carrier enable and gain
   * - 0x044 + 0x10 × k
     - CRB_CH_CAR_FREQ(k)
     - RW
     - 0x00000000
     - yes
     - NCO frequency word
   * - 0x048 + 0x10 × k
     - CRB_CH_CAR_PHASE(k)
     - RW
     - 0x00000000
     - yes
     - NCO phase offset
   * - 0x080 + 0x10 × s
     - CRB_CH_CFR_THRESH(s)
     - RW
     - 0x0000FFFF
     - yes
     - CFR threshold
   * - 0x084 + 0x10 × s
     - CRB_CH_CFR_CTRL(s)
     - RW
     - 0x00000110
     -
     - CFR window and bypass
   * - 0x0C0 + 0x4 × b
     - CRB_CH_DPD_TAP(b)
     - RW
     - 0x00000000
     -
     - branch settings, shadow set
   * - 0x100 + 0x4 × b
     - CRB_CH_DPD_TAP_ACTIVE(b)
     - RO
     - 0x00000000
     -
     - branch settings in use
   * - 0x140
     - CRB_CH_OC_DELAY
     - RW
     - 0x00000000
     -
     - output delay
   * - 0x144
     - CRB_CH_OC_GAIN
     - RW
     - 0x00004000
     -
     - output gain
   * - 0x148
     - CRB_CH_OC_IQ_I
     - RW
     - 0x00004000
     -
     - IQ matrix row of the I output
   * - 0x14C
     - CRB_CH_OC_IQ_Q
     - RW
     - 0x40000000
     -
     - IQ matrix row of the Q output
   * - 0x150
     - CRB_CH_OC_DC
     - RW
     - 0x00000000
     -
     - DC offset
   * - 0x154
     - CRB_CH_OC_RAMP
     - RW
     - 0x00000000
     -
     - TDD ramp length
   * - 0x180 + 0x4 × k
     - CRB_CH_CNT_UNDERFLOW(k)
     - WC
     - 0x00000000
     -
     - carrier input underflows
   * - 0x190
     - CRB_CH_CNT_COMB_SAT
     - WC
     - 0x00000000
     -
     - combiner saturations
   * - 0x194
     - CRB_CH_CNT_DPD_SAT
     - WC
     - 0x00000000
     -
     - predistorter saturations
   * - 0x198
     - CRB_CH_CNT_OUT_SAT
     - WC
     - 0x00000000
     -
     - output conditioner saturations
   * - 0x19C
     - CRB_CH_CNT_DAC_DROP
     - WC
     - 0x00000000
     -
     - samples dropped at the DAC port, two per discarded beat
   * - 0x1A0 + 0x10 × s
     - CRB_CH_CNT_CFR_SAT(s)
     - WC
     - 0x00000000
     -
     - CFR stage saturations
   * - 0x1A4 + 0x10 × s
     - CRB_CH_CNT_PEAK_DET(s)
     - WC
     - 0x00000000
     -
     - CFR peaks detected
   * - 0x1A8 + 0x10 × s
     - CRB_CH_CNT_PEAK_DROP(s)
     - WC
     - 0x00000000
     -
     - CFR peaks dropped
   * - 0x1AC + 0x10 × s
     - CRB_CH_CNT_CFR_CLIP(s)
     - WC
     - 0x00000000
     -
     - CFR output samples clipped to the threshold, counted by the last stage
       only (the other stages read 0)
   * - 0x200
     - CRB_CH_DROPLOG_STATUS
     - RO, WC
     - 0x00000000
     -
     - drop log fill and overflow
   * - 0x240 + 0x8 × e
     - CRB_CH_DROPLOG_INDEX(e)
     - RO
     - 0x00000000
     -
     - sample index of entry ``e``
   * - 0x244 + 0x8 × e
     - CRB_CH_DROPLOG_INFO(e)
     - RO
     - 0x00000000
     -
     - stage and magnitude of entry ``e``

Bits not listed in the field tables below read 0 and ignore writes.

.. list-table:: CRB_CH_CTRL fields
   :header-rows: 1
   :widths: 12 20 8 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - DPD_BYPASS
     - 1
     - The predistorter passes its input unchanged, with its normal latency.

.. list-table:: CRB_CH_STATUS fields
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 0
     - PLAN_ARMED
     - The plan is armed and waits for a symbol strobe.
   * - 1
     - PLAN_LOCK
     - The plan is armed or in flight, so the plan shadow registers, the pulse
       shadow banks and a new arm are refused.
   * - 2
     - SWAP_PENDING
     - A LUT swap is pending in the predistorter.
   * - 3
     - LUT_BANK
     - Active LUT bank (0 after reset).
   * - 4
     - PULSE_BANK
     - Active pulse bank of CFR stage 0 (0 after reset).
   * - 5
     - PULSE_DRAIN
     - A CFR stage still plays pulses from the old pulse bank.
   * - 6
     - IN_RESET
     - The chain is held in chain reset (``o_chain_flush`` of the chain, one
       clock behind CHAIN_RESET).
   * - 7
     - RUNNING
     - The chain's upconverter output is valid.
   * - 8
     - LUT_SW_OWN
     - Software owns the chain's LUT shadow bank and branch settings, because
       the adaptation engine does not hold them.

Every bit is read from its source in the apply clock of the read, without a
further register. After a full reset LUT_SW_OWN reads 1 and every other bit
reads 0 until the chain starts.

.. list-table:: CRB_CH_IRQ_STATUS and CRB_CH_IRQ_ENABLE fields
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Set by
   * - k
     - UNDERFLOW[k]
     - an enabled carrier ``k`` found its input FIFO empty at its slot
   * - 4
     - DAC_DROP
     - a sample dropped at the DAC port
   * - 5
     - COMB_SAT
     - a combiner saturation
   * - 6
     - CFR_SAT
     - a saturation in any CFR stage
   * - 7
     - PEAK_DROP
     - a peak dropped in any CFR stage
   * - 8
     - DPD_SAT
     - a predistorter saturation
   * - 9
     - OUT_SAT
     - an output conditioner saturation
   * - 10
     - PLAN_DONE
     - the plan lock was released, by the last stage or by a chain reset of an
       in-flight plan
   * - 11
     - SWAP_DONE
     - the predistorter completed a LUT swap

The register file registers every event input once. An event that a unit
reports in clock t, and a SWAP_DONE pulse in clock t, set their bit at the end
of clock t + 1, so the bit reads 1 from clock t + 2. PLAN_DONE is set at the
same edge at which PLAN_LOCK clears. A bit stays set until software clears it.
Bits of carriers beyond ``NUM_CARRIERS`` read 0 in both registers.

.. list-table:: CRB_CH_PLAN_ARM and CRB_CH_SWAP fields
   :header-rows: 1
   :widths: 20 12 20 48

   * - Register
     - Bits
     - Field
     - Meaning
   * - CRB_CH_PLAN_ARM
     - 0
     - ARM
     - Writing 1 arms the plan. Any write while the plan is locked is refused.
   * - CRB_CH_SWAP
     - 0
     - REQUEST
     - Writing 1 requests a LUT swap. Any write while a swap is pending or
       while LUT_SW_OWN is 0 is refused.

Otherwise a write of 0, or with ``i_pstrb[0]`` clear, has no effect and no
error.

.. list-table:: Carrier plan fields
   :header-rows: 1
   :widths: 24 10 14 14 38

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - CRB_CH_CAR_CTRL(k)
     - 0
     - ENABLE
     - 0
     - carrier enabled
   * - CRB_CH_CAR_CTRL(k)
     - 31:16
     - GAIN
     - 0x4000
     - carrier gain, unity at 0x4000 (format in the upconverter chapter)
   * - CRB_CH_CAR_FREQ(k)
     - 31:0
     - FREQ
     - 0
     - NCO frequency word, cycles per sample × 2^32
   * - CRB_CH_CAR_PHASE(k)
     - 31:0
     - PHASE
     - 0
     - NCO phase offset, cycles × 2^32
   * - CRB_CH_CFR_THRESH(s)
     - 15:0
     - THRESH
     - 0xFFFF
     - peak threshold magnitude of stage ``s``
   * - CRB_CH_CFR_CTRL(s)
     - 4:0
     - WINDOW
     - 16
     - peak grouping window in samples, 2 to 16
   * - CRB_CH_CFR_CTRL(s)
     - 8
     - BYPASS
     - 1
     - stage ``s`` passes its input, with its normal latency

CRB_CH_CFR_CTRL is not part of the plan and takes effect as the CFR chapter
states.

.. list-table:: CRB_CH_DPD_TAP(b) and CRB_CH_DPD_TAP_ACTIVE(b) fields
   :header-rows: 1
   :widths: 12 14 8 66

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 1:0
     - MEM
     - 0
     - data delay of the branch, 0 to 3 samples
   * - 6:4
     - LAG
     - 0
     - lag of the index sample, two's complement, -2 to +2 (values 3, -3 and -4
       are refused)
   * - 9:8
     - SOURCE
     - 0
     - signal source of the branch: 0 u, 1 u_A, 2 u_B (3 is refused)
   * - 13:12
     - INDEX
     - 0
     - index source of the branch: 0 abs(u), 1 abs(u_A), 2 abs(u_B), 3 the
       joint magnitude of u_A and u_B

u is the DPD actuator input, u_A and u_B its negative and positive frequency
halves from the band splitter (DPD actuator, Band splitter). The shadow set is
copied into the active set by the predistorter at a LUT swap, all four fields
of every branch together with the table bank. The active set reads back what
the predistorter uses. The reset values give release 1.0's predistorter, every
branch on u and abs(u). The engine's branch table CRB_ADAPT_TAP(b) holds the
same four fields at the same bits, with the same reset of SOURCE and INDEX and
the same refusals (Adaptation engine, Block 0x9000).

.. list-table:: Output conditioner fields
   :header-rows: 1
   :widths: 20 10 14 14 42

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - CRB_CH_OC_DELAY
     - 4:0
     - INT
     - 0
     - integer delay, 0 to 31 samples
   * - CRB_CH_OC_DELAY
     - 13:8
     - FRAC
     - 0
     - fractional delay in 1/64 sample
   * - CRB_CH_OC_GAIN
     - 15:0
     - GAIN
     - 0x4000
     - signed gain, unity at 0x4000
   * - CRB_CH_OC_IQ_I
     - 15:0
     - II
     - 0x4000
     - signed weight of the I input in the I output
   * - CRB_CH_OC_IQ_I
     - 31:16
     - IQ
     - 0
     - signed weight of the Q input in the I output
   * - CRB_CH_OC_IQ_Q
     - 15:0
     - QI
     - 0
     - signed weight of the I input in the Q output
   * - CRB_CH_OC_IQ_Q
     - 31:16
     - QQ
     - 0x4000
     - signed weight of the Q input in the Q output
   * - CRB_CH_OC_DC
     - 15:0
     - DC_I
     - 0
     - signed DC offset added to I, Q1.15
   * - CRB_CH_OC_DC
     - 31:16
     - DC_Q
     - 0
     - signed DC offset added to Q, Q1.15
   * - CRB_CH_OC_RAMP
     - 3:0
     - RAMP_LOG2
     - 0
     - TDD ramp length code, 0 to 10 (values above 10 are refused)

The arithmetic of these fields is given in the output conditioner chapter. The
conditioner registers take effect from the clock after the apply clock.
CRB_CH_CFR_CTRL and CRB_CH_CTRL.DPD_BYPASS reach their units from the clock
after the apply clock.

Counters
~~~~~~~~

Every counter is 32 bits wide and saturates at 0xFFFFFFFF. It adds the event
count that its unit reports in each clock (0 to 2). The register file
registers the events once, so an event reported in clock ``t`` is in the
counter from clock ``t`` + 2 on. Any write to a counter clears it. The counter
then holds the events that would have been added at the clearing edge, so no
event is lost at a clear. Counters keep counting in chain reset and are only
cleared by software and by the full reset.

Drop log
~~~~~~~~

Each chain logs the peaks that its CFR stages drop. The log keeps the first 16
records after it was cleared, entry 0 first. A later record is not stored and
sets OVERFLOW. When several stages drop in one clock, the lowest stage is
stored and every other record of that clock is discarded and sets OVERFLOW.
Note that PEAK_DROP counters count every dropped peak, logged or not.

.. list-table:: Drop log fields
   :header-rows: 1
   :widths: 26 10 14 50

   * - Register
     - Bits
     - Field
     - Meaning
   * - CRB_CH_DROPLOG_STATUS
     - 4:0
     - COUNT
     - number of stored entries, 0 to 16
   * - CRB_CH_DROPLOG_STATUS
     - 8
     - OVERFLOW
     - a record was discarded since the last clear
   * - CRB_CH_DROPLOG_INDEX(e)
     - 31:0
     - INDEX
     - sample index of the dropped peak
   * - CRB_CH_DROPLOG_INFO(e)
     - 15:0
     - MAG
     - magnitude of the dropped peak
   * - CRB_CH_DROPLOG_INFO(e)
     - 17:16
     - STAGE
     - stage that dropped the peak

A record that a stage reports in clock t is readable from clock t + 2. Any
write to CRB_CH_DROPLOG_STATUS clears COUNT and OVERFLOW. A record that
arrives at the clearing edge is stored as entry 0 of the new log. When
records of several stages arrive at the clearing edge, the new log holds the
record of the lowest stage as entry 0 and has OVERFLOW set, because the other
records of that clock are discarded. Entries at or above COUNT read zero.
The sample index and magnitude are defined in the CFR chapter.

Memory port
-----------

The memory port is an AXI4 subordinate with a 20-bit byte address, 32-bit
data and a 4-bit ID. It serves FIXED, INCR and WRAP bursts of 1 to 256 beats
of 4 bytes. It holds one burst at a time, and within a burst it moves one beat
per clock while the manager keeps pace.

Memory map
~~~~~~~~~~

.. list-table:: Memory map
   :header-rows: 1
   :widths: 18 18 28 36

   * - Base
     - Size
     - Region
     - Layout
   * - 0x00000
     - 4 × 16 KiB
     - DPD LUT shadow banks
     - chain ``c`` at 0x4000 × ``c``, branch ``b`` at 0x400 × ``b`` within it,
       entry ``i`` (0 to 255) at 4 × ``i``
   * - 0x10000
     - 4 × 2 KiB
     - CFR pulse shadow banks
     - chain ``c`` at 0x10000 + 0x800 × ``c``, stage ``s`` at 0x200 × ``s``
       within it, tap ``k`` (0 to 127) at 4 × ``k``
   * - 0x20000
     - 64 KiB
     - TX capture buffer
     - sample ``n`` (0 to 16383) at 4 × ``n``
   * - 0x30000
     - 64 KiB
     - observation capture buffer
     - sample ``n`` (0 to 16383) at 4 × ``n``

Every other address answers DECERR, as do chains beyond ``NUM_CHAINS``,
branches 12 to 15 and those beyond ``NUM_BRANCHES``, stage 3 and stages beyond
``NUM_STAGES``. A LUT word holds {Q[31:16], I[15:0]}, each signed Q2.14. A
pulse word holds {Q[31:16], I[15:0]}, each signed Q1.15. Reads and writes
reach the shadow bank of the addressed chain, branch or stage. The active bank
is never visible on this port. A capture word holds one sample {Q[31:16],
I[15:0]}, and every beat to a capture region is passed to the capture unit,
which answers it as the capture chapter gives.

Responses
~~~~~~~~~

Every beat is decoded on its own address. A burst that runs into an unmapped or
refused area therefore answers per beat, and its other beats complete
normally. A read returns one response per beat. A write returns one response
for the burst, the worst over its beats in the order DECERR, SLVERR, OKAY.
Beats that answer OKAY are written even when the burst response is an error,
and a beat with an error writes nothing.

.. list-table:: Error responses
   :header-rows: 1
   :widths: 46 14 40

   * - Case
     - Response
     - Scope
   * - address unmapped, or chain, branch or stage beyond the build
     - DECERR
     - the beat
   * - ``i_awsize`` or ``i_arsize`` other than 2
     - SLVERR
     - every beat of the burst
   * - burst type 3 (reserved)
     - SLVERR
     - every beat of the burst
   * - WRAP burst with a length other than 2, 4, 8 or 16 beats
     - SLVERR
     - every beat of the burst
   * - start address not a multiple of 4
     - SLVERR
     - every beat of the burst
   * - ``i_wstrb`` other than 0xF
     - SLVERR
     - the beat
   * - write to a LUT shadow bank while its chain has a swap pending
     - SLVERR
     - the beat
   * - read or write of a LUT shadow bank while the adaptation engine owns it
     - SLVERR
     - the beat
   * - write to a capture region
     - SLVERR
     - the beat
   * - write to a pulse shadow bank while its chain's plan is locked or the
       stage drains its old bank
     - SLVERR
     - the beat
   * - any other access that its unit answers with an error
     - SLVERR
     - the beat

Read data is zero on every beat with an error. The burst ends after
``i_awlen`` + 1 beats. ``i_wlast`` must mark the last beat as AXI4 requires,
but it is not used to end the burst.

When several cases hit one beat, the first in this order gives its response:
a burst-level SLVERR (size, burst type, WRAP length or unaligned start), which
answers on every beat whatever its address, then DECERR, then a partial
``i_wstrb``, then the refusal of the unit. The unit decides a refusal with its
own state in the clock in which the request reaches it, as its chapter gives.

Order and timing
~~~~~~~~~~~~~~~~

Bursts are served one at a time. A burst ends with its write response
handshake or with the handshake of its last read beat, and the next burst
starts only after that. The port chooses the next burst in the first clock in
which it is free and an address valid is high, by these rules in order:

1. In the clock after a write response handshake, a valid read address is
   served next, even when a write address waits as well.
2. Otherwise the address whose valid rose first is served.
3. An AR and an AW whose valid rises in the same clock are served write
   first.

Rule 1 keeps a manager that queues write bursts back to back from holding off
reads, so a waiting read is served at the latest after the write burst in
progress. A write waits at most for the burst in progress and one read burst.
That read is the one whose address was valid before the write's own or, when
the burst in progress is a write, one whose address is valid in the clock after
that write's response, even if it rose after the write's own. A read whose
address is accepted after the response of a write returns the data of that
write, and a write never passes a read that was waiting before it.

``o_awready`` and ``o_arready`` are decoded from the port's state register and
depend on no input in the same clock. When the port is free and an
address valid is high in clock t, the ready is high for one clock in t + 1,
where the handshake takes place. Write data are accepted from the clock after
the address handshake, one beat per clock while ``i_wvalid`` is high. A write
beat accepted at the edge that ends clock t reaches its unit in clock t + 1.
``o_bvalid`` rises seven clocks after the last write beat is accepted.

The first read beat is valid eight clocks after the address handshake, and
the burst then streams one beat per clock while ``i_rready`` is high. For an
address handshake in clock H and ``i_rready`` held high, the request of beat
k reaches its unit in clock H + 2 + k. The port keeps at most eight beats
between request and handshake, so ``i_rready`` may drop at any time and no
beat is lost. The port requests the next beat in the first clock after the
previous request in which fewer than eight beats lie between request and
handshake or a beat is handed over, and the request reaches its unit in the
next clock. Every unit answers exactly four clocks
after its request (``MEM_RSP_LATENCY``). While ``o_rvalid`` is low,
``o_rdata``, ``o_rresp`` and ``o_rlast`` are zero.

Carrier plan and LUT swap
-------------------------

Carrier plan
~~~~~~~~~~~~

A carrier plan is the set of plan shadow registers of a chain (CRB_CH_CAR_CTRL,
CRB_CH_CAR_FREQ and CRB_CH_CAR_PHASE of every carrier and CRB_CH_CFR_THRESH of
every stage) together with the shadow pulse banks of its CFR stages. Each plan
is in one of three states.

.. list-table:: Plan states
   :header-rows: 1
   :widths: 14 14 14 58

   * - State
     - PLAN_ARMED
     - PLAN_LOCK
     - Meaning
   * - IDLE
     - 0
     - 0
     - The shadows are open to software.
   * - ARMED
     - 1
     - 1
     - The plan waits for a symbol strobe.
   * - INFLIGHT
     - 0
     - 1
     - The plan marker travels through the chain.

Software writes the shadows, waits for the responses of its AXI writes to the
pulse banks and then writes 1 to CRB_CH_PLAN_ARM.ARM. The plan is ARMED from
the clock after the apply clock. The upconverter takes it in the first valid
slot that carries a strobe while the plan is ARMED, so a strobe in clock u on
the slot grid takes a plan whose arm was applied in clock u + 1 or earlier.
Gain and enable change at the input sample of that slot, and the pair that
carries ``sym`` and ``flip`` switches frequency and phase in the upconverter
and the threshold and pulse bank in each CFR stage where it arrives. The plan
is INFLIGHT from the clock after the upconverter reports it taken, and IDLE
from the clock after the last CFR stage reports it done. PLAN_DONE is set with
the release.

While PLAN_LOCK is set, writes to the plan shadow registers and to
CRB_CH_PLAN_ARM answer ``o_pslverr``, and AXI writes to the chain's pulse
banks answer SLVERR. CRB_CH_CFR_CTRL is not locked.

LUT swap
~~~~~~~~

Software fills the LUT shadow bank through the memory port, writes the shadow
branch settings (CRB_CH_DPD_TAP), waits for the last write response and then
writes 1 to CRB_CH_SWAP.REQUEST. The register file drives ``o_swap_req`` to the
predistorter for one clock, the clock after the apply clock, and the
predistorter reports the swap pending from the next clock (SWAP_PENDING). It
flips the bank and copies the shadow branch settings into the active set where
the next ``sym`` reaches its table read stage. SWAP_DONE is then set, LUT_BANK
toggles and CRB_CH_DPD_TAP_ACTIVE shows the new settings. While the swap is
pending, writes to CRB_CH_SWAP and CRB_CH_DPD_TAP answer ``o_pslverr`` and AXI
writes to the chain's LUT region answer SLVERR. A write to CRB_CH_SWAP in the
clock in which ``o_swap_req`` is high is refused as well.

While a chain's adaptation is enabled, the adaptation engine owns that chain's
LUT shadow bank and branch settings, and CRB_CH_STATUS.LUT_SW_OWN reads 0. The
engine then writes the shadow bank itself, supplies the branch settings that the
swap copies and requests and withdraws swaps, as the Adaptation engine chapter
gives. While the engine owns the bank, writes to CRB_CH_SWAP and
CRB_CH_DPD_TAP answer ``o_pslverr`` and every AXI read or write of the
chain's LUT region answers SLVERR. Ownership is decided in the apply clock of
an APB write and in the clock in which an AXI beat reaches the predistorter.
CRB_CH_DPD_TAP keeps the software set while the engine owns the bank. A swap
takes the branch settings of the side whose request made it pending, so a
software swap still pending when the engine takes the bank completes with
CRB_CH_DPD_TAP, and software settings are used again from the first swap that
software requests after ownership returns.

Reset
-----

There is one clock, ``i_clk``. ``i_rst_n`` is synchronous and active low and
must be synchronized to ``i_clk`` outside the block. The chain reset of chain
``c`` is the bit CRB_CTRL.CHAIN_RESET[c].

Full reset
~~~~~~~~~~

Every ready and valid output of the block is driven from registers, with no
combinational path from a block input. They are all low from
the first clock edge that samples ``i_rst_n`` low until reset ends, so no port
accepts a transfer while the logic behind it is in reset. A transfer that
would have completed on that first edge is discarded.

.. list-table:: Ports in full reset
   :header-rows: 1
   :widths: 34 66

   * - Port
     - In reset and after
   * - ``o_car_tready``
     - low, then as the upconverter chapter gives
   * - ``o_dac_tvalid``
     - high in clock t exactly when ``i_rst_n`` was high in clock t - 1
   * - ``o_obs_tready``
     - low, then as the Adaptation engine chapter gives
   * - ``o_dac_tdata``
     - zero until samples of a valid slot reach the port
   * - ``o_obs_chain_sel``
     - 0
   * - ``o_pready``, ``o_pslverr``, ``o_prdata``
     - low and zero
   * - ``o_awready``, ``o_wready``, ``o_arready``, ``o_bvalid``, ``o_rvalid``
     - low
   * - ``o_irq``
     - low

The full reset returns every register to its reset value, clears every
counter, the drop log and every interrupt status, returns each plan to IDLE and
drops a swap request. The units return to bank 0 of their LUTs and pulse banks
and wait for the first symbol strobe. The LUT and pulse memories keep their
contents. Their contents after power-up are unknown, so software writes both
banks before it relies on them. A write burst that reset interrupts leaves
written the beats that reached their unit before reset and gets no response.

An APB transfer whose first access clock is the first clock after reset, or
whose access phase is under way when reset ends, is served with its three
wait states counted from that clock, and it returns reset values. An AXI
address that is valid in the first clock after reset is accepted in the
second clock.

Chain reset
~~~~~~~~~~~

Setting CHAIN_RESET[c] drives ``o_chain_flush[c]`` from the second clock after
the apply clock, and clearing it releases the flush from the second clock
after the apply clock of the clearing write. The chain clears its pipelines,
FIFOs, filter histories, pulse generators, delay lines and markers in flight.
It keeps its configuration, memory contents, NCO phase accumulators, active
bank selects and active plan copies. The other chains are not affected.

.. list-table:: Chain reset of chain c
   :header-rows: 1
   :widths: 34 66

   * - Port or register
     - Behavior
   * - ``o_car_tready[c][k]``
     - low while the flush is high and in the clock after it, and the carrier
       FIFOs are emptied
   * - ``o_dac_tvalid[c]``, ``o_dac_tdata[c]``
     - valid stays high, samples are zero until the first valid slot after the
       flush reaches the port
   * - APB port and every register
     - served normally in every clock, nothing is cleared
   * - AXI port and the chain's memories
     - served normally in every clock, the units answer the memory bus
   * - CRB_CH_STATUS.IN_RESET
     - 1 while ``o_chain_flush[c]`` is high
   * - plan INFLIGHT
     - completed at once by every unit, IDLE from the clock after the first
       flush clock, PLAN_DONE set
   * - plan ARMED
     - stays armed and is taken at the first strobe whose slot clock comes
       after the last flush clock. A strobe on the slot grid in clock u has
       its slot clock in u + 2 (Carrier upconverter and slot timing, Slot
       timing), so a strobe in the last flush clock or in the clock before
       it takes the plan, and one whose slot clock is a flush clock leaves it
       armed.
   * - swap pending
     - stays pending and completes at the first ``sym`` that reaches the table
       read stage after the flush, unless the adaptation engine requested it
       and withdraws it (Adaptation engine)
   * - counters, interrupt status, drop log
     - kept, and they keep counting what the chain reports

An access in the first clock after a chain reset ends returns the same values
as before it, apart from the status bits that follow the chain.

Concurrent requests
-------------------

The table gives the outcome wherever two requests meet on one register, one
memory word or one protocol state. The apply clock of an APB write is the
clock that decides it.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 36 64

   * - Requests that meet
     - Outcome
   * - AXI read and write to one address
     - Served one burst at a time in the order given in Order and timing. A
       read accepted after a write's response returns the new data.
   * - AXI write beat to a LUT shadow bank and an APB swap request
     - A beat that reaches the predistorter before SWAP_PENDING rises is
       written into the shadow bank and goes active with the swap. A later
       beat answers SLVERR. Software waits for the write response before it
       requests the swap.
   * - AXI write beat to a pulse bank and an APB arm
     - The lock rises in the clock after the arm's apply clock. A beat that
       reaches its stage before that is written and goes active with the plan,
       a later beat answers SLVERR.
   * - AXI access and a chain reset
     - Served normally, the order between them is free.
   * - APB write to a plan shadow or CRB_CH_PLAN_ARM and the release of the
       lock
     - Decided by PLAN_LOCK in the apply clock. A write whose apply clock is
       the last locked clock is refused.
   * - APB write to CRB_CH_SWAP or CRB_CH_DPD_TAP and swap completion
     - Decided by the pending swap in the apply clock.
   * - APB write to CRB_CH_SWAP or CRB_CH_DPD_TAP and a change of LUT
       ownership
     - Decided by the ownership in the apply clock.
   * - AXI beat to a LUT shadow bank and a change of LUT ownership
     - Decided by the ownership in the clock in which the beat reaches the
       predistorter. A write accepted in the last clock before the engine
       takes the bank lands one clock later, before any write of the engine
       can.
   * - Software swap request and the engine taking the bank
     - A swap that software requested before the engine took the bank stays
       pending and completes at its marker. The engine writes the bank only
       after that swap.
   * - Plan arm and symbol strobe in the same clock
     - The arm counts for a strobe whose slot clock comes after the apply
       clock. A strobe in clock u on the grid takes an arm applied in clock
       u + 1 or earlier, otherwise the plan waits for the next strobe.
   * - Chain reset and plan events
     - A flush in clock t while INFLIGHT releases the lock from t + 1. A
       plan done and a flush in one clock give one release. The upconverter
       takes no plan in a flushed slot, so a take never meets a flush. An arm
       during a chain reset is accepted.
   * - Chain reset and a swap request
     - The request is accepted and the swap completes after the flush.
   * - Counter clear and increment
     - The counter holds the increment of the clearing edge.
   * - W1C write and hardware set of one bit
     - The bit stays set.
   * - Drop log clear and a new record
     - The record is stored as entry 0 of the cleared log. Records of
       several stages at the clearing edge are handled as the drop log
       section gives.
   * - AXI read of a LUT shadow bank and a LUT swap
     - For a swap done (the SWAP_DONE pulse) in clock d, a read beat that
       reaches the predistorter in d - 2 or earlier returns the old shadow
       bank, and one that reaches it in d - 1 or later returns the bank that
       was active until the swap (DPD actuator, Memory bus).
   * - AXI read of a pulse shadow bank and the bank flip of its stage
     - For a stage whose ``o_bank`` shows the new bank from clock f, a read
       beat that reaches the stage in f - 1 or earlier returns the old
       shadow bank, and one that reaches it in f or later returns the bank
       that was active until the flip (Crest factor reduction, Memory bus).
       Unlike the LUT read, a read in the last clock of the old bank is
       served from the old shadow.
   * - Read of a counter or status and its update
     - The read returns the value held in the apply clock.
   * - APB write to a RW register and no hardware source
     - Only software writes these registers, so no conflict arises.

Memories
--------

Every memory of the block is a ``crb_ram_1rw`` (one port) or a
``crb_ram_1r1w`` (one read and one write port) of ``WORDS`` words of
``WIDTH`` bits. Both run on the block clock and are not reset.

.. list-table:: Wrapper ports
   :header-rows: 1
   :widths: 20 14 66

   * - Port
     - Wrapper
     - Function
   * - ``i_en``
     - 1rw
     - access in this clock
   * - ``i_we``
     - 1rw
     - the access writes ``i_wdata`` to ``i_addr``, otherwise it reads
       ``i_addr``
   * - ``i_re``, ``i_raddr``
     - 1r1w
     - read in this clock, and its address
   * - ``i_we``, ``i_waddr``, ``i_wdata``
     - 1r1w
     - write in this clock, its address and data
   * - ``i_wmask``
     - 1r1w
     - a set bit writes the bit of ``i_wdata``, a clear bit keeps the stored
       bit
   * - ``o_rdata``
     - both
     - the word read in the previous clock

``o_rdata`` is defined only in the clock after a read. After a clock with no
read, and after a write clock of ``crb_ram_1rw``, it is undefined, so a user
takes the word in the clock after its read. A read and a write of one word in
the same clock of ``crb_ram_1r1w`` gives undefined read data and is not
allowed. Addresses must be below ``WORDS``. The wrappers assert the address
ranges and the read and write collision.

Macro mapping
~~~~~~~~~~~~~

Synthesis defines ``CRB_ASAP7_MACROS``, which maps each wrapper to the ASAP7
memory macros. A ``crb_ram_1rw`` of 256 x 32 is one ``fakeram7_256x32`` and a
``crb_ram_1r1w`` of 128 x 64 is one ``fakeregfile_128x64``. Any other memory
of at most 4,096 bits is built from flip-flops. Every larger memory is a grid
of one macro type in rows and columns.

A one-port grid deeper than 1,024 words uses ``fakeram7_2048x39``. A shallower
one takes, of ``fakeram7_256x32``, ``fakeram7_128x64``, ``fakeram7_256x256``
and ``fakeram7_64x256``, the macro whose grid has the least Liberty area, the
first in that order on a tie. With the ASAP7 areas the last two never win for
any shape, because one ``fakeram7_256x256`` is larger than eight
``fakeram7_256x32`` and one ``fakeram7_64x256`` is larger than four
``fakeram7_128x64``. A two-port grid always uses ``fakeregfile_128x64``.

A grid of macros of ``D`` words and ``B`` bits has ceil(``WORDS`` / ``D``)
rows and ceil(``WIDTH`` / ``B``) columns. The low log2(``D``) address bits
address every macro and the bits above them select the row. Only the macros of
the selected row are enabled, for a read and for a write alike. Write data
and, for the two-port grid, the write mask are extended with zeros to the
width of the columns, so the padding bits of a word are never written in the
two-port grid. The row of a read is registered with the read, and ``o_rdata``
is the low ``WIDTH`` bits of that row's macros, so the read latency is one
clock as without the macros.

.. list-table:: Memories of the shipped design with CRB_ASAP7_MACROS
   :header-rows: 1
   :widths: 30 16 12 30 12

   * - Memory
     - Wrapper
     - Words x bits
     - Mapping
     - Instances
   * - capture TX and observation buffers
     - ``crb_ram_1rw``
     - 8,192 x 64
     - grid of ``fakeram7_2048x39``, 4 rows, 2 columns, 14 padding bits
     - 2
   * - accumulator problem memory
     - ``crb_ram_1rw``
     - 324 x 96
     - grid of ``fakeram7_256x32``, 2 rows, 3 columns
     - 1
   * - LUT bank copies
     - ``crb_ram_1rw``
     - 256 x 32
     - ``fakeram7_256x32``
     - 192
   * - CFR pulse software copy
     - ``crb_ram_1rw``
     - 256 x 32
     - ``fakeram7_256x32``
     - 12
   * - CFR generator banks
     - ``crb_ram_1r1w``
     - 128 x 64
     - ``fakeregfile_128x64``
     - 96
   * - CFR stage delay line
     - ``crb_ram_1r1w``
     - 128 x 64
     - ``fakeregfile_128x64``
     - 12
   * - solver working matrix, upper bits
     - ``crb_ram_1r1w``
     - 128 x 64
     - ``fakeregfile_128x64``
     - 3
   * - solver working matrix, lower bits
     - ``crb_ram_1r1w``
     - 384 x 8
     - flip-flops
     - 1

The depths and widths come from package constants, so the reduced
simulation builds have the same memory shapes in fewer instances. Without
``CRB_ASAP7_MACROS`` every memory is a flip-flop array that returns the old
word on a write clock and holds ``o_rdata`` until the next read. No user may
rely on either.
