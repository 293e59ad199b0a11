==========================
Dittany-DSP Design Review
==========================

1 Scope
=======

The architecture was reviewed against the customer's requirements before
design work by reviewers who had no part in it. They worked concrete cases
through the plan and recomputed its budgets. A second review of the plan
added the cases of section 3. Each row gives the failing case, its severity,
the fix or the reason for none, and the test or run that covers it. A
covering entry marked "planned" names a test that does not exist yet, and the
README's known-issues list carries it.

2 First review
==============

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Counted at one multiply or two wide adds per stage, the equalizer
       loop is 26 to 32 clocks against a limit of 24.
     - high
     - Alignment moves out of the loop into dt_dmap, and the carrier units
       work in dt_mimo's lane order. NCO phasors are looked up a clock
       ahead, dt_cpr hands dt_eqa its winning test phase and decision
       error, and sums use carry-save trees. The plan is 4+1+2+7+9 = 23.
     - loop-latency assertion in the dt_eqa checker, unit test
       ``test_eq_unit.py``
   * - 2
     - With an IQ-swapped input at +1.5 GHz the decision-directed error
       ignores the conjugation, spins at -3 GHz and diverges. With
       swapped outputs, X is given Y's phase.
     - high
     - dt_fsync sends its swap and conjugation flags with the word at which
       they take effect, and dt_eqa undoes them on the error.
     - planned (decision-directed LMS not built)
   * - 3
     - Recentering moves the taps and dt_tr's phase on the same clock, so
       every block between the interpolator and the filter is filtered
       half a symbol off.
     - high
     - dt_tr shifts a tagged word and returns the tag, and dt_eqa moves the
       taps when that word reaches the filter through one shared latency
       constant. The trigger is ±0.75 sample.
     - planned (recentering not built)
   * - 4
     - A centroid computed once per superframe is added to a live timing
       phase, so a recentering just before the training puts the
       timestamp off by half a symbol.
     - medium
     - Phase and centroid are taken for the training word itself.
     - planned (recentering not built)
   * - 5
     - The inverse-CD bank has zero group delay at the local oscillator, so
       the timestamp moves with the carrier offset (96 ps at 8,000 ps/nm
       and 1.5 GHz).
     - high
     - The timestamp adds the applied CD times the NCO frequency times
       lambda^2/c, and the testbench takes the truth at the transmit
       carrier.
     - planned (timestamp sweep over offsets)
   * - 6
     - Rounding twice to 1/64 symbol and the permitted phase error leave
       about 12% of readings outside ±2/64 symbol.
     - medium
     - Phase and centroid are carried at 1/1024 symbol and rounded once.
     - planned (timestamp statistics over ten re-acquisitions)
   * - 7
     - Loss of signal mid-superframe leaves the superframe open, or sends
       up to 127 beats of noise as confident LLRs.
     - medium
     - LLRs are gated at once and the next clock carries a closing abort
       beat.
     - ``test_top_los.py``
   * - 8
     - A slip just before the training is corrected at the next pilot, and
       dt_fsync's training check corrects it a second time.
     - medium
     - dt_fsync's quadrant is applied once, at acquisition. In lock the
       pilots own the quadrant.
     - ``test_top_phase_jump.py``
   * - 9
     - The CD scan row of the acquisition budget was short by 48 clocks.
     - low
     - The row reads 2,100 clocks and the margin 7,400.
     - planned (acquisition clocks per sequencer state)
   * - 10
     - Each CD bank is 6,144 bits, over the 4,096-bit RAM rule, but is read
       whole every clock.
     - low
     - Arrays read whole every clock are flops.
     - ``make elab``
   * - 11
     - CI cannot measure the targets in ten minutes at ``P = 64``.
     - medium
     - CI compares every stage with the model at ``P = 16`` and over a
       short window at ``P = 64``. The full sweep is ``make sweep``.
     - ``make test``, ``make sweep``

3 Second review
===============

The cases of the second review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 12
     - Overlap-save output words join halves of two ADC words, so the
       training start leaves dt_cdc in one of two words. A fixed one-word
       wait in dt_dmap then moves the ADC-to-marker latency by one clock
       with the start lane.
     - medium
     - dt_dmap derives the ADC word of the first training symbol from the
       start lane and the fixed sample-grid delay, and waits one or two
       words so the latency is constant.
     - planned
   * - 13
     - Single QPSK pilots decided in the wrong quadrant cause false slip
       corrections that cost about 0.54 dB.
     - high
     - See the dt_cpr section of the Design Specification.
     - planned
   * - 14
     - Each recentering moves the timestamp by half a symbol, because the
       clock-tone phase does not see the target shift.
     - high
     - The timestamp uses the phase the interpolator applied to the
       training word, which includes the target.
     - planned (recentering not built)
   * - 15
     - With a conjugated input the CD term of the timestamp has the wrong
       sign (192 ps error at 8,000 ps/nm and 1.5 GHz).
     - high
     - The NCO frequency is negated in the CD term when the conjugation
       flag is set.
     - planned
   * - 16
     - A datapath soft reset leaves the output superframe open, and the FEC
       merges two superframes.
     - medium
     - The soft reset closes the LLR gate and waits for the abort beat
       before the datapath reset is asserted.
     - ``test_top_reset.py``
