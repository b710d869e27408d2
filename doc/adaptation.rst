Adaptation engine rules
=======================

The adaptation engine (capture, alignment, correlation accumulator, solver, LUT synthesizer and sequencer) is not built yet, and neither is the protection unit, whose power-ratio rule is given in the DPD actuator chapter. The rules below are fixed now because they constrain the units that are built, and their tests are in the test plan of the verification chapter. Until the engine exists, LUT banks and branch delays are loaded by software through the memory port and the registers.

Capture acceptance
------------------

The sequencer rejects an iteration, counts the reason for the chain and goes on with the next chain in each of the following cases, in addition to uplink, switch movement, observation gap, ADC clipping, low power, poor alignment, ill-conditioning and LUT overflow:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Reason
     - Test
   * - low peak
     - The peak amplitude of the aligned observation over the capture is under a programmed level. A fit over a narrow amplitude range says nothing about the higher LUT entries.
   * - gate closed
     - The output conditioner's gate was not fully open (``o_gate_open`` low) in any clock of the capture window, the programmed observation delay included. A trip that closes the gate during the gain estimation would otherwise give a loop gain that is too low.

LUT synthesis
-------------

The synthesizer evaluates each branch polynomial only up to the peak amplitude of the capture it was fitted on. Every higher entry holds the value at that peak, so no table applies a gain extrapolated outside its fitted range.

Configuration of an iteration
-----------------------------

The basis table and the branch delays are copied when a capture starts, and the whole iteration (accumulation, solution and synthesis) uses that copy. Software writes during the iteration take effect at the next one. The branch delays of a LUT bank are written with the table and change with it at the swap marker, as the DPD actuator chapter describes, so a table and its delays are never used apart.
