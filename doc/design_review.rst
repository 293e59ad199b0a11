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
README's known-issues list carries it. Whether each named test passes is
recorded in the README.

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
     - loop-latency assertion in the dt_eqa checker and
       ``test_eq_unit.py`` (23 clocks with CMA). The decision-directed
       path is not built, and dt_cpr's decision error arrives 13 clocks
       after its input instead of 7, so that loop would take 29 clocks
       (known issue)
   * - 2
     - With an IQ-swapped input at +1.5 GHz the decision-directed error
       ignores the conjugation, spins at -3 GHz and diverges. With
       swapped outputs, X is given Y's phase.
     - high
     - dt_fsync sends its swap and conjugation flags with the word at which
       they take effect, and dt_eqa undoes them on the error.
     - planned, because decision-directed LMS is not built
   * - 3
     - Recentering moves the taps and dt_tr's phase on the same clock, so
       every block between the interpolator and the filter is filtered
       half a symbol off.
     - high
     - dt_tr shifts a tagged word and returns the tag, and dt_eqa moves the
       taps when that word reaches the filter through one shared latency
       constant. The trigger is ±0.75 sample.
     - recentering handshake checked against the model in
       ``test_eq_unit.py``. The top-level test with a slowly varying
       delay is planned
   * - 4
     - A centroid computed once per superframe is added to a live timing
       phase, so a recentering just before the training puts the
       timestamp off by half a symbol.
     - medium
     - Phase and centroid are taken for the training word itself.
     - planned (top-level recentering test)
   * - 5
     - The inverse-CD bank has zero group delay at the local oscillator, so
       the timestamp moves with the carrier offset (96 ps at 8,000 ps/nm
       and 1.5 GHz).
     - high
     - The timestamp adds the applied CD times the NCO frequency times
       lambda^2/c, and the testbench takes the truth at the transmit
       carrier.
     - ``test_top_review.py::test_timestamp_with_iq_swap`` at one
       offset. The sweep over four offsets is planned
   * - 6
     - Rounding twice to 1/64 symbol and the permitted phase error leave
       about 12% of readings outside ±2/64 symbol.
     - medium
     - Phase and centroid are carried at 1/1024 symbol and rounded once.
     - planned. The timestamp still uses the instantaneous timing
       phase, not its superframe average (known issue)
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
     - ``test_top_impairments.py::test_quarter_turn_before_training``
   * - 9
     - The CD scan row of the acquisition budget was short by 48 clocks.
     - low
     - The row reads 2,100 clocks and the margin 7,400.
     - ``test_top_channel.py`` reports the scan's clock count (2,076
       clocks at ``P = 16``). Clocks per sequencer state are planned
   * - 10
     - Each CD bank is 6,144 bits, over the 4,096-bit RAM rule, but is read
       whole every clock.
     - low
     - Arrays read whole every clock are flops.
     - ``make elab`` at ``P = 16`` and ``make elab-product``
   * - 11
     - CI cannot measure the targets in ten minutes at ``P = 64``.
     - medium
     - CI compares every stage with the model at ``P = 16`` and over a
       short window at ``P = 64``. The full sweep is ``make sweep``.
     - ``make test`` at ``P = 16``. The short ``P = 64`` window is in
       ``make sweep`` only, because its build takes over 40 minutes on a
       loaded machine (known issue)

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
     - ``test_top_review.py::test_marker_latency_across_start_lanes``
       and the ``dt_dmap_marker`` proof
   * - 13
     - Single QPSK pilots decided in the wrong quadrant cause false slip
       corrections that cost about 0.54 dB.
     - high
     - The two polarizations are decided together. dt_cpr tracks their
       phase difference and decides the common quadrant from the
       coherent sum of both pilots.
     - ``test_top_review.py::test_no_false_slip_corrections``
   * - 14
     - Each recentering moves the timestamp by half a symbol, because the
       clock-tone phase does not see the target shift.
     - high
     - The timestamp uses the phase the interpolator applied to the
       training word, which includes the target.
     - planned (top-level recentering test)
   * - 15
     - With a conjugated input the CD term of the timestamp has the wrong
       sign (192 ps error at 8,000 ps/nm and 1.5 GHz).
     - high
     - The NCO frequency is negated in the CD term when the conjugation
       flag is set.
     - ``test_top_review.py::test_timestamp_with_iq_swap``
   * - 16
     - A datapath soft reset leaves the output superframe open, and the FEC
       merges two superframes.
     - medium
     - The soft reset closes the LLR gate and waits for the abort beat
       before the datapath reset is asserted.
     - ``test_top_reset.py`` and
       ``test_top_review.py::test_dp_reset_closes_open_superframe``
