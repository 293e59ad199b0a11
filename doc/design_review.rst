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
     - loop-latency assertions in the dt_eqa and dt_cpr checkers and
       ``test_eq_unit.py::test_loop_latency`` (23 clocks at ``P = 16`` in
       CMA, RDE and DD). The loop is 24 clocks at ``P = 8`` and 26 at
       ``P = 4`` (known issue at ``P = 4``)
   * - 2
     - With an IQ-swapped input at +1.5 GHz the decision-directed error
       ignores the conjugation, spins at -3 GHz and diverges. With
       swapped outputs, X is given Y's phase.
     - high
     - dt_fsync sends its swap and conjugation flags with the word at which
       they take effect, and dt_eqa undoes them on the error.
     - ``test_top_carrier.py::test_swapped_inputs_dd`` and the DD cases of
       ``test_eq_unit.py`` against the model
   * - 3
     - Recentering moves the taps and dt_tr's phase on the same clock, so
       every block between the interpolator and the filter is filtered
       half a symbol off.
     - high
     - dt_tr shifts a tagged word and returns the tag, and dt_eqa moves the
       taps when that word reaches the filter through one shared latency
       constant. The trigger is ±0.75 sample.
     - recentering handshake checked against the model in
       ``test_eq_unit.py``. The top-level test
       ``test_top_timing.py::test_recentering_each_way_in_lock`` does not
       yet drive a recentering (known issue)
   * - 4
     - A centroid computed once per superframe is added to a live timing
       phase, so a recentering just before the training puts the
       timestamp off by half a symbol.
     - medium
     - Phase and centroid are taken for the training word itself.
     - the timestamp takes the phase applied to the training word less
       the tap centroid. The top-level recentering test
       ``test_top_timing.py::test_recentering_each_way_in_lock`` does not
       yet drive a recentering (known issue)
   * - 5
     - The inverse-CD bank has zero group delay at the local oscillator, so
       the timestamp moves with the carrier offset (96 ps at 8,000 ps/nm
       and 1.5 GHz).
     - high
     - The timestamp adds the applied CD times the NCO frequency times
       lambda^2/c, and the testbench takes the truth at the transmit
       carrier.
     - ``test_top_review.py::test_timestamp_with_iq_swap`` at one
       offset, and ``test_top_timing.py::test_timestamp_frequency_offset``
       at -2.5, 0, +1.5 and +2.5 GHz
   * - 6
     - Rounding twice to 1/64 symbol and the permitted phase error leave
       about 12% of readings outside ±2/64 symbol.
     - medium
     - Phase and centroid are carried at 1/1024 symbol and rounded once.
     - ``test_top_timing.py`` timestamp tests. The timing term is the
       superframe average, but with 15 ps DGD and +80 ppm the error
       reaches 6.72/64 symbol (known issue)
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
       clocks at ``P = 16``), and ``test_top_acq.py`` the clocks spent in
       each sequencer state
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
     - ``test_top_timing.py::test_recentering_each_way_in_lock``, which
       does not yet drive a recentering (known issue)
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

4 Review of the decision-directed revision
==========================================

The revised dt_cpr and dt_eqa sections (the blind phase search, the short
decision-error path and radius-directed and decision-directed adaptation)
were reviewed before their RTL by a reviewer who had no part in them and read
only the requirements and those two sections. The reviewer recomputed the
formats and the loop count and checked the error turn-back numerically. The
cases worked through without a fault were the mode switch in mid-average, an
IQ-swapped input at +1.5 GHz with swapped outputs, a slip during DD, the
widths and saturation, and words without valid data. The findings are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 17
     - Recentering requests are decided only in CMA and RDE, so in DD mode
       (the state in lock) a drift that the timing loop does not follow
       moves the taps toward the edge with no request.
     - medium
     - Requests are decided in every adapting mode. dt_tr hands its seam
       sample and the direction with the acknowledge, and dt_mimo edits its
       history at the acknowledged word, so a move adds no symbol error
       (Design Specification, section 4.6.5, and section 6 below).
     - ``test_top_timing.py`` recentering tests
   * - 18
     - A move and the tap-bus rounding on the same edge lose the update of
       the block that has just adapted.
     - medium
     - ``eqa_taps`` after a move is the rounding of the moved internal
       taps.
     - ``test_eq_unit.py`` recentering cases against the model
   * - 19
     - ``ctl_eq_init`` and ``tr_shift_ack`` in the same clock with a
       request pending have no stated outcome.
     - medium
     - The init wins. No move is made, and the pending request and the
       settle count are cleared.
     - ``test_eq_unit.py`` directed init-against-move case
   * - 20
     - The loop count is 24 clocks at ``P = 8`` by the formula, but the
       measured table gave 23 in CMA only.
     - medium
     - The loop is remeasured in CMA, RDE and DD at ``P = 8`` and 16.
       It is 23 clocks for ``P`` of 16 and above, 24 at 8 and 26 at 4
       (known issue at ``P = 4``).
     - ``test_eq_unit.py::test_loop_latency`` and the loop assertion
   * - 21
     - With an average of N blocks the first block's update is in use
       22 + N clocks after it entered the filter.
     - medium
     - The limit is counted from the last block of an average, which is
       when the gradient is complete. N is not limited.
     - loop assertion in the dt_eqa checker
   * - 22
     - The dt_eqa section placed the DD switch after frame lock, against
       the requirements' order.
     - medium
     - DD is a sequencer state of its own after carrier lock and before
       frame lock. It cannot come before carrier lock, because the
       decision error has no meaning until the offset and phase are
       removed.
     - ``test_top_acq.py``
   * - 23
     - A one-polarization slip before the X-Y relation is known enters the
       relation, and is repaired only at the fourth disagreeing pilot.
     - low
     - Until the relation is valid each polarization is decided alone, and
       the relation is loaded only after two pilot words agree.
     - ``test_top_carrier.py::test_cycle_slips_corrected_at_pilot``
   * - 24
     - With two pilots in one word the slip count can count one slip
       once or twice.
     - low
     - The count is the number of changes of the applied offset, pilot by
       pilot in stream order.
     - ``test_cpr_unit.py``
   * - 25
     - The DD error cites a phasor table of the wrong scale, so a model
       built from it has a gain of 1/8.
     - low
     - The tables are named and cited by name.
     - ``test_eq_unit.py`` DD cases against the model
   * - 26
     - The decision error depends on the quadrant when one part of the
       symbol is exactly 0.
     - low
     - None in behaviour. The exception (about one symbol in 10^4) is
       stated in both sections.
     - none needed
   * - 27
     - Blocks filtered with the taps that an init or a singularity firing
       replaced still adapt.
     - low
     - Blocks whose first stage falls in the window after an init or a
       firing do not adapt.
     - ``test_eq_unit.py`` against the model
   * - 28
     - No rule ties the DD level to the CMA radius, so the DD switch
       changes the gain.
     - low
     - The equalizer section gives the CMA radius as 2L^2 (QPSK) and
       13.2L^2 (16QAM) of the DD level L.
     - ``test_top_carrier.py``
   * - 29
     - The loss of the blind phase search rests on a comparison that no
       make target repeats.
     - low
     - The sentence is removed. The search loss is part of the 16QAM
       penalty.
     - ``test_top_carrier.py::test_qam16_cd_scan_end_to_end``

5 Review of the timing gears, RDE targets and carrier lock rule
=================================================================

The tracking gear of dt_tr (Design Specification, section 4.5.9), the
radius-directed targets of dt_eqa (section 4.7.2) and the 16QAM search grid
and lock rule of dt_cpr (sections 4.10.4 and 4.10.10) were changed as unit
details, and their RTL was written before any review. A reviewer who had no
part in them then read only the requirements and those sections, and worked
cases through them with behavioural and Monte Carlo models of the stated
formulas. Their timing-noise figures at 15 ps of DGD rest on the threefold
noise increase that section 4.5.3 states. The cases worked without a fault
were the rail phases and the delay table of dt_tr, a 15 ppm offset step
while tracking, the recomputed RDE targets (within Monte Carlo noise of the
table) and the CMA hand-over at 10 to 20 dB, the search widths and grid, and
the lock rule's rough-word rates at ``P`` = 4, 16 and 64. Every finding
is fixed in the specification and the RTL as the table gives, and where
a target is still missed the README's known issues say so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 30
     - With 15 ps DGD and +80 ppm the applied phase errs by 66 to 81/1024
       symbol RMS in the acquisition gear and 29/1024 in the tracking gear,
       against 20.5/1024. The integrator wanders by 20 to 26 ppm, so in two
       of three model seeds tracking ended 750 to 780 clocks into DD, and
       the held acquisition gear then dropped ``tr_lock`` about once in 200
       windows.
     - high
     - The tracking gear smooths with a shift of 8 and runs at ``KP + 6``
       and ``KI + 13``, so the smoothing leaves about 10.8/1024 at this
       noise. It starts from a running average of the integrator over up
       to 4096 updates, and after a fall-back it starts again once the
       phase is within 1/16 symbol (sections 4.5.8 and 4.5.9).
     - ``test_top_timing.py::test_rms_phase_error_requirement_channel``
       and ``test_timestamp_across_cd``. Lock is held at -2,400 ps/nm, but
       the RMS error and the timestamps still miss their targets (README,
       known issues).
   * - 31
     - Entering DD with the integrator on its rail (+100 ppm, 80 ppm rail)
       always starts tracking and then falls back, and the phase error
       reaches 47.5/1024 symbol for 75 clocks, beyond the timestamp budget,
       on about 15% of DD entries at ``P = 16``.
     - medium
     - The gear rises only after 4095 updates in lock without a clamp of
       the integrator and with the smoothed phase within 1/16 symbol, so a
       loop on its rail stays in the acquisition gear (section 4.5.9).
     - ``test_top_timing.py::test_loop_at_rail_recovers`` (it does not
       check the timestamps after DD entry)
   * - 32
     - With no tone (loss of light with ``adc_valid`` high) the detector
       gives a constant phase, the tracking gear latches off after 256
       values, and the integrator walks to its rail, ``synth_freq`` 287 ppm
       off after 2,000 clocks.
     - medium
     - A block whose CORDIC ``x`` is below 256 holds ``p``, the integrator,
       its average and the gear (sections 4.5.8 and 4.5.9).
     - ``dt_tr_chk`` (``a_loop_holds_on_weak``, ``a_gear_holds_on_weak``).
       ``test_top_los.py`` does not check the synthesizer word.
   * - 33
     - A dt_tr reset while ``ctl_eq_mode`` stays 3 starts tracking with a
       zero integrator.
     - low
     - The 4095 updates that the gear needs are counted only with
       ``tr_lock`` at 1, and the count, the average and the gear are in the
       reset table (section 4.5.10).
     - ``dt_tr_chk`` (``a_gear_rises_settled``). No test resets dt_tr
       alone, which the receiver cannot do.
   * - 34
     - The RDE gain has further stable points at 0.52 of the grid (from
       22 dB) and 0.70 (from 25 dB), reached if RDE starts below about
       0.75 (0.38 and 0.64 with the earlier rings).
     - low
     - With CTRL.MOD16 set, CMA hands over to RDE only when the mean output
       power over 2,048 symbols is within 0.85 to 1.15 of ``R2 / 1.32``,
       and the attempt fails in CMA otherwise (sections 4.7.5 and 4.12.3).
     - ``test_eq_unit.py::test_rde_stable_gain`` (11.5 to 16 dB only) and
       ``test_top_small.py::test_rde_entry_power_p4`` (a 16QAM field enters
       RDE, a QPSK field with MOD16 set fails in CMA). No run starts RDE
       from a low gain.
   * - 35
     - Words with ``foe_valid`` low still add to the carrier lock score, so
       with the single-lane rule (16QAM at ``P`` of 8 or less) two gaps
       within 64 words drop ``cpr_lock`` with every valid word clean.
     - low
     - Fixed. A word with ``foe_valid`` low leaves the score unchanged, and
       a lane whose window holds a symbol of such a word is never rough
       (Design Specification, section 4.10.10).
     - ``test_cpr_unit.py::test_lock_ignores_part_windows``

6 Review of the recentering seam path
=====================================

The recentering seam was removed by a new path between units. dt_tr hands
dt_mimo the direction of the move and one more interpolated sample with the
acknowledged word, and dt_mimo edits its filter history at that word
(Design Specification, sections 3.5, 4.5.5, 4.5.7, 4.6.5 and 4.7.9). A
reviewer who had no part in it read only the requirements and those
sections, worked the edit by hand and checked it with a small integer model
of the interpolator, the history edit and the filter. The cases worked
without a fault were both directions at ``P`` = 4 and 16 (200 random cases
per direction and size, each equal to the moved taps on dt_tr run from the
start at the new target), a changing phase and a clamp as the text states
them, the 8-sample seam window and the 14th history sample, the tap timing
at the acknowledged word, a gap at the move, an acknowledge without a
pending request, an initialization or a reset of dt_eqa or dt_mimo on the
acknowledge clock, a singular firing next to a move, and the blocks of the
gradient that the move excludes. The one finding on this path is listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 36
     - A reset of dt_tr alone during a recentering leaves the request
       pending, with no acknowledge to come, and the taps one sample off
       against a target of 0.
     - medium
     - dt_tr, dt_mimo and dt_eqa take the same datapath reset, so the
       case cannot occur in the receiver. Sections 4.5.10 and 4.7.9 say so,
       and a harness that resets dt_tr alone must pulse ``ctl_eq_init``
       with it.
     - none (no reset of dt_tr alone exists at the top level)

7 Review of the reworked timing gears
=====================================

The same review read the reworked gears of dt_tr (Design Specification,
sections 4.5.4, 4.5.6 and 4.5.8 to 4.5.10) in the form they had before
their RTL, that is before the rule that a lock window fails only on 16 weak
blocks, the stated clocks of ``tr_lock`` and the start of the tracking gear
at a full average of 4095 updates. The reviewer worked the cases on a
clock-by-clock model of those sections at ``P = 16`` with white phase noise
of 245/1024 symbol per block, which stands for 15 ps of DGD. The figures
below are that model's, not the testbench's. The cases worked without a
fault were DD entry with the integrator on its rail (now blocked), a reset
of dt_tr alone (the acquisition gear holds for at least 64 + 1024 updates),
weak blocks holding the loop, the tone factor of 0.356 at 15 ps, the rail
example of 34.08/1024, the delay table and the bound on ``s``. Findings 30
to 33 of section 5 are the earlier review of the same gears. Findings 37,
39 and 41 are fixed in the specification and the RTL, finding 42 in the
specification alone, and the fix column gives the reason for each of the
others.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 37
     - The integrator average ``A`` is kept when the tracking gear falls
       back and when DD ends, so a re-entry after a change of clock offset
       loads a stale ``I``. A 15 ppm step while tracking cycles the gear 6
       times in 20,000 clocks at 23.5/1024 RMS. DD left and entered again
       2,000 clocks after the offset moved from +80 to +20 ppm gives 111/1024
       RMS and an ``s`` of 490/1024.
     - high
     - Fixed, with row 44. The windows of the average restart when ``dd``
       falls and when ``G`` falls by rule 3, and the tracking gear starts
       only when two window means agree within 7.6 ppm and ``I`` is within
       3.8 ppm of their mean (Design Specification, sections 4.5.8 and 4.5.9).
     - ``test_top_timing.py::test_timestamp_two_reacquisitions`` leaves DD
       and enters it again at one clock offset. No test steps the offset
       while tracking or between two locks.
   * - 38
     - The stated 10.8/1024 RMS leaves out the detector's wrap and the loop.
       With both, the model gives 14 to 17/1024 in steady tracking, and 14
       of 20 seeds exceed 20.5/1024 over the first 8,192 clocks after the
       change of gear, because the acquisition gear's proportional part and
       the words in flight swing the phase while the tracking gains pull it
       back slowly.
     - medium
     - Partly. The tracking gear now starts from the mean of two agreeing
       windows of 2048 updates and only with the predicted phase within
       1/64 symbol (rows 37 and 44). The testbench measures 22.53/1024 on
       the requirements' channel, against 29.73/1024 with the running
       average, from a swing of about 30/1024 that follows the change of
       gear by 1,000 clocks while the integrator is within 0.5 ppm.
     - ``test_top_timing.py::test_rms_phase_error_requirement_channel``
       (expected failure)
   * - 39
     - A weak block still updates the smoothed phase ``s`` (section 4.5.4),
       although it holds the loop and the gear, so 1,000 faded blocks in DD
       walk the applied phase by about 37/1024 RMS.
     - medium
     - Fixed for weak blocks. A weak block leaves ``s`` as it is (Design
       Specification, section 4.5.4). Blocks of noise alone, as in a loss of
       light, are not weak at the limit of 256 and still move ``s``. A limit
       relative to the usual tone was not built.
     - Model comparison of the tr stage in ``test_top_small.py``, whose
       records begin with weak blocks before the signal.
   * - 40
     - The target phase ``g`` has no bound. At ``g = +1024`` about half of
       the words in lock clamp, and at ±512 the margin to the clamp is 512
       less the phase. No channel within the requirements was shown to
       reach it.
     - low
     - None. A limit in dt_tr alone would acknowledge a move that it did
       not make, and steering the loop toward ``g`` would undo the move.
       The margin and the bias of 896/1024 symbol below which ``|g|`` stays
       at 512 are stated in the Design Specification, section 4.5.7.
     - none
   * - 41
     - With the loop off, the gear can rise on ``tr_lock`` alone with an
       empty integrator. Enabling the loop in DD then starts the tracking
       gains from ``I = 0`` and lets the phase lag by about 330/1024 at
       +80 ppm before the gear falls back.
     - low
     - Fixed. Rule 1 of the Design Specification, section 4.5.9, clears
       ``G`` and ``R`` in the clock in which ``ctl_tr_loop_en`` rises.
     - none at the top level, where the sequencer enables the loop before
       DD
   * - 42
     - The tracking gear needs a long run of unclamped updates, so a rail
       close to the clock offset delays it: at +80 ppm a rail of 100 ppm
       first reached tracking after 14,453 to 30,194 clocks in the model,
       and 120 ppm after about 3,000.
     - low
     - Fixed in the text. The Design Specification, section 4.5.8, asks
       for a rail of at least the largest clock offset plus 60 ppm, and the
       reset value of TR_RAIL is the whole word range.
     - none
   * - 43
     - No update of ``u`` happens during a loss of signal if dt_cdc forms
       no block from a gap, so ``tr_lock`` can stay 1 through the gap.
     - low
     - None. dt_cdc forms no block from a gap of ``adc_valid``, and
       ``fe_los`` is high through such a gap, so the sequencer leaves its
       locked states before the held ``tr_lock`` can matter (Design
       Specification, section 4.5.6).
     - ``test_top_los.py`` (loss of signal in lock)

8 Second review of the reworked timing gears
============================================

A second review read the revised dt_tr section (Design Specification,
section 4.5) after the fixes of section 7, without sections 4.1.6, 4.4,
4.6.5 and 4.7.9. The reviewer worked the cases on a behavioural model of
the section at ``P = 16`` with white phase noise of 245/1024 symbol per
block, as in section 7, and the figures in the failing cases are that
model's. It confirmed the fixes of findings 39 and 41, found 37 fixed only
in part and 40 and 42 not fixed, and raised the findings below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 44
     - A stale average still reaches the tracking gear. The count restarts
       when DD ends, but it runs again outside DD, and a bound of 3.8 ppm on
       ``I - A`` lies inside the 22 ppm wander of the acquisition
       integrator. DD left at 15,000, the offset moved from +80 to +20 ppm
       at 16,000 and DD back at 17,000 started tracking with ``A`` 19.5 to
       22.9 ppm high, and gave 36 to 50/1024 RMS.
     - high
     - Fixed differently. ``A`` is now the mean of two windows of 2048
       updates, and the gear starts only when their means agree within
       7.6 ppm, so a window that holds a pull-in or an offset change keeps
       it out. The proposed clear of the count when DD starts was not taken,
       because it would hold the acquisition gear past frame lock on the
       requirements' channel.
     - ``test_top_timing.py::test_rms_phase_error_requirement_channel`` and
       ``test_pull_in_at_range_edge`` (start of the gear). No test moves the
       offset between two locks.
   * - 45
     - The minimum rail was misstated (257,698 is the 60 ppm margin alone,
       and 160 ppm is 687,195 for the ±100 ppm range), and at 160 ppm the
       integrator still clamped 99 to 214 times in 27,000 clocks. With a
       rail of 100 to 120 ppm at a 100 ppm offset the tracking gear never
       started.
     - medium
     - Text corrected in the Design Specification, section 4.5.8, which now
       recommends the reset value of TR_RAIL. A count that restarts only on
       a run of clamps in one direction was not built.
     - ``test_top_timing.py::test_loop_at_rail_recovers`` (rail below the
       offset)
   * - 46
     - The target phase ``g`` is still unbounded (finding 40). Two moves in
       one direction give ``g = 1024``, about half of the words clamp and
       ``tr_lock`` stays 0 until a reset of dt_tr.
     - medium
     - None. A bound needs dt_eqa to hold back the request, or a flag to
       dt_ctl, and the ports were kept. No channel within the requirements
       was shown to ask for a second move.
     - none
   * - 47
     - The timestamp bound has about two standard deviations of margin in
       steady tracking (3.3% of instants outside ±32/1024), and the first
       4,096 clocks after the change of gear give 11 to 28/1024 RMS.
     - medium
     - None in dt_tr. The settling time after the change of gear and a
       timestamp error budget are not stated.
     - ``test_top_timing.py::test_timestamp_two_reacquisitions``
   * - 48
     - ``synth_freq`` resets to 0 and not to ``ctl_synth_base``, so a reset
       of dt_tr alone sends the synthesizer word 0 for the reset.
     - low
     - None. A register cannot reset to a signal, and in the receiver dt_tr
       shares the datapath reset, after which the sequencer acquires again.
     - none
   * - 49
     - A run of weak blocks holds ``p`` with the last proportional part, up
       to about 50 ppm in the acquisition gear, for as long as the tone is
       lost.
     - low
     - None yet. Proposed: send ``I`` alone while blocks are weak.
     - none

9 Review of the DD tap leak
===========================

A fresh review read the requirements and sections 4.7.5 and 4.7.6 of the
dt_eqa section with the DD tap leak, after its RTL had been built and its
top-level tests run, so its findings are not fixed in this design. The
reviewer worked the cases on the fixed point of a leaky LMS update and an
independent 16QAM bit-error calculation with decisions at 0 and ±2L, not
on the model or the RTL. It found no fault in the truncation of negative
taps, the saturation, the averaging, the rules for recentering,
reinitialization and mode switches, the SOP tracking at 500 krad/s or DGD.
The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 50
     - The stated signal gain with the leak (0.917 of ``L``) does not follow
       from the stated DD time constant. At ``mu`` 6 the leak scales the
       taps by 0.941, which gives about 0.885 of ``L``. If decisions are
       taken at fixed multiples of ``L``, that gain alone costs 0.65 to
       0.78 dB of the 0.8 dB DP-16QAM budget.
     - high
     - The leak of every tap is replaced by a leak of the out-of-band
       part of the taps only (Design Specification, section 4.7.5), which
       holds the gain at 0.940 of ``L`` against 0.941 without a leak in
       the floating-point equalizer model at ``P = 16`` and 0.938 against
       0.940 at ``P = 64``, ``mu`` 6, one block per average.
     - ``python3 -m dtmodel.eqfloat`` (by hand); the top-level run of
       ``test_top_carrier.py::test_qam16_cd_scan_end_to_end`` with the new
       leak has not been made
   * - 51
     - The benefit is transient and the cost permanent. The out-of-band
       error decays in 102,000 to 164,000 symbols without the leak and 41,000
       to 47,000 with it, while the in-band shrink lasts as long as DD runs.
       The requirements' window of 131,072 symbols after lock lies inside
       the transient.
     - medium
     - The out-of-band leak costs almost no in-band gain, so it runs for
       as long as DD runs. In the floating-point model its DP-16QAM penalty
       is 0.23 dB over the first 131,072 symbols and 0.08 dB in steady state
       at ``P = 16`` (0.19 and 0.21 dB at ``P = 64``), with an out-of-band
       time constant of 16,384 symbols.
     - ``python3 -m dtmodel.eqfloat`` (by hand, section 4.7.5 of the Design
       Specification)
   * - 52
     - The leak shrinks each direction in inverse proportion to its power,
       so under PDL the weak polarization loses the most gain (0.81 to 0.885
       of ``L`` at 6 dB, 0.70 to 0.83 at 10 dB).
     - medium
     - The out-of-band leak leaves the weak output at 0.921 of ``L`` under
       6 dB PDL, against 0.923 without a leak and 0.861 with the leak of
       every tap, with BERs of 3.41e-2 and 9.2e-3 for the two outputs.
     - ``python3 -m dtmodel.eqfloat --case pdl6`` (by hand); no top-level
       PDL run in DD was made
   * - 53
     - ``test_dd_leak`` drives zero gradients, so it cannot tell the order of
       the step, the leak and the saturation apart near a rail.
     - low
     - ``test_dd_leak`` now adds a constant known step to the X row from
       clock 700, which drives parts past both rails, and checks step,
       leak and saturation against the rule written in the test.
     - ``test_eq_unit.py::test_dd_leak``
   * - 54
     - The revised ``test_dd_loop_latency`` holds ``cpr_eq_valid`` for one
       clock only, so with more than one block per average no DD update
       happens and the case is not tested.
     - low
     - The test holds ``cpr_eq_valid`` at the S1 clocks of every block of
       the average, so the three-block average completes and its update
       is timed.
     - ``test_eq_unit.py::test_dd_loop_latency``

10 Review of the determinant clock tone
=======================================

The timing estimator of dt_tr was replaced by the determinant of the 2x2
clock-tone matrix, with a coherence test for weak blocks, one set of loop
gains and a loop centre that follows the recentering target (Design
Specification, section 4.5). A fresh reviewer read only the requirements
and that section, with sections 4.2.5, 4.2.8 and 4.4.2 to 4.4.6 for the
bins, before its RTL. The reviewer worked the cases on an integer twin of
sections 4.5.4, 4.5.7 and 4.5.8 at ``P`` = 64 and 16, a floating-point
band-edge model with first-order PMD and PDL, and a bit-level model of the
detector from the matrix on, and reproduced the section's own per-block and
coherence figures within a few percent. It found no fault in the
determinant's phase, its sign through the interpolator and the loop, the
widths of the determinant, the CORDIC and the coherence comparison, the
behaviour at 0, 15 and 20 ps of DGD and at 3 dB of PDL, the half-symbol
ambiguity, the seam positions, or the latency chain. The findings and
their fixes, made in the specification and the RTL, are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 55
     - A dark input with words still arriving gives ``d = 0``, so ``A`` and
       ``B`` are 0 and the comparison 0 >= 0 makes every block strong. The
       CORDIC angle of a zero vector gives ``m`` = -142/1024 on every block,
       the windows are clean and the integrator ramps to the word limit in
       about 43,000 clocks.
     - high
     - Fixed. A block is strong only if its own ``x1`` is above 0
       (section 4.5.3).
     - assertion ``a_weak_zero_block`` of the dt_tr checker; no test drives
       a dark input
   * - 56
     - The lock test compares only the first and last ``u`` of a window.
       At ``P = 64`` and ±100 ppm, with the loop enabled 2,100 clocks after
       reset, ``W`` fires 4 to 6 times (each a one-sample step of the
       output with no acknowledge) while ``tr_lock`` is already 1.
     - high
     - Fixed. A window is clean only if every ``u`` in it is within the
       tolerance of the reference and no update had a nonzero ``W``
       (sections 4.5.4 and 4.5.6).
     - ``test_top_timing.py::test_pull_in_at_range_edge`` at ``P = 16``;
       the ``P = 64`` case is for ``make sweep``
   * - 57
     - The pull-in figures of section 4.5.9 left out that the phase moves
       by ``P * 10^-4`` symbol per clock while the integrator fills, so
       the applied error is hundreds of 1/1024 symbol at ``P = 64`` for the
       first thousand clocks.
     - medium
     - Fixed in the text. The loop twin now moves the phase by ``P`` times
       the offset, and section 4.5.9 gives the peak (292/1024 at
       ``P = 64``) and the settling (2,346 clocks).
     - ``make tr-float``
   * - 58
     - With the rail below the offset at ``P = 64``, the loop holds lock
       only while the proportional phase stays inside half a symbol, that
       is for ``offset - RAIL`` below 41.6 ppm (``L = 16``). At a rail of
       55 ppm against 100 ppm the clock slips 16.5 symbols per 10,000
       clocks.
     - medium
     - Fixed in the text. Section 4.5.8 states the bound per size and that
       ``RAIL`` must be set within it.
     - ``test_top_timing.py::test_loop_at_rail_recovers`` at ``P = 16``,
       where the bound is about 180 ppm
   * - 59
     - ``synth_freq`` resets to 0, not to ``ctl_synth_base``, so a reset of
       dt_tr alone commands the synthesizer away from its trim (row 48).
     - medium
     - Fixed. ``synth_freq`` is formed from the loop word register and
       ``ctl_synth_base`` without a register of its own (section 4.5.8).
       The delay table is unchanged, because it is counted from the word
       at the port.
     - assertion ``a_synth_reset`` of the dt_tr checker
   * - 60
     - Two recentering moves in one direction 150 clocks apart take the
       residual to -1,022, words clamp and each clamp drops ``tr_lock``
       (row 46).
     - medium
     - Fixed. A request is held until the new target is within 768 of the
       loop centre, which follows the target at 1/1024 symbol per 64
       blocks (section 4.5.7). dt_eqa keeps the request pending meanwhile.
     - assertions ``a_take_near_centre`` and ``a_request_kept``; no
       top-level test makes two moves in one direction
   * - 61
     - The timestamp budget assumed white block noise, but neighbouring
       blocks overlap by half (lag-1 correlation 0.41 at ``P = 64``), which
       raises the spread of the superframe mean by 14 to 34%, and 6 dB PDL
       raises the block error to 36.9/1024.
     - medium
     - Fixed in the text. The twin is driven by the float model's block
       errors, with and without 6 dB PDL, and by the recorded bins at
       ``P = 16``, and section 4.5.9 restates the budget. At ``P = 16`` on
       the requirements' channel dt_tr alone takes 17.5/1024 of the
       16/1024 that the budget leaves.
     - ``make tr-float``; the timestamp tests of
       ``test_top_timing.py``
   * - 62
     - The smoothing update is a 17-bit subtract and a 25-bit add in one
       clock, against the rule of one carry-save tree and one
       carry-propagate add per stage.
     - low
     - None. A block can arrive on every clock, so the recurrence cannot
       be split. The earlier design's same recurrence at 24 bits met the
       slow corner with 438 ps of slack, and section 4.5.4 says so. The new
       dt_tr has not been synthesized.
     - ``make synth`` (not run on this design)
   * - 63
     - A bit-accurate model lacks ``DT_LAT_TR``, ``DT_NEDGE``, the widths of
       ``I``, the line and ``pend``. A window that opens on a weak block has
       two readings, and ``g`` saturating at 32,767 makes a move at the
       limit 511.
     - low
     - Fixed. The values and widths are in section 4.5, the reference is
       the first ``u`` whether weak or not, and a request that would take
       ``|g|`` past 32,256 is held.
     - tr stage of the model comparison
   * - 64
     - At a loss of light with only noise and the loop enabled, 3.9e-4 of
       noise blocks at ``P = 64`` are strong, and each moves the
       integrator. Over 10 ms the integrator walks by a median of 52 ppm
       (row 49 covers only the proportional part).
     - medium
     - Fixed. While the last lock window had 16 or more weak blocks the
       integrator and the centre hold (flag ``V``, sections 4.5.6 and
       4.5.8), and a weak block sends the integrator alone.
     - assertions ``a_weak_window_holds`` and ``a_weak_sends_integrator``;
       ``test_top_timing.py::test_weak_blocks_hold_phase``

Rows 44, 45 and 47 of section 8 belonged to the tracking gear and its
integrator windows, which the single set of gains removes: there is no
average to go stale, no count for a rail to restart, and the settling after
lock and the timestamp budget are stated in section 4.5.9. Row 46 is closed
by row 60, row 48 by row 59 and row 49 by row 64.

11 Review of the out-of-band leak and the delay engine
=======================================================

A fresh review read the requirements and sections 4.7.5, 4.7.11, 4.8.7 and
4.12.5 of the Design Specification and section 4.9 of the Interface
Specification, before the RTL was read and without it. The reviewer wrote
its own bit model of the engine and steady-state MMSE solutions of the
15-tap T/2 equalizer with the leak as a regularizer (1x1 and 2x2, residual
CD, carrier offset, first-order PMD and PDL, noise-free taps), and made no
adaptive run. It found the leak rate, the kernel, the widths, the one update
of age, the loop budget, the engine's arithmetic and ranges, the handling
of recentering moves and initializations sound, with the leak costing 0.1%
of gain and 0.002 to 0.011 dB in its MMSE model. The findings are listed in
the following table. Row 65, whose fix is specified but not built, is
listed in the README's known issues.

The fix of row 65 was then reviewed by one fresh reviewer, which read the
requirements and the changed sections of the Design Specification (3.5,
4.7.1, 4.7.11, 4.8.2 and 4.8.7) only, without the RTL or the model. It
worked NumPy cases of the specified arithmetic and made no build or
simulation. It recomputed the units, constants, table rows and worked
example exactly, and found the widths, rounding, wrap, schedule and the
timing of the new stages sound. Its findings are rows 71 to 73 of the
table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 65
     - The engine takes the slope of ``det W`` around the local oscillator,
       but the timestamp needs the delay at the carrier. Residual CD puts an
       even phase into ``det W`` that ``z+ - z-`` removes, so the group
       delay that the equalizer takes out at the carrier is lost: 0.0197/64
       symbol per ps/nm at +1.5 GHz and 0.033/64 at +2.5 GHz, past ±2/64
       above about 102 and 61 ps/nm of residual CD.
     - high (medium if dt_cde leaves less than about 50 ps/nm)
     - Specified, reviewed (rows 71 to 73) and built. The engine also sums ``W(0)``, with a scaling of its own, and takes a
       third determinant and CORDIC beside the other two, so the delay
       ``E`` and the schedule do not change. It reports the curvature ``b
       = z+ + z- - 2 z0`` (16 bits, 1/65536 turn) at the delay's done
       pulse, and dt_eqa filters it onto a new output ``eqa_curv``. dt_fsync
       adds ``q = (b * (Fo >>> 9) + 2^15) >>> 16`` beside the group-delay
       term, with the carrier word ``Fo`` of that term taken at the
       training word (Design Specification, sections 4.7.11 and 4.8.7).
       Taking ``W`` at ``f_c ± 1/8`` was not chosen because it needs
       twiddles that follow the carrier. For the stamps of
       ``test_timestamp_across_cd[p05000]`` (300 ps/nm residual at
       +0.9 GHz) the term is 57/1024, which is 3.56/64 of the measured
       -4.41/64 to -4.66/64 symbol.
     - ``test_model_ts_curvature.py`` checks the specified arithmetic
       against the phase of ``det W`` on fitted noise-free taps, and
       ``test_top_timing.py::test_timestamp_residual_cd`` runs the term on
       adapted taps at ``P = 16`` (mean stamp error -0.09 and -1.18/64
       against -5.42 and -8.69/64 without it, every stage matching the
       model). That test still fails on the spread of the stamps
       (Verification Plan, section 12.2), so the row has no passing test
   * - 66
     - A singular reload makes the Y row the time reverse of the X row, so
       its delay is the negative of the X row's. A training soon after the
       firing gives a delay from the half-converged row, 16/64 symbol off in
       the review's case (15 ps, 3 dB PDL, delay -256/1024), which puts the
       next superframe's stamps about 11/64 off.
     - medium
     - No training starts the engine for ``16384 / P`` clocks (16,384
       symbols) after a firing, so the delay holds the value before the
       reload, plus the moves, while the new Y row converges.
     - ``test_eq_unit.py::test_delay_held_after_singular_reload``
   * - 67
     - The text said that a superframe's average uses the taps of the
       training that opened it. The first 40 words use the result of the
       training before.
     - low
     - The dt_eqa section and the README now give the 40-word lag.
     - text
   * - 68
     - A datapath reset in the middle of a DGD run was not specified, so a
       run begun before the reset could load its old result after it.
     - low
     - The dt_ctl section now states that the engine is held idle and the
       block count at 0 while ``dp_rst_n`` is low, as the RTL does, so the
       first start after the release is taken.
     - ``test_ctl_dgd_unit.py::test_dgd_monitor_schedule`` reads the value
       under the datapath reset; the reset in mid-run has no test
   * - 69
     - The widths of ``D_now`` and ``S_mv`` and their overflow were not
       given.
     - low
     - Both are 16-bit two's complement and wrap, as stated now.
     - text
   * - 70
     - Three figures were wrong: the steady window is 9.6, not more than
       ten, out-of-band time constants of the step gear; the leak of every
       tap was said to hold the gain at the review's figure; the arcsine is
       0.17% low at 0.5 symbol, not 0.1%.
     - low
     - Corrected in the dt_eqa section. The float model's 0.90 of ``L`` for
       the leak of every tap is an adaptive figure with noise, and the
       review's MMSE model gives 0.971 of the no-leak gain (0.913).
     - text
   * - 71
     - One training's ``b`` is too noisy for the stamp, because its noise
       does not depend on the residual CD and ``q`` scales it by ``f_c/2``.
       With white tap noise that gives the engine's 23/1024 at zero DGD,
       one training's ``q`` has a standard deviation of 9.0, 14.9 and
       24.3/1024 symbol at 0.9, 1.5 and 2.5 GHz, and rounding plus three
       standard deviations at zero residual CD grows from 1.91/64 to
       2.70/64, 3.62/64 and 5.28/64 symbol, against 1.5/64. The absolute
       level is inferred, the ratio to the delay's own noise is not. Note
       that the delay's part alone gives 1.91/64.
     - high
     - dt_eqa filters ``b`` and publishes the filtered value. The state
       has 5 fraction bits, the first result after a clear loads it, and
       the gain grows from 1 to 1/32 with the count of results, within a
       factor of two of a running mean. The time constant is 32 trainings,
       which brings one training's ``q`` noise to 0.126 of its value
       (Design Specification, section 4.7.11).
     - none yet; ``test_engine_against_channel`` needs cases with
       residual CD and an offset on adapted taps, to measure the noise of
       ``b`` and of the delay in the same run
   * - 72
     - The first timestamp after lock could carry ``q = 0`` (0 after reset
       or ``ctl_eq_init`` when no training had reached the engine), 9.88/64
       symbol off at -300 ps/nm and -2.5 GHz, or a stale ``q`` from a CD
       before a protection switch, 19.75/64 off for +300 then -300 ps/nm
       at -2.5 GHz.
     - medium
     - dt_eqa gives ``eqa_curv`` a valid bit, ``eqa_curv_valid``, cleared
       by reset and ``ctl_eq_init`` and set with the first filtered result.
       A training with the bit low is not a timestamp and does not become
       the previous timestamp (Design Specification, section 4.8.7). In
       the acquisition the engine runs on the trainings before lock, so no
       timestamp is lost. A singular firing restarts the filter and clears
       the bit, because the taps that it replaced are singular and their
       ``b`` is noise (Design Specification, dt_eqa section 4.7.11).
     - ``test_eq_unit.py`` and the dt_fsync timestamp checks once the RTL
       and the model have the bit; no test yet
   * - 73
     - Two cases were not worked. A change of ``ctl_cd_applied`` in lock
       would pair ``g`` at the new CD with ``b`` of older taps, 3.3/64 for
       a 100 ps/nm step at 2.5 GHz. ``b`` of taps that collapse before a
       singular firing is noise, as the delay of those taps is.
     - low
     - ``ctl_cd_applied`` changes only in CD_LOAD, after the
       ``ctl_eq_init`` of FLUSH, so the filter restarts with every new
       applied CD. The firing restarts the filter, so the ``b`` of the
       collapsed taps does not outlast it. Before the firing one such
       ``b`` moves the filtered value by 1/32 of its error, at most
       1,024/65,536 turn, which is 3.1/64 symbol at 2.5 GHz.
     - ``test_eq_unit.py::test_curvature_filter_across_singular_reload``;
       the collapse before the firing is listed in the Verification Plan,
       section 12.4

12 Review of the tone-matrix CD metric
=======================================

The metric of dt_cde over the full 2x2 band-edge tone matrix, with one
stored set of raw blocks, was reviewed before its RTL by one fresh reviewer
on the requirements and the changed sections. The findings of that review
were fixed in the specification before the RTL was written: Q drops 8 bits
instead of 16, so that bins with noise below about 80 LSB rms no longer
leave most coarse metrics at zero and an input of zeros no longer passes
the flat test with 101 equal metrics, and a coarse sum below 2^13 is flat.
The invariance is stated for first-order PMD without PDL, and the bias
spread, the table's entries beyond the last preimage, the start pulse, the
bound on a scan without blocks, the compare widths and the stages of the
coarse end are written down. Two findings were rejected, one on the timing
of the tree (``dt_cde_tree`` at ``P = 64`` meets the slow corner with
627.5 ps of slack) and one on the bound of the CD_SCAN timeout. The failing
cases of that review are kept only in the project's history.

A second fresh reviewer then read the requirements, section 4.4 of the
Design Specification and the register map of the Interface Specification
only, without the RTL, the model or the tests. It wrote its own NumPy model
of sections 4.4.3 to 4.4.7 and its own channel (no clock offset, phase
noise, quantization or SOP motion) and recomputed the constants, widths,
noise figures, ramp sign, scan timing, store schedule and output rounding,
which it found sound. Its findings are listed in the following table. None
of them is fixed yet, and the README's known issues carry them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 74
     - The reset FLAT_RATIO of 32 (peak above 2.0 times the mean) rejects
       valid signals at ``P = 64``. With 64 blocks, 8,000 ps/nm, 15 ps DGD
       at 45 degrees to a 10 dB PDL axis, +1.5 GHz and DP-QPSK at 10.3 dB,
       the peak is 1.65 to 2.02 times the mean and ``cde_fail`` is set on 7
       of 8 seeds, although the peak lies at the right candidate. 6 dB PDL
       fails 1 of 8, and 8 dB without PDL 3 of 8. The cross entries of the
       matrix raise the floor. Noise alone reaches at most 1.276.
     - medium
     - Proposed: a reset ratio of 24 (1.5 times the mean). Not made. At
       BLOCKS of 3 and 4 noise reaches 1.81 and 1.51 times the mean, so a
       ratio per BLOCKS value is also needed.
     - none yet
   * - 75
     - No ratio is given for the reduced sizes. At ``P = 16`` only 21 or 22
       separates noise (up to 1.265) from a DP-16QAM case at 13.5 dB
       (down to 1.393), and ``P = 32`` needs about 24. The ``P = 16`` tests
       write 20, below the noise maximum of the review's model.
     - low
     - Not made. The ``P = 16`` ratio of the tests is listed in the
       Verification Plan, section 12.4.
     - none yet
   * - 76
     - The flat test is not scaled with BLOCKS. With one block, noise
       alone is reported as a valid CD on 32 of 32 seeds (sum at least
       2.5e6, peak up to 3.61 times the mean), with two blocks on 23 of 32
       and with four on 3 of 32. With one block a clean signal of 98.7 LSB
       rms has a sum below 2^13 and fails on 8 of 8.
     - medium
     - Proposed: compare the sum shifted right by BLOCKS with 2^7 and take
       BLOCKS below 3 as 3. Not made.
     - none yet
   * - 77
     - A gap of ``cdc_edge_valid`` in round 0 followed by another channel
       mixes two channels in the store, and the scan reports the CD from
       before a protection switch on 4 of 4 seeds.
     - medium
     - None in dt_cde. In every state from CD_SCAN to FRAME_LOCK the
       sequencer returns to FLUSH on ``fe_los``, and the next attempt's
       start puts dt_cde back to block 0 of round 0 (Design Specification,
       sections 4.4.6 and 4.12.3), so the mixed store is never used.
     - ``test_top_release.py::test_protection_switch_to_new_cd`` and
       ``test_top_acq.py::test_protection_switch_to_new_cd``; no unit test
       restarts a scan in round 0
   * - 78
     - The bias table is undefined at ``P = 8``. The expected refine peak
       of a true 0 is +7.86, so for refine offsets of 1 to 7 the table has
       no preimage, a true -25 ps/nm is reported with the wrong sign, and
       a true -125 ps/nm as -60.
     - low
     - Not made. No CD accuracy is stated at ``P`` = 4 and 8, which serve
       bit-exact, protocol and formal checks, but the sentence that the
       scan finds the sign in every case is still unqualified.
     - none yet

13 Review of the lag check and the row move
============================================

The X/Y lag check of dt_fsync and the row move of dt_eqa were reviewed
before their RTL by one fresh reviewer on the requirements and the changed
sections. Its six findings were fixed in the specification and then in the
RTL: a move is neither asked for nor applied while ``eqa_reload`` is high
after a singular reload, a lag found in lock clears frame lock, and a match
needs 0.707 of the amplitude sum, because the sum one symbol off keeps 0.54
of it for the product's training. The failing cases of that review are kept
only in the project's history.

A second fresh reviewer then read the requirements, sections 4.8, 4.7.9 to
4.7.11 and 4.12.3 of the Design Specification and the register map only,
without the RTL, the model or the tests. It rebuilt the training sequences,
wrote an integer model of the delay engine and recomputed the widths,
thresholds, lag sums, noise rates, timing chain and conventions, which it
found sound. Its findings are listed in the following table. Rows 79, 80,
82, 83, 84 and 85 were fixed in the specification, the RTL and the model
after the review, and the fixes were not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 79
     - The engine's delay wraps after a row move. With the lag-0 X row at
       +2.2 samples and 0.25 of the tap energy, and the Y row 2 samples
       earlier, the move gives a tracked delay of 1127, but the engine on
       the next training returns -919, because ``E`` reads only ±1 symbol.
       At ``P`` = 32 and 64 the first stamps of the lock are then +128/64
       symbol off.
     - high
     - A run that starts with ``eqa_reload`` low is unwrapped against the
       tracked delay, keeping the residue modulo two symbols. A run that
       starts after reset, ``ctl_eq_init`` or a firing takes ``E`` as it
       is (Design Specification, section 4.7.11).
     - ``test_eq_unit.py::test_delay_follows_row_move_past_one_symbol``
       and ``test_model_units.py::test_delay_timeline_unwraps_after_row_move``
   * - 80
     - A move measured on the old taps is applied to the initialization
       spike. A ``ctl_eq_init`` ten clocks after the training, before the
       decision, leaves ``eqa_reload`` low, and the move then shifts a row
       of the new spike, which puts the rows one symbol apart.
     - medium
     - Reset and ``ctl_eq_init`` set ``eqa_reload``, and an engine start
       on a training word that was filtered with the old taps does not
       clear it. dt_fsync does not yet discard a check whose training saw
       ``found`` fall.
     - ``test_eq_unit.py::test_row_move_dropped_after_init`` and
       ``test_model_units.py::test_reload_after_reset_init_and_firing``
   * - 81
     - At a 16-symbol training (``P = 4`` with a 256-symbol frame) a lag of
       one symbol hides the frame. The true start wins the search window in
       0 to 2 of 100 windows, against 90 to 97 when aligned, so the lag
       check never runs there.
     - medium
     - None in the design. Section 4.8.9 states the limit. The product's
       training is not affected.
     - ``test_model_lag.py::test_lag_at_train_len_16_hides_the_frame``
   * - 82
     - ``eqa_reload`` was defined two ways, as "no delay result since" and
       as high until the clock after the engine next starts. The readings
       differ at the training that starts the engine.
     - low
     - Every port table now gives the definition of section 4.7.11, which
       the RTL follows.
     - text
   * - 83
     - The dt_ctl section gave the delay that a firing adds to a move as
       the reload hold alone. At ``P = 64`` a firing one clock before the
       decision delays it by three superframes, and the longest FRAME_LOCK
       with a firing is 7 superframes and 17 clocks.
     - low
     - Section 4.12.3 gives the reload hold plus one superframe. The reset
       TIMEOUT7 still covers it at ``P`` = 16 and 64.
     - text
   * - 84
     - The search check of the training whose stamp enters LOCKED lands
       before the miss count starts, so a miss there never reaches
       MISS_LIMIT, and with the counter saturating at 255 a limit of 255
       can then never be reached.
     - low
     - The miss count runs in LOCKED and in FRAME_LOCK while
       ``fsync_lock`` is high.
     - ``test_ctl_unit.py::test_stamp_training_miss_counts``
   * - 85
     - A slip in the middle of the training does not always fail the
       check. The noise-free sum is 0.685 of the amplitude sum against the
       0.707 threshold, and at 10 dB 6.8% of slipped trainings pass.
     - low
     - Section 4.8.6 says that such a training usually fails, with 7.2% at
       10 dB and 3.0% at 13 dB passing.
     - ``test_model_lag.py::test_slip_in_training_usually_fails``

14 Review of the RDE step
=========================

The reset value of EQ_DD_CFG.RDE_MU was changed from 7 to 6 in the
specification (Design Specification, section 4.7.2, and Interface
Specification, section 4.11) before the RTL. A fresh reviewer then read the
requirements and the changed sections only, without the repository, the
model code or the per-seed output of the study. It recomputed the reset
word, the operating points of Es/N0 12.71 and 13.51 dB, the loop delay of
1,472 symbols at ``P = 64``, the damping of a delayed first-order loop at
each step and the tracking lag at 500 krad/s, and found them sound. It did
not check ``P = 16``, DP-QPSK, the dwell of about 3,600 clocks or the lock
range of dt_cpr. Its findings are listed in the following table. The
specification was changed for rows 87 to 92 after the review, and the
changes were not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 86
     - The new value rests on the floating-point model alone, which has no
       carrier offset, phase noise, CD, timing loop or sequencer, so the
       claim that a DP-16QAM receiver needs only CTRL written is not shown
       for it.
     - medium
     - None in the specification. The requirements' DP-16QAM channel was
       run at ``P = 64`` with CTRL alone on the build of the new value
       (three seeds) and with the value written on the build of the old
       one (five seeds, Verification Plan, section 10.4). Three seeds
       locked within 0.44 dB and two failed outside RDE. No seed at high
       SNR was run.
     - ``test_top_release.py::test_requirement_channel_reset_config``
   * - 87
     - The amplitude was not given at 12.71 dB, where penalties were
       quoted, nor between 12.71 and 13.51 dB, and the margin above the
       lower end of dt_cpr's lock range (0.88) is 0.05 at 13.51 dB.
     - medium
     - The table gives the lowest amplitude at 12.71 dB (0.90 to 0.92 at
       a step of 6) and states the lock rule. The two Es/N0 bracket the
       operating point. No point between them was run.
     - ``make rde-track``
   * - 88
     - The table applied no single lock rule. A step of 4 had penalties
       although its amplitude is below 0.88, and the model's penalties do
       not depend on dt_cpr locking.
     - low
     - The rule is stated (every window within 0.88 to 1.05 of the grid),
       the penalties are given only for settings that meet it, and the
       text says that they assume lock.
     - text
   * - 89
     - Only the lowest amplitude was given, while a ringing loop can also
       overshoot the upper end of the lock range (1.05).
     - low
     - The study reports the highest amplitude as well, and the table
       gives it. At 22 and 25 dB a step of 6 reaches 1.06 to 1.09 of the
       grid, above the lock range that was measured at 12.7 dB. No RTL
       run at that SNR was made, and the README lists it as a known issue.
     - ``make rde-track``
   * - 90
     - The text did not say whether the measured window covers CARRIER,
       which it does only if RDE always runs to T8.
     - low
     - RDE is a dwell state that leaves only at T8 (section 4.12.3), and
       the text says where FRAME_SRCH to CARRIER fall in the model's
       blocks.
     - text
   * - 91
     - The outcome of an RDE_MU write in the middle of an average, and of
       clearing CTRL.MOD16 during RDE, was not given, and "used only with
       CTRL.MOD16 set" holds only if that write leaves RDE.
     - low
     - Section 4.11 now says that the RDE fields are used only in RDE
       mode, which a DP-QPSK attempt never enters. The step of an average
       is sampled by its first block (Design Specification, section
       4.7.5) and a new value is used from the next loop update (section
       4.11). No directed test was added, because this change does not
       alter that behaviour.
     - none
   * - 92
     - The figure of 0.06 dB for a DD step of 5 named no channel or
       window.
     - low
     - The text names the rotating channel at 13.51 dB and both windows.
     - text

15 Review of the timestamp after a tap replacement
==================================================

The valid bit of the equalizer delay (``eqa_delay_valid``), the withheld
trainings of dt_fsync and the TS_VALID bit of the marker beat were
reviewed before their RTL by one fresh reviewer. The reviewer read the
requirements and the changed sections only (sections 4.7.8 to 4.7.11,
4.8.6 to 4.8.8, 4.11.3, 4.11.6, 4.11.7 and 4.12.3 of the Design
Specification and section 2.4 of the Interface Specification), without
the RTL, the model or the tests. It checked the clock rules of the valid
bit with a script of its own over random replacements, the claim that no
superframe average holds a delay from before a replacement, the
precedence of the marker's ``fresh`` bit and the FRAME_LOCK bound over the
firing clock, and found them sound. It did not read section 4.8.5. Its
findings are listed in the following table. Rows 93 and 94 were fixed in
the specification before the RTL, and the fixes were not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 93
     - The Interface Specification said that the LLRs of a SOF beat with
       TS_VALID low are valid. With LOL_CFG.SING_EN clear, a firing can
       reload the Y row one symbol off, and its LLRs are wrong until a
       training check clears the frame lock, while TS_VALID stays low.
     - medium
     - TS_VALID covers the timestamp only, and the Interface
       Specification, section 2.4, says that software which needs every
       superframe correct must set SING_EN.
     - text
   * - 94
     - The longest FRAME_LOCK with one firing was given as 7 superframes
       and 17 clocks, which holds only with the product's frame. The
       reload hold is 16,384 symbols at every frame size, so at ``P = 4``
       with the 256-symbol frame the bound is 69 superframes.
     - low
     - Section 4.12.3 gives ``5N + 16384 / P + 17`` clocks. The reset
       TIMEOUT7 covers it at ``P`` = 4, 16 and 64.
     - text
   * - 95
     - A firing in FRAME_LOCK after the quadrant has been sent that
       reloads the Y row one symbol off waits for T7. Its trainings are
       withheld, the lag clears ``fsync_lock``, and no later training is
       marked, so no move is made. Before the change the attempt entered
       LOCKED on a stamp of the replaced taps and lost lock with CAUSE
       FRAME at the next check.
     - low
     - Not made. Marking a training again after a lag in lock, or a
       sequencer exit from FRAME_LOCK when ``fsync_lock`` falls, changes
       the lag check and the sequencer, which were not part of this
       change. Section 4.12.3 states that the attempt fails at T7 and
       starts again from FLUSH.
     - none

16 Review of the lag check at the search
========================================

The lag check at the search check of dt_fsync, which moves a lagged row and
holds FRAME_SRCH until both polarizations are on time, was reviewed before
its RTL by one fresh reviewer. The reviewer read the requirements and the
changed sections 4.8.1 to 4.8.9 and 4.12.3 of the Design Specification
only, without sections 4.7.9 and 4.7.11, the model, the tests or the RTL,
and it recomputed the thresholds, margins, timing, move count and
sequencer bound. Its findings are listed in the following table. Rows 96,
98, 100, 101 and 102 were fixed in the specification and the model after the
review, and the fixes were not reviewed again. Row 96 had also been found
in the model before the review reported it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 96
     - The search check works on dt_mimo's outputs before the exchange, so
       the row of a lagged output is the output itself. The rule of the
       check at dt_cpr's output (``o xor swap``) would move the on-time row
       under a swap and leave the pair two symbols apart.
     - high
     - Section 4.8.5 gives ``fsync_move_row`` as the lagged output itself.
     - ``test_model_lag.py::test_search_check_moves_the_lagged_row`` (both
       swaps)
   * - 97
     - A frame with one output a symbol off passes the joint threshold on
       only part of its trainings, so it is found late or lost.
     - medium
     - Not changed. Section 4.8.9 gives the measured share (64% to 80% of
       trainings at 10 and 13 dB). A hit on the best lag of each output
       would remove the loss and has not been designed.
     - ``test_model_lag.py::test_search_rates_with_and_without_a_lag``
   * - 98
     - The margin table stopped at 0.06 turn per symbol, short of the
       2.5 GHz offset range (0.0977 turn per symbol).
     - medium
     - The figures were measured again up to 0.0977 turn per symbol. The
       margins are 0.14 and 0.24 over the whole range.
     - ``test_model_lag.py::test_search_lag_margins``
   * - 99
     - With the 16-symbol training the right lag and a lag one off
       overlap, so an aligned pair can be judged lagged and a row moved.
     - low
     - The search check gives no lag verdict with a training shorter than
       64 symbols (section 4.8.5), so it moves no row there. Section 4.8.9
       gives the 2 of 300 aligned pairs at 10 dB, DP-QPSK, that the lag
       rule alone judges lagged.
     - ``test_model_lag.py::test_search_rates_with_and_without_a_lag``,
       ``test_short_training_search_check_moves_nothing``
   * - 100
     - The window of start lane -1 seemed to lie outside the history of
       ``D + 1`` words.
     - low
     - Section 4.8.4 states that the history holds the sector of every
       symbol taken against the symbol before it, so the window starts
       with lane 0 of the candidate word.
     - text
   * - 101
     - Figures did not follow from their formulas: 9 instead of 8 for the
       product's check order, ``DT_LAT_CPR`` of 21 at ``P = 4`` without
       its pilot gap, a random score of about 80 instead of 96 at
       ``TRAIN_LEN = 16``, and a search check "10 to 15 clocks" after the
       training word that does not hold at ``P = 4`` with the 64-symbol
       training.
     - low
     - Section 4.8.6 gives a table of both sides per build, section 4.8.4
       gives 96, and section 4.12.3 gives ``D + 4 + log2(P)``.
     - text
   * - 102
     - Section 4.12.3 said that the check of FRAME_LOCK finds a lag only
       when it appeared after the search check, which misses a lag that
       the search check could not move.
     - low
     - Section 4.12.3 names both cases.
     - text

17 Review of the singularity test at a shift
============================================

The singularity test of dt_eqa at shifts of -2, 0 and +2 taps was reviewed
before its RTL by one fresh reviewer, who read the requirements and sections
4.7.8 and 4.7.11 of the Design Specification only. It rebuilt the
detector's integer arithmetic and ran minimum mean square error taps through
15 taps at T/2 with a raised-cosine pulse. It found the widths, the reload
formula, the pipeline timing and the margin of healthy pairs sound (largest
squared correlation 0.274 at shift 0 and 0.234 at ±2 over 40 SOPs at PDL
up to 12 dB and DGD up to 30 ps). It did not check the CMA and DD dynamics
after a firing, the timing at the slow corner or pairs two symbols apart.
Its findings are listed in the following table. Rows 103, 105, 106 and 107
were fixed in the specification, the model and the RTL after the review,
and the fixes were not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 103
     - The reload reversed the X row about tap ``7 + s / 2``, which is the
       X row only when the pair is centred on tap 7. A pair at shift +2
       with its centroid at 7.75, inside the recentering band, leaves the
       new Y output 0.72 symbol from the X output, and a pair 2.75 samples
       off after a row move leaves 1.7 symbols.
     - medium
     - The Y row is reversed about the X row's own energy centroid,
       rounded to half a tap and found by 28 comparisons without division
       (Design Specification, section 4.7.8).
     - ``python3 -m dtmodel.eqfloat --study singular`` and
       ``test_eq_unit.py::test_singularity_one_symbol_apart``
   * - 104
     - A flag taken on the taps from before a ``ctl_eq_init`` could fire
       after it and reload the Y row of the new spike.
     - medium
     - None needed. A ``ctl_eq_init`` loads the spike into ``eqa_taps`` at
       the same edge as the internal taps and clears the flag pipeline
       (section 4.7.10), so the first flag after it is taken on the spike.
       The reviewer did not have section 4.7.10.
     - ``test_eq_unit.py::test_singularity``
   * - 105
     - A firing and a recentering move in the same clock were not
       specified, and a flag taken before a move gives an ``r`` that no
       longer describes the moved X row.
     - medium
     - The detector does not fire in the clock of a move (section 4.7.9),
       and a move now clears the flag pipeline as ``ctl_eq_init`` does, so
       ``r`` is always taken on the taps that the reload reads.
     - ``test_model_units.py::test_singularity_blocked_after_move``
   * - 106
     - The arithmetic shift floors, so any small negative part of ``C_s``
       reads as -1, and a row with ``ex`` or ``ey`` of 0 then fires at a
       true squared correlation of 0.0003.
     - low
     - A hit also needs ``ex`` and ``ey`` of at least 16, a row energy of
       1/16 of the centre spike, so the floor error stays below 1% of the
       threshold.
     - ``test_model_units.py::test_singularity_rule_and_reinit``
   * - 107
     - The zero-loaded taps of the reload were said to lie about three
       symbols from the X row. For a pair at shift +2 they lie 3.5 to 4
       symbols away.
     - low
     - Section 4.7.8 gives at least 3.5 symbols for a centroid within one
       sample of tap 7.
     - text

18 Review of the movable-lag gate
=================================

The gate of section 16 held FRAME_SRCH until both outputs matched their
training on time. On the product it never left FRAME_SRCH when one output
matched no training at any lag, where the design without the gate had
locked, so it was changed to hold FRAME_SRCH only while a lag that a row
move corrects is seen (``fsync_lagged``), and dt_foe now discards the
estimate of a training with such a lag. One fresh reviewer read the
requirements, the changed sections 4.8.4 to 4.8.9, 4.9.4 and 4.12.3 of the
Design Specification and the unchanged sections 4.7.8 to 4.7.11, without the
model, the tests or the RTL. It found the loading of ``fsync_lagged``
against the exit of FRAME_SRCH, the estimate timing at every build, the
quadrant marking, the move count and the sequencer bound sound, and it
reported the findings in the following table. Rows 109, 111 and 112 were
fixed in the specification before the RTL was written, and the fixes were
not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 108
     - An output that matches its training at no lag loads 0, so the gate
       opens and dt_foe takes the estimate. This covers both outputs on
       one polarization, outputs two symbols apart, a lagged output just
       under its threshold and a training that straddles a firing. A pair
       that the singularity test does not separate then fails at T7
       instead of T5.
     - high
     - Not changed. Holding FRAME_SRCH on such a pair is the gate that was
       withdrawn, and an output on no training of its own sequence adds
       terms of no fixed angle to the estimate, where a lagged output adds
       a biased one. Pairs two symbols apart and lagged outputs under the
       threshold are limitations of section 4.8.9, and pairs on one
       polarization are left to the singularity test at a shift (section
       4.7.8).
     - ``test_top_release.py::test_acquisition_from_reset_with_lag``
       (sweep), ``test_model_lag.py::test_outputs_on_one_polarization_are_never_lagged``
   * - 109
     - The check that clears ``found`` forced ``fsync_lagged`` to 0, so
       the estimate of a lagged training on the third miss in a row was
       loaded as the coarse word.
     - medium
     - Section 4.8.5 loads ``fsync_lagged`` at that check too and clears
       it only by reset and ``ctl_fsync_en`` low.
     - ``test_model_lag.py::test_check_that_clears_found_loads_lagged_and_moves_nothing``
   * - 110
     - At the 256-symbol test frame the reload hold of 16,384 symbols
       spans 64 superframes, so about 65 lagged trainings are discarded,
       not three.
     - medium
     - Section 4.8.5 gives ``ceil(16384 / FRAME_LEN) + 1`` trainings. The
       timeouts are not changed, because the product frame needs three.
     - text
   * - 111
     - ``ctl_quad_en`` high forced ``fsync_lagged`` to 0, so in FRAME_LOCK
       and LOCKED lagged trainings were judged for ``foe_lock``.
     - low
     - ``fsync_lagged`` is loaded at every search check whatever
       ``ctl_quad_en`` holds. Only the row moves of the search check stop
       when it rises.
     - ``test_model_lag.py::test_lagged_is_loaded_while_the_quadrant_enable_is_high``
   * - 112
     - The timing table of section 4.8.8 gave the clock of
       ``fsync_lagged`` but not of ``fsync_found``, and the order of the
       check and the estimate was shown only for words on every clock.
     - low
     - Both are in one row, and sections 4.8.8 and 4.9.4 count the clocks
       from the training's last word.
     - text

19 Review of the singularity test at every shift
==================================================

The singularity test was widened from shifts of -2, 0 and +2 taps to every
even shift from -14 to +14 taps, taken one shift per clock over a 16-clock
cycle, because CMA can leave both outputs on one polarization two or more
symbols apart. One fresh reviewer read the requirements and the changed
sections 4.7.8 to 4.7.10 and 4.8.9 of the Design Specification, without the
model, the tests or the RTL, and worked cases on a least-squares model of
its own. It found the multiplier and flip-flop counts, the widths, the
cycle and flag timing, the use of one copy for every shift of a cycle, the
clearing at a move or ``ctl_eq_init`` and the hold-off argument sound, and
it reported the findings in the following table. Rows 114 and 115 were
fixed in the specification before the RTL was written, and the fixes were
not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 113
     - After a firing on a pair ``d`` symbols apart the pair needs ``d - 1``
       recentering moves, at least 258 clocks apart, before the delay
       engine reads it within one symbol of the centre tap. The reload
       hold of ``16384 / P`` clocks covers one move at ``P = 64``, so the
       first delay after a firing on a pair four symbols apart is two
       symbols off.
     - medium
     - Not changed. Ending the hold on the settle count and the centroid
       changes the hold and the delay engine of section 4.7.11, which no
       test of this change exercised. Section 4.7.8 states the limit for
       ``P`` = 64, 32 and 16, and it is listed as a known issue.
     - none
   * - 114
     - The reload puts the new Y row within half a tap of the X row, not
       a quarter, and with ``ex`` near the energy floor the floored sums
       put ``r`` one or two off.
     - low
     - Section 4.7.8 states half a tap and the error near the floor. The
       sums for ``r`` keep their 12 dropped bits.
     - text
   * - 115
     - A pair six or seven symbols apart overlaps in three taps or one and
       does not fire, so the test does not cover every distance within
       the span.
     - low
     - Section 4.7.8 gives the detected range and the pair table has rows
       for five to seven symbols.
     - ``make sing-float``
   * - 116
     - Stage 3 held two squares and an add, over one multiply per stage.
     - low
     - Each sum of squares is one partial-product array with one
       carry-propagate add. No synthesis run has timed the new stages.
     - none
   * - 117
     - The energies of a copy are recomputed in every clock of its cycle,
       with 120 multipliers where eight would do over the cycle.
     - low
     - Not changed, to keep one pipeline for every shift.
     - none

20 Review of the DD decision-error test
=======================================

The decision-error test at the end of DD, in which dt_cpr averages the
decision-error power of each polarization over 2,048 symbols and a DP-16QAM
attempt goes on to FRAME_LOCK only when both powers are within a limit of
``L^2``, was reviewed before its RTL by one fresh reviewer. The reviewer read
the requirements and the changed sections 3.5, 4.10.2, 4.10.6, 4.10.12 and
4.12.3 of the Design Specification and the STATUS register of the Interface
Specification, as they stood with the limit of 163/256, without the model,
the tests or the RTL. It worked cases on a Gaussian model of its own, with
16QAM on the nominal grid, ideal phase, an equalizer gain on signal and
noise, and outputs that carry part of the other polarization. It found the
BER point and the limit constant as derived, the means of clean outputs, the refusal
of outputs with a fifth or more of the other polarization, the widths and
the saturation at 65535, the clearing between attempts, reset, a mode change
against the test, the DP-QPSK bypass, the invariance of the error under
quadrant slips and the sequencer bound sound, and it reported the findings
in the following table. Rows 118 and 121 were fixed in the specification
and the model before the RTL was written, and the fixes were not reviewed
again. Rows 119 and 120 are stated as limits in section 4.12.3.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 118
     - The limit of 163/256 of ``L^2``, the decision-error power 2 dB below
       the Es/N0 of BER 2e-2, passed outputs with two to three times the
       required BER. An output with a tenth of the other polarization at
       13.51 dB (mean 0.66 ``L^2``) had about one window in a hundred at or
       below the limit, and an output mixed just enough to reach the limit
       at 13.51 dB has a BER of 4.8e-2 to 6.2e-2. Each such attempt reaches
       LOCKED.
     - high
     - The limit is 141/256 of ``L^2``, the power 1 dB below the BER point
       (section 4.12.3). In the model every window of a clean output stays
       below it down to 12.0 dB, and every window of an output with a
       tenth of the other polarization at 13.51 dB lies above it. An output
       mixed just enough to reach the new limit at 13.51 dB still passes,
       with a BER of 3.2e-2 to 4.0e-2 in the reviewer's model, so the test
       refuses gross mixing and does not hold the BER to 2e-2. The test
       still takes one window, and the suggested second window was not
       added.
     - ``test_model_theory.py::test_dd_error_limit_constant``,
       ``test_model_carrier.py::test_error_power_refuses_mixed_output``,
       ``test_ctl_unit.py::test_dd_exit_test``
   * - 119
     - The windows run free, so the tested window can lie wholly before
       DD. At ``P = 4`` it can end three clocks before DD and hold only
       words of the carrier states filtered with RDE taps, and with T11 of
       0 the test reads a window of CARRIER at every ``P``.
     - low
     - Not changed. The windows are not restarted at DD entry. Section
       4.12.3 states that the tested window lies wholly in DD only when T11
       is at least ``4096 / P + 40`` clocks, which the reset value of 512
       meets for ``P >= 16``, and that the test judges words of the carrier
       states as well with a shorter dwell and at ``P = 8`` and ``P = 4``
       with the reset value.
     - none
   * - 120
     - A write of EQ_DD_CFG.DD_LEVEL late in DD judges a window taken on
       the old grid against the new level. A clean lock on ``L = 35`` then
       fails after a write of 28, and an output with a tenth of the other
       polarization on 35 passes after a write of 45.
     - low
     - Not changed. Section 4.12.3 states that a change of
       ``ctl_eq_dd_level`` does not restart the windows, so a write that
       reaches the level in the last ``2048 / P + 3`` clocks of DD judges
       the old grid against the new level, and that DD_LEVEL should be
       written before CTRL.RUN.
     - none
   * - 121
     - The section stated that every window of a clean output at 12.71 dB
       lies below 0.45 ``L^2``. In the reviewer's model a fifth of the
       windows at 0.95 of the grid and nearly all at the full grid lie
       above it, so a test that asserts the figure would fail.
     - low
     - Section 4.12.3 gives the mean and the window range that the model
       measures for each case (0.436 ``L^2`` and 0.416 to 0.453 ``L^2`` at
       12.71 dB), and the model test asserts the outcome of the exit test
       for every window instead of a figure.
     - ``test_model_carrier.py::test_error_power_refuses_mixed_output``

21 Review of the row delay test
===============================

The row delay test of dt_eqa's singularity detector, which compares the
energy centroids of the two rows on taps smoothed by (1, 2, 1) / 4 and
reloads the Y row when they lie too far apart, was reviewed before its RTL
by one fresh reviewer. The reviewer read the requirements and the changed
section 4.7.8 of the Design Specification with the changed sentences of
sections 4.8.5 and 4.8.9, and sections 4.7.7 and 4.7.9 for reference, as
they stood with a threshold of 3 taps. It worked cases on a NumPy model of
its own, with filter rows built as the exact inverse of channels with DGD,
PDL and residual CD, shaped by a root-raised-cosine pulse of roll-off 0.05
to 0.3 and rounded to the bus format, and with the spike residue of a
noise-free input. It found the widths, the truncation of the sums, the
running moment sum, the pipeline schedule, the hold-off, the energy floor,
the register and multiplier counts and the healthy pairs from 0 to 55 ps of
DGD sound, and it reported the findings in the following table. Rows 122 to
125 were answered in the specification before the RTL was written, and the
answers were not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 122
     - DGD along the axes adds to a lag or opposes it. Two polarizations
       two symbols apart with 15 ps of DGD opposing read 3.22 taps on a
       noisy input and 2.78 to 2.93 taps on a noise-free one, against the
       threshold of 3 taps, so a noise-free pair is missed. The reviewer
       proposed a lag check of two symbols in dt_fsync.
     - high
     - The threshold is 2.5 taps. A two-symbol lag is found while the DGD
       that opposes it stays below about 29 ps, and a healthy pair in
       steady state fires only beyond about 49 ps along the axes. A
       one-symbol lag with more than about 10 ps of DGD adding to it can
       now fire, which aligns the pair as dt_fsync's row move would. The
       lag check of dt_fsync was not widened, and a two-symbol lag behind
       more than 29 ps of opposing DGD is left to neither check (section
       4.8.9).
     - ``test_eq_unit.py::test_delay_two_polarizations_apart``,
       ``test_delay_one_symbol_pair``, ``test_delay_healthy_dgd_pair``,
       ``test_model_units.py::test_row_delay_threshold_and_floor``,
       ``test_top_pair_delay.py``, ``make sing-float``
   * - 123
     - The parallel test on the raw copy misses a one-signal pair on a
       noise-free input, because the spike residue adds to both row
       energies and to no correlation. With 15 ps DGD the best scores were
       0.28 to 0.59 against 3/4 at distances of 0 to 3 symbols, and the
       delay test reads 0 and about 1.9 taps at 0 and 1 symbol. The
       reviewer proposed to run both tests on a smoothed copy.
     - medium
     - Not changed. Section 4.7.8 states that such a pair within one
       symbol is found only after the DD leak has removed the residue, and
       that the delay test finds it from two symbols on. An input with
       noise outside the signal band does not keep the residue.
     - none
   * - 124
     - The reloaded Y row takes the X row's centroid, while a healthy Y
       row lies about the DGD along the axes from it. At 15 ps the new Y
       output starts 0.13 to 0.63 symbol off the X output, not at its
       symbol as the section stated.
     - medium
     - The claim was removed. Section 4.7.8 states that under DGD the
       reloaded Y output starts up to about half a symbol off and can
       settle a symbol off, which is left to the lag check of dt_fsync. The
       proposed row move of ``2L`` taps in place of the reload was not
       taken, because it would leave a one-signal pair collapsed while the
       parallel test is held below its threshold by the residue.
     - none
   * - 125
     - Under PDL the weaker row lies further from tap 7. With 6 dB PDL a
       pair two symbols apart whose X row is the weaker lies about 3.2
       samples out after the reload and needs two recentering moves, the
       second at ``k + 279`` or later, while the engine can start at the
       first training after ``k + 256``, so the first delay can be two
       symbols off.
     - medium
     - Section 4.7.8 lists these cases with the earlier ones. The reload
       hold is not extended.
     - none
