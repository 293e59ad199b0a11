=================================
Dittany-DSP Verification Plan
=================================

1 Design
========

The receiver is verified at three levels. Unit testbenches drive the two
hardest blocks alone (``dt_cdc`` with ``dt_cdg``, and ``dt_mimo`` with
``dt_eqa``) and compare them with the bit-accurate model. The top-level
testbench runs ``dt_rx`` in Verilator from the channel emulator through the
ADC model to the FEC sink, and the model replays the recorded ADC words and
must match every stage. Bound checkers hold each unit's invariants as
concurrent SVA, and SymbiYosys proves at ``P = 4`` the properties that
simulation reaches least easily.

``dt_dmap`` also runs alone in Icarus Verilog at ``P = 4``
(``test_dmap_unit.py``, in ``make test``), built with ``-g2005``, so that
the RTL is simulated once by the event rules of IEEE 1364-2005 as well as
by Verilator, which evaluates every ``@*`` block as combinational logic
whatever its event list. The harness starts from unknown values and
drives six superframes of known symbols per case (DP-QPSK, DP-16QAM, and
DP-QPSK with ``tready`` low on random clocks and an abort beat). The test
compares every beat with the model and the drop counter with the beats
offered while ``tready`` is low, checks the sign
of each payload LLR whose received part lies 16 LSB or more inside its
decision region against the sent bit, and fails on any Icarus warning, an
unknown output or fewer beats than four superframes give. Its run gives
no coverage data.

Three sign-off measurements sit on top of the tests. Line and branch coverage
shows what the top-level and unit tests exercise, the cover points show that the
events of the plan occur, and planted faults (mutants) show whether the tests
notice a wrong line.

2 Make targets
==============

The targets that run verification are listed in the following table.
``make ci`` runs ``test``, ``lint``, ``elab`` and ``formal``, and ``.ci/run``
runs ``make ci`` alone, because the CI limit must also hold on a machine with
two cores. ``make regress`` runs every test and the mutant rows of CI, and
is run before each landing beside ``.ci/run``.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - target
     - runs
     - fails when
   * - ``lint``
     - Verilator ``-Wall`` and slang on the builds at ``P`` = 64, 16, 8 and 4
     - any warning or error
   * - ``test``
     - the model, unit and ``P = 4`` tests, the emulator tests, and the
       ``P = 16`` top-level tests listed in ``TEST_CI_P16`` of the Makefile,
       one or two per feature
     - any test fails, or a listed test does not exist
   * - ``test-full``
     - every test in ``dv/tests`` except the release sweep
     - any test fails
   * - ``regress``
     - ``test-full`` and ``mutants-ci`` side by side
     - either fails
   * - ``elab``
     - Yosys elaboration at ``P`` = 16 and 4
     - a latch, a combinational loop, or an undriven or multiply driven net
   * - ``formal``
     - every proof in ``formal/`` with SymbiYosys, into ``build/formal``
     - any result other than PASS, including an undecided proof or one that
       does not elaborate
   * - ``formal-planted``
     - every saturation proof on a copy with a planted wrap (section 5.2)
     - a plant that the proof does not fail in its base case, or a plant
       whose text is not found
   * - ``coverage``
     - the ``P = 4`` top-level tests, the unit tests and a list of
       ``P = 16`` top-level tests on coverage builds, then the coverage
       report (section 4)
     - a unit or total below 90%, a missed cover point, a failed, skipped or
       erroring test, an expected failure that does not end on its own
       check or is not listed in section 12, a listed test with no outcome,
       or missing or unparsed coverage data
   * - ``mutants``
     - every row of the mutant table, each on a copy (section 6)
     - a survivor that is neither waived nor proved equivalent, a time-out,
       an error, or a row that could not run
   * - ``mutants-ci``
     - as ``mutants``, with two build jobs per row, beside the other CI
       targets (section 6.5)
     - as ``mutants``
   * - ``synth``
     - Yosys synthesis, then OpenROAD buffering and timing of each listed
       module at the slow corner (section 9)
     - a failed run, an incomplete report, or negative setup or hold slack
   * - ``pnr``
     - the stock OpenROAD flow on every unit and its parts (``PNR_MODULES``),
       their post-route figures and the reset check of each netlist in
       Icarus, then ``gate`` (section 11)
     - a module past the size limit, a failed flow step, a missing report
       or figure, negative setup or hold slack at either corner, a router
       DRC or antenna violation, an unrouted net, a control output unknown
       as reset is released, or a failed ``gate``
   * - ``gate``
     - the receiver at ``P = 4`` synthesized to gates and one top-level
       test on that netlist (section 11.4)
     - a failed synthesis run, a failed build or a failed test
   * - ``sweep``
     - the release sweep at ``P = 64``
     - any test fails
   * - ``acq``
     - the acquisition time on the eight named seeds at ``P = 64``
       (section 8)
     - any seed over 24,000 clocks or not locked
   * - ``penalty``
     - the float receiver on the two DP-QPSK penalty cases and the
       DP-16QAM case, then the three penalty split tests at ``P = 16``
       (sections 7.2 and 7.4)
     - a float case that cannot run, or a split test that fails
   * - ``tr-float``
     - the floating-point clock-tone estimators, the coherence test and the
       loop twin of dt_tr (section 8.5)
     - a case that cannot run
   * - ``tr-split``
     - ``test_rms_phase_error_requirement_channel``, then the split of its
       RMS phase error (section 8.5)
     - a missing record or report of the run; the test's own outcome is
       printed and does not stop the split
   * - ``ts-split``
     - ``test_dgd_pdl_aligned_p16`` and its six more seeds, then the split
       of every stamp into its terms (section 7.5)
     - a missing record of a run, or a run that the model cannot replay;
       the tests' own outcomes are printed and do not stop the split

3 Cover points
==============

The cover points of this plan are events that the requirements or the
design review call out. ``make coverage`` reads them from the records of
every passing top-level run (``events.rec``, ``axis.rec`` and ``cfg.rec``).
They are listed in the following table with the result of the run of
section 4.3.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - cover point
     - event
     - result
   * - ``bank_swap``
     - CD bank swap requested and acknowledged
     - hit (20 runs)
   * - ``scan_found``
     - CD scan ends with a result
     - hit (``test_sequencer_timeouts``, ``test_cd_scan_p4``)
   * - ``scan_failed``
     - CD scan reports a flat metric
     - hit (``test_cd_scan_flat_p4``)
   * - ``coarse_offset``
     - coarse frequency estimate done
     - hit (16 runs)
   * - ``timestamp``
     - training timestamp reported
     - hit (16 runs)
   * - ``initial_quadrant``
     - initial quadrant handed to dt_cpr
     - hit (16 runs)
   * - ``recenter``
     - tap recentering requested and acknowledged
     - hit (6 runs)
   * - ``pilot_error``
     - pilot decision error reported
     - hit (16 runs)
   * - ``marker_beat``
     - beat with the start-of-superframe marker
     - hit (14 runs)
   * - ``last_beat``
     - beat with tlast
     - hit (14 runs)
   * - ``abort_beat``
     - closing beat with the abort bit
     - hit (7 runs)
   * - ``dropped_beat``
     - beat offered with tready low
     - hit (``test_tready_low_single_and_bursts``)
   * - ``dp_reset``
     - datapath soft reset asserted
     - hit (3 runs)
   * - ``mod16``
     - 16QAM mode selected
     - hit (``test_rde_entry_power_p4_qam16``, ``test_rde_entry_power_p4_qpsk``)

4 Line and branch coverage
==========================

4.1 Method
----------

Coverage is measured on Verilator builds with ``--coverage-line``, which
places a counter on every procedural statement block and on each arm of an
``if``, a ``case`` and a conditional operator. Continuous assignments carry
no counter, except for the arms of a conditional operator, and toggle
coverage is not built. ``dv/coverage/line_coverage.py`` is loaded as a pytest
plugin. It adds the flag to every Verilator build of the session, the
top-level testbench of ``dv/tb/tbrun.py`` and the unit harnesses alike,
compiles the C++ at ``-O0``, keeps the builds under ``build/coverage``, and
gives every simulation its own coverage file. Every wall-clock limit that
a test sets on a build or a run is raised four times, because the counters
and ``-O0`` slow both down, and the cycle watchdogs are left as they are.

The ``P = 16`` coverage build compiles in 13.5 minutes at ``-O0``. The
earlier attempts at ``-O2`` and ``-O1`` did not finish in 80 minutes, so
every coverage build is compiled without optimization. Each build uses two
compile jobs.

``make coverage`` runs the following tests in one pytest session on
``COVERAGE_JOBS`` workers (3 by default), outside the release sweep. The
tests are spread as in ``make test``, with the tests of one unit harness
file on one worker, because they share its build folders. The testbench
builds are locked, so a worker that needs a build that another is making
waits for it.

* every test of the five ``P = 4`` top-level files (``test_top_small``,
  ``test_top_small_frame``, ``test_top_small_monitor``,
  ``test_top_reset_values`` and ``test_top_small_fe``), on the short
  superframe of 256 symbols;
* every test of the six unit test files (``test_cdc_unit``,
  ``test_cpr_unit``, ``test_ctl_dgd_unit``, ``test_ctl_unit``,
  ``test_eq_unit`` and ``test_tr_unit``) at the sizes those files run
  outside the sweep, which are ``P`` = 4, 8 and 16 for dt_cdc, 8 and 64
  for dt_cdg, 8, 16 and 64 for dt_cpr, 4 and 8 for dt_mimo and dt_eqa, and
  4 for dt_ctl and dt_tr, and the scans of ``test_cde_unit`` at ``P = 4``
  (whose data is not merged, section 12.1);
* the ``P = 16`` top-level tests of ``COVERAGE_P16`` in the Makefile, listed
  with the results in section 4.3.

Only runs of tests that pass are merged, with ``verilator_coverage
--write``, into ``build/coverage/merged.dat``, and the figures are read from
that file. A point counts as hit when any instance of it in any build is
hit, so a module instantiated at several sizes is counted once. The line
figure counts Verilator's line points (statement blocks and case arms), and
the branch figure counts the arms of every ``if``, conditional operator and
``case``. Points exist only for code that a build elaborates, so code of a
generate branch that no build elaborates at the sizes run is not counted.
The report prints each unit and the total against the target of 90%, the
cover points of section 3, and the uncovered points in
``build/coverage/missed.txt``. Annotated sources are written to
``build/coverage/annotated``.

The target fails when the line or branch figure of any unit or of the
total is below 90%, when a cover point is missed, when a test fails, errors
or is skipped, when a test of the list gives no outcome, and when coverage
data is missing or cannot be parsed. Coverage does not run in CI, because
its run time of about two hours on three workers (section 4.3) does not fit
the CI budget.

An expected failure is a test marked ``xfail`` for a known issue of
section 12. It counts as such only when it fails on an assertion, with no
build error and no wall-clock time-out of a build or a run in the test. It
then does not fail the target, as in ``make test``, and the report names
it. Its coverage data is left out, because a failing run's checks did not
all hold, so the points it reaches are not shown to behave correctly. The
target fails when an expected failure ends on a build error, a time-out or
an exception other than an assertion, because then the test did not reach
the check whose failure is listed. It also fails when the test's name is
not found in section 12. An expected failure that passes is counted as
passed and its data is kept, and a strict one that passes fails the
target, as in ``make test``.

4.2 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one file or line
range per row with its reason. They fall into four groups, given in the
following table. No line is excluded only because no test reaches it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - excluded
     - reason
   * - the six generated table modules ``dt_cde_ramp_rom``,
       ``dt_cpr_phasor``, ``dt_fe_taps``, ``dt_foe_sincos_rom``,
       ``dt_tr_atan_rom`` and ``dt_tr_weight_rom``, and the generated
       bias table ``dt_cde_bias.vh``, which dt_cde calls at run time with
       the refine peak as its address
     - An entry is reached only when a test drives its address, and it
       holds a constant rather than logic.
   * - the generated function tables ``dt_cdc_twiddle.vh`` and
       ``dt_cpr_test.vh``
     - They are called only to set localparams, so they are evaluated at
       elaboration and never run in simulation.
   * - the constant functions ``bitrev`` (dt_cdc), ``depth_of``
       (dt_cde_tree), ``atan_step`` (dt_cdg_cordic), ``diff_table``
       (dt_foe_coarse), ``train_table`` (dt_fsync_quad), ``cpr_pilot_seq``
       (``dt_cpr.vh``) and the three training functions of ``dt_fsync.vh``
     - As above. Verilator places counters in their bodies, which never
       count.
   * - the overflow arms of the ``dt_cdg`` coefficient rounding and of the
       ``dt_cde`` CD value
     - A saturation proof shows that the value never reaches the clamp
       (section 5.1), so the arm cannot be taken.

4.3 Results
-----------

``make coverage`` has not passed on this design, and no complete run of it
has figures on the present tests. A run of the whole target on three
workers was started at 17:21 UTC on commit ``aaeec3d``, whose RTL is that
of ``6d8a792``, with the dt_tr unit tests, the dt_ctl unit tests, the
dt_cde scans, the raised limits and the rule for expected failures of
section 4.1. The shared machine had no free memory for most of that time,
and by 18:28 UTC its ``P = 16`` coverage build had not started. The run was
then interrupted, because it could not end before the ``P = 64`` product
build came back onto the machine, and its report step ran on the data of
the tests that had finished. It took 1 hour 7 minutes 35 seconds in all.

Of the tests that finished, 70 passed, 3 were expected failures that ended
on their own checks (``test_qpsk_timing_loop_p4``,
``test_eq_unit.py::test_delay_arrival_after_training`` and
``test_tr_unit.py::test_loop_disable_with_centre_moved``, all listed in
section 12) and 1 failed. The failure is
``test_cpr_unit.py::test_estimate_and_decision_error[64]``, whose ``P = 64``
coverage build was ended after 52 minutes by a SIGTERM to its compiler,
well inside its raised limit of 2 hours. Where the signal came from is not
known, and the kernel log shows no memory kill of that build. The ``P =
16`` tests, four of the five ``P = 4`` files and most of ``test_cpr_unit``
did not run, so the report failed on them as tests without an outcome and
on five missed cover points.

The report of that run gives the following figures per unit. They are
partial for every unit that the tests left out reach, and they are not the
target's result.

.. list-table::
   :header-rows: 1
   :widths: 12 18 12 18 12 14

   * - unit
     - lines hit
     - lines
     - branches hit
     - branches
     - excluded
   * - dt_cdc
     - 18 / 18
     - 100.0%
     - 32 / 34
     - 94.1%
     - 262
   * - dt_cde
     - 31 / 31
     - 100.0%
     - 76 / 79
     - 96.2%
     - 2829
   * - dt_cdg
     - 22 / 22
     - 100.0%
     - 14 / 14
     - 100.0%
     - 17
   * - ``rtl/common``
     - 3 / 3
     - 100.0%
     - 10 / 10
     - 100.0%
     - 0
   * - dt_cpr
     - 150 / 154
     - 97.4%
     - 130 / 142
     - 91.5%
     - 69
   * - dt_ctl
     - 164 / 174
     - 94.3%
     - 242 / 266
     - 91.0%
     - 0
   * - dt_dmap
     - 94 / 99
     - 94.9%
     - 115 / 121
     - 95.0%
     - 0
   * - dt_eqa
     - 231 / 233
     - 99.1%
     - 284 / 286
     - 99.3%
     - 0
   * - dt_fe
     - 43 / 55
     - 78.2%
     - 46 / 50
     - 92.0%
     - 66
   * - dt_foe
     - 45 / 45
     - 100.0%
     - 71 / 72
     - 98.6%
     - 260
   * - dt_fsync
     - 45 / 48
     - 93.8%
     - 113 / 123
     - 91.9%
     - 20
   * - dt_mimo
     - 21 / 22
     - 95.5%
     - 6 / 6
     - 100.0%
     - 0
   * - dt_tr
     - 61 / 61
     - 100.0%
     - 119 / 123
     - 96.7%
     - 532
   * - total
     - 928 / 965
     - 96.2%
     - 1258 / 1326
     - 94.9%
     - 4055

dt_tr is at 119 of 123 branches (96.7%) with every line hit, reached by
``test_tr_unit`` and ``test_top_small`` alone, so the ``P = 16`` tests can
only add to it. dt_fe is at 78.2% of lines there because
``test_top_small_fe`` did not run. In the partial session below, which
ran it, dt_fe has 55 of 55 lines and 49 of 50 branches.

Two pytest sessions of the coverage plugin ran before it, and their data
was merged by ``python3 dv/coverage/line_coverage.py report`` (the report
step of ``make coverage``). The first ran the five ``P = 4`` files on two
workers in 35 minutes 31 seconds, with 14 passed and
``test_qpsk_timing_loop_p4`` an expected failure. The second ran
``test_tr_unit.py``, whose four tests passed (the loop-disable test was
added later). Together they give dt_tr 61 of 61 lines and 119 of 123
branches, as above, and dt_fe 55 of 55 lines (100.0%) and 49 of 50 branches
(98.0%). The four dt_tr points left are saturations (section 4.4).

The 14 tests that failed in the earlier run are given in the following
table with their result on the plain build and under coverage in the runs
above. Only ``test_estimate_and_decision_error[64]`` fails under coverage
and passes on the plain build, and both of its failures under coverage
were of its build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - test
     - plain build
     - under coverage now
   * - ``test_qpsk_random_state_p4``, ``test_qpsk_coarse_offset_p4``,
       ``test_training_misses_drop_frame_p4``,
       ``test_timing_loop_enable_word_p4``,
       ``test_reset_values_after_each_reset_p4``
     - pass (the CI run of commit ``8d53825``)
     - pass, after the dt_tr changes that turned the coherence test off at
       ``P = 4`` and held ``synth_freq`` at 0 in reset
   * - ``test_qpsk_timing_loop_p4``
     - expected failure (the CI run of commit ``8d53825``)
     - expected failure, listed in section 12.1
   * - ``test_pilot_errors`` at ``P`` = 8, 16 and 64
     - pass (the CI run of commit ``8d53825``), after the test was
       corrected
     - not reached
   * - ``test_estimate_and_decision_error[64]``
     - pass (19 s, run here)
     - fail, its build ended by a SIGTERM (above). It failed earlier on its
       30 minute build limit.
   * - ``test_training_miss_loses_lock``,
       ``test_loop_at_rail_recovers[minus100]``,
       ``test_recentering_toward_dgd``
     - fail at the same checks (run here), expected failures
     - not reached
   * - ``test_weak_blocks_hold_phase``
     - expected failure (the CI run of commit ``8d53825``)
     - not reached

The rest of this section gives the last complete run. Its figures come
from one session of ``make coverage`` on three workers, on the design at
commit ``b690f19``. The tests and the Makefile were those of commit
``1eb0859``. The pytest session ran every listed test in 1 hour 56
minutes, and the target's report step then gave the figures below and
failed. The shared machine had no free memory for most of the run, and
every simulation ran several times slower than on an idle machine.

Because the session was not expected to reach its last tests in time,
``test_recentering_toward_dgd`` and ``test_weak_blocks_hold_phase`` were
also run in a second pytest session of the coverage plugin, beside the
first and into the same data folder. Both failed there, and both failed
again later in the first session.

Of the 104 tests of the list, 90 passed and 14 failed, and the data of
the failed ones is left out. The failures are listed in the following
table, each with its known issue in section 12.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - test
     - cause
   * - ``test_qpsk_random_state_p4``, ``test_qpsk_timing_loop_p4``,
       ``test_qpsk_coarse_offset_p4``, ``test_training_misses_drop_frame_p4``
     - timing lock lost soon after frame lock at ``P = 4``
   * - ``test_timing_loop_enable_word_p4``,
       ``test_reset_values_after_each_reset_p4``
     - ``synth_freq`` is SYNTH_BASE during the datapath reset
   * - ``test_pilot_errors`` at ``P`` = 8, 16 and 64 (``test_cpr_unit``)
     - the test took the known symbol of a training lane on the pilot grid
       from the pilot sequence. The test is corrected on this branch and
       passes on the outputs that the run recorded, but it was not run
       again under coverage.
   * - ``test_estimate_and_decision_error[64]`` (``test_cpr_unit``)
     - its ``P = 64`` coverage build did not finish within the 30 minute
       limit of the test
   * - ``test_training_miss_loses_lock``
     - no loss of lock before the cycle watchdog at clock 17,732
   * - ``test_weak_blocks_hold_phase``
     - 76 strong blocks in the dark, the first at clock 10,172
   * - ``test_loop_at_rail_recovers[minus100]``
     - phase held at 191/1024 symbol at the rail against 56 predicted,
       356 after the step against 8 at most, and lock lost
   * - ``test_recentering_toward_dgd``
     - its one recentering came before the DGD blend. It has been marked
       as an expected failure since the run.

The report gives the following figures per unit. A unit holds its modules
and its include files, and the excluded column counts the points of
section 4.2.

.. list-table::
   :header-rows: 1
   :widths: 12 18 12 18 12 14

   * - unit
     - lines hit
     - lines
     - branches hit
     - branches
     - excluded
   * - dt_cdc
     - 18 / 18
     - 100.0%
     - 32 / 34
     - 94.1%
     - 262
   * - dt_cde
     - 31 / 31
     - 100.0%
     - 77 / 79
     - 97.5%
     - 2829
   * - dt_cdg
     - 22 / 22
     - 100.0%
     - 14 / 14
     - 100.0%
     - 17
   * - ``rtl/common``
     - 3 / 3
     - 100.0%
     - 10 / 10
     - 100.0%
     - 0
   * - dt_cpr
     - 150 / 154
     - 97.4%
     - 134 / 142
     - 94.4%
     - 69
   * - dt_ctl
     - 166 / 174
     - 95.4%
     - 250 / 266
     - 94.0%
     - 0
   * - dt_dmap
     - 96 / 99
     - 97.0%
     - 116 / 121
     - 95.9%
     - 0
   * - dt_eqa
     - 232 / 233
     - 99.6%
     - 285 / 286
     - 99.7%
     - 0
   * - dt_fe
     - 54 / 55
     - 98.2%
     - 49 / 50
     - 98.0%
     - 66
   * - dt_foe
     - 45 / 45
     - 100.0%
     - 70 / 72
     - 97.2%
     - 260
   * - dt_fsync
     - 46 / 48
     - 95.8%
     - 119 / 123
     - 96.7%
     - 20
   * - dt_mimo
     - 22 / 22
     - 100.0%
     - 6 / 6
     - 100.0%
     - 0
   * - dt_tr
     - 59 / 61
     - 96.7%
     - 106 / 121
     - 87.6%
     - 532
   * - total
     - 944 / 965
     - 97.8%
     - 1268 / 1324
     - 95.8%
     - 4055

The line total is 97.8% and the branch total 95.8%. Every unit meets the
target of 90% on lines, and every unit but dt_tr on branches. dt_tr has
106 of 121 branches (87.6%), against 109 needed. Every cover point of
section 3 is hit. ``recenter`` is hit by six passing ``P = 16`` runs,
among them ``test_sequencer_timeouts`` and
``test_tready_low_single_and_bursts``, in which the loop settles half a
symbol from the taps and dt_eqa recenters once after lock, as the dt_tr
section of the Design Specification allows. ``dropped_beat`` is hit by
``test_tready_low_single_and_bursts`` alone. The report fails on the
branches of dt_tr and on the 14 failed tests. The generated bias table ``dt_cde_bias.vh`` adds
2,545 excluded points to dt_cde (section 4.2).

4.4 Uncovered code
------------------

The interrupted run of section 4.3 leaves 98 points uncovered, listed in
``build/coverage/missed.txt``, but it ran too few tests for that list to
stand for the target. This section therefore reads the points that the
earlier complete run missed. A case arm is one point here, although it
counts in both figures.

The points of dt_tr that the earlier run missed are now reached by the
unit tests of ``test_tr_unit.py``. They drive dt_tr alone at ``P = 4``
with band-edge blocks that carry a chosen phase, or none for a dark block,
and compare every output in every clock with the model. The tests and the
code they reach are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - test
     - code reached
   * - ``test_weak_blocks_hold_integrator``
     - A loop update with a weak block (integrator and centre kept,
       proportional part 0), a lock window of 16 or more weak blocks
       holding the integrator through the next window, a window of 48
       weak blocks dropping the lock, and a clock without a block while the
       loop is enabled.
   * - ``test_integrator_rails_and_word_clamp``
     - The integrator at its lower and upper rails, and the clamps of the
       proportional part, the loop word and ``synth_freq``.
   * - ``test_centre_follows_target_and_holds_request``
     - A request held until the centre is within 768 of the new target, the
       centre stepping toward the target up and then down, and the
       interpolator select of two whole samples early.
   * - ``test_residual_beyond_interpolator_range``
     - The upper and lower clamps of the residual phase, and a clamp
       clearing ``tr_lock`` in clocks with and without a phase update.

Every saturation or overflow arm that the earlier run left uncovered is
classed in the following table. An arm is hit by a test, proved unreachable
by a saturation proof of section 5, or left uncovered with its reason.
Where the reason is a bound, the bound was found by reading the RTL and is
not proved.

.. list-table::
   :header-rows: 1
   :widths: 10 30 8 52

   * - unit
     - arm
     - points
     - class and reason
   * - dt_cdc
     - Band-edge bin saturation, both parts (``dt_cdc.v``)
     - 2
     - Left. Reached only by a raw bin beyond 16 bits. Whether an 8-bit input after the gain of dt_fe can reach it was not analysed. ``dt_cdc_sat`` shows that it clamps rather than wraps.
   * - dt_cdg
     - Coefficient rounding overflow
     - 1
     - Proved unreachable by ``dt_cdg_sat`` and excluded (section 4.2).
   * - dt_cde
     - CD value overflow
     - 1
     - Proved unreachable by ``dt_cde_sat`` and excluded (section 4.2).
   * - dt_cde
     - Scan length clamped to the block store
     - 1
     - Left. ``test_cde_scans_against_model[blocks_above_store]`` asks for 7 and 15 blocks against a store of 6 and passes, but its data is not merged (section 12.1).
   * - dt_cpr
     - Decision error overflow (``dt_cpr.v``)
     - 1
     - Left, unreachable. A symbol part of at most 512 less the nearest level, below 256 (or three times it for an outer 16QAM level), stays within ±511.
   * - dt_cpr
     - Pilot error overflow (``dt_cpr_perr.v``)
     - 1
     - Left. Reached only when both parts of a pilot symbol lie within one step of -512, which no test applies.
   * - dt_cpr
     - Slip count saturation (``dt_cpr_confirm.v``)
     - 1
     - Left. Needs 65,535 slip corrections.
   * - dt_cpr
     - Negation of a part at -512 in the quarter turn (``dt_cpr_confirm.v``)
     - 1
     - Left. Needs a symbol part at -512 at a turned pilot, which no test applies.
   * - dt_ctl
     - CD monitor at the most negative applied CD
     - 2
     - Left. Needs an applied CD of -32,768 ps/nm with a conjugated input, outside the CD range of the design.
   * - dt_ctl
     - Frequency monitor clamps
     - 2
     - Left. Needs an offset beyond the range of the monitor word in kHz. Whether the NCO word can reach it was not analysed.
   * - dt_ctl
     - SNR below 0 dB
     - 1
     - Left. Needs a noise estimate above the signal, or a 16QAM SNR below the mode's offset, which no passing run makes.
   * - dt_ctl
     - SNR above 65,535
     - 1
     - Left, unreachable. The 13-bit log difference scaled by 771/256 is at most 24,672.
   * - dt_ctl
     - Slip register saturation
     - 1
     - Left. Needs 65,535 slips between two reads.
   * - dt_ctl
     - Saturation of the miss run and the slip run of the sequencer
     - 3
     - Left. Needs 256 missed trainings or slips in one lock window with the limit set to 0.
   * - dt_dmap
     - Pilot bit-error count saturation
     - 4
     - Left, unreachable. The counts restart every superframe, which holds at most 4 bits of each of 8,192 symbols per polarization, 32,768 in all.
   * - dt_dmap
     - 16QAM start level clamp
     - 1
     - Left. Needs a running pilot level above 1,023 after rounding, far above the grid of dt_eqa. Not analysed further.
   * - dt_dmap
     - Amplitude of a negative pilot mean
     - 1
     - Left. Needs pilots whose mean falls below zero, as with a carrier half a turn off, which no passing run makes.
   * - dt_dmap
     - Variance clamps, below the floor and above 16 bits
     - 2
     - Left. Needs pilots almost free of noise or far noisier than the operating range. Not analysed further.
   * - dt_fsync
     - Negation of a part at -512 for a conjugated input
     - 2
     - Left. Needs an IQ-swapped input with a symbol part at -512, which no test applies.
   * - dt_tr
     - Upper clamp of the residual phase
     - 1
     - Hit by ``test_residual_beyond_interpolator_range``.
   * - dt_tr
     - Integrator at its rails
     - 2
     - Hit by ``test_integrator_rails_and_word_clamp``.
   * - dt_tr
     - Loop word saturation
     - 1
     - Hit by ``test_integrator_rails_and_word_clamp``.
   * - dt_tr
     - Saturation of ``u`` (``dt_tr.v``)
     - 1
     - Left. ``s`` stays within half a symbol and one step of ``256 c``, so ``u`` reaches its range only with the centre at 32,247 or more, after over two million loop updates.
   * - dt_tr
     - Saturation of the predicted error ``ep`` (``dt_tr_loop.v``)
     - 3
     - Left. While the loop runs ``s - 256 c`` stays within half a symbol and one step, and the pending sum within 2^21 at ``P = 64``. Only a loop disable with the centre above about 24,000 can reach the range, after over 1.5 million loop updates.

The other uncovered points were read on the run before the earlier one
(67 points) and are grouped in the following table, with whether a test at
the sizes run could reach them. None depends on a size or mode that was
not run, so none is excluded. The saturation arms named in its rows are
classed in the table above, and the dt_fe points have since been hit by
``test_top_small_fe``.

.. list-table::
   :header-rows: 1
   :widths: 14 8 44 34

   * - unit
     - points
     - code
     - reachable at the sizes run
   * - cde
     - 1
     - A clock without a dt_cdc edge block during a scan round.
     - Yes, with an ADC gap during the scan, which no test makes.
   * - ctl
     - 7
     - DGD monitor over range, CD monitor at the most negative value,
       frequency monitor clamps, the SNR clamp and the saturation of the
       slip count register.
     - Only with channel figures beyond the monitor ranges or over 65,535
       slips.
   * - ctl
     - 1
     - SNR conversion in 16QAM mode.
     - Yes, in a locked 16QAM run. No run under coverage locked in 16QAM.
   * - ctl
     - 2
     - Release of the datapath hold during the drain, and the retry counter
       at its maximum.
     - Yes, by a register sequence, and by 255 failed attempts.
   * - ctl
     - 7
     - Sequencer: the carrier state timing out, the timer held at expiry,
       the saturation of the miss and slip runs and the slip window end.
     - The carrier timeout yes (the ``P = 64`` acquisition run shows one).
       The run saturation needs 256 misses or slips in one window, and the
       window end a locked run longer than the window that the tests set.
       The held timer was not analysed.
   * - ctl
     - 4
     - Snapshot of the dt_mimo source, and a snapshot armed for loss of
       lock.
     - Yes, by register settings that no test uses.
   * - eqa
     - 3
     - Tap rounding at the most negative hint and on overflow, and the
       block average of six.
     - The rounding arms only with taps at their limits. The average of
       six by an EQ setting that no test selects.
   * - fe
     - 9
     - Skew shift of three whole samples, and the rail clamps of the DC,
       gain, IQ phase and cross-term loops.
     - Yes, with a skew of three samples or impairments that drive a loop
       to its rail, which no test applies.
   * - foe
     - 1
     - Coarse word update with the PLL disabled.
     - Yes, by a register setting that no test uses.
   * - fsync
     - 4
     - A scan clock without a search result, negation of the most negative
       symbol, and the frequency term of a conjugated input.
     - The first with an ADC gap during the scan, the last with an
       IQ-swapped input, neither of which a test run under coverage
       applies. The negation only at the input limit.

Taken together, the remaining points are reachable at ``P = 4`` or 16 by
stimulus or settings that no test run applies, or lie on the saturation
arms classed above.


5 Formal proofs
===============

Each proof runs the designer's property wrapper at ``P = 4`` with a short
superframe (256 symbols, 16 training symbols, a pilot every 8 symbols). A
proof by PDR or by k-induction holds for every depth. The induction length is
given for the k-induction proofs, and the search depth for the cover run. The
proofs are listed in the following table with their results. The nine
proofs of the first group passed in one run of ``make formal``, which took
7 minutes 35 seconds for all nine. The saturation proofs added below were
run one at a time with ``sby`` on the design at commit ``f62383a``, and the
table gives
the time of each.

.. list-table::
   :header-rows: 1
   :widths: 20 40 16 12 12

   * - proof
     - property
     - mode and engine
     - depth
     - result
   * - ``dt_cdc_bank``
     - Every block is filtered with coefficients of one bank. The active
       coefficients, the bank select and the swap acknowledge equal a
       reference kept from the swap rule alone.
     - prove, abc pdr
     - unbounded
     - PASS
   * - ``dt_cpr_unwrap``
     - The parallel prefix unwrap equals a sequential unwrap, lane by lane,
       in quadrant and in carried phase.
     - prove, smtbmc
     - induction 8
     - PASS
   * - ``dt_ctl_seq_bound``
     - An acquisition attempt never outlasts the sum of its state timeouts
       plus 11 clocks, and it ends in LOCKED, FAIL, or a restart with its
       cause. LLRs are enabled only in LOCKED. COARSE is entered only from
       FRAME_SRCH with ``fsync_found`` high and ``fsync_lagged`` low.
     - prove, smtbmc
     - induction 8
     - PASS
   * - ``dt_dmap_marker``
     - The start-of-superframe marker leaves a constant number of clocks
       after word 0 enters, plus one for a late start lane, for every start
       lane and first word.
     - prove, smtbmc
     - induction 40
     - PASS
   * - ``dt_dmap_marker_cover``
     - A marker of a superframe that started after reset is reached, so the
       marker proof is not vacuous.
     - cover, smtbmc
     - bounded 40
     - PASS (reached at step 16)
   * - ``dt_cdc_rot_sat``
     - Every twiddle rotation of the FFT and the IFFT gives the product
       rounded at its stage's shift and clamped to 16 bits, computed at full
       width by a reference in the proof, for any input word.
     - prove, smtbmc
     - induction 3
     - PASS
   * - ``dt_cdc_sat``
     - Every saturating narrowing of ``dt_cdc`` (bank multiply, band-edge
       bins, output samples and the rotations inside both transforms) equals
       the clamp of its full-width value, in every state.
     - prove, smtbmc
     - induction 2
     - PASS
   * - ``dt_fe_sat``
     - The corrected samples, the output samples, and the DC, gain,
       correlation and cross-term registers of ``dt_fe`` are the clamps of
       their full-width values whenever they load.
     - prove, smtbmc
     - induction 3
     - PASS
   * - ``dt_mimo_sat``
     - Every filter output of ``dt_mimo`` is its sum rounded and clamped to
       the symbol width, from the second clock after reset. The products
       are cut to free values of their width, which only adds behaviour, so
       the proof also holds for the real products.
     - prove, smtbmc
     - induction 4
     - PASS
   * - ``dt_cdg_sat``
     - The four rounded coefficient parts of ``dt_cdg`` are the clamps of
       their 13-bit values, and from the 20th clock on those values lie
       inside the 12-bit range, so the clamp is never taken.
     - prove, smtbmc
     - induction 22
     - PASS, 1 min 21 s
   * - ``dt_foe_sat``
     - Every rotator output of ``dt_foe`` is its product sum rounded at
       2^9 and clamped to 10 bits, recomputed in the proof from the
       registered symbol and phasor. The frequency integral is the clamp of
       its sum to [-2^20, 2^20 - 1] when it loads, and stays in that range
       from reset.
     - prove, smtbmc
     - induction 3
     - PASS, 3 min 53 s
   * - ``dt_dmap_llr_sat``
     - Both LLRs of every symbol part of ``dt_dmap`` are their terms
       rounded half up at 2^14, clamped to [-15, 15] and kept at +-1 when
       they round to zero, in QPSK and 16QAM.
     - prove, smtbmc
     - induction 6
     - PASS, 2 min 30 s
   * - ``dt_cpr_sat``
     - The rotation of ``dt_cpr`` rounded at 2^9 and clamped, the decision
       errors clamped to 10 bits, the pilot errors of ``dt_cpr_perr`` halved
       and clamped, and every output symbol of ``dt_cpr_confirm`` a quarter
       turn of its input with a clamped negation. The blind phase search is
       a black box.
     - prove, smtbmc
     - induction 4
     - PASS, 7 min 26 s
   * - ``dt_cde_sat``
     - The band-edge sums of ``dt_cde`` are the clamps of their rounded
       sums, and the rounded candidate sums, which have no clamp, and the
       CD value in ps/nm stay inside their ranges. The products are cut to
       free values, except the CD conversion.
     - prove, smtbmc
     - induction 7
     - PASS, 58 s
   * - ``dt_eqa_sat``
     - The CMA and RDE errors and both turns of the DD error of
       ``dt_eqa`` are the clamps of their rounded sums. The gradient, the
       singularity check, the centre tracker and the delay engine are black
       boxes, and the products are cut to free values.
     - prove, smtbmc
     - induction 4
     - PASS, 3 min 39 s
   * - ``dt_eqa_upd_sat``
     - The tap updates of the first four taps of the X-to-X filter in
       ``dt_eqa_upd`` (eight parts) are the clamps of their sums of step, tap
       and DD leak, their bus taps the clamps of their rounded taps, and the
       error power the clamp of its scaled product. The inputs are free.
     - prove, smtbmc
     - induction 3
     - PASS, 1 min 32 s
   * - ``dt_tr_sat``
     - The loop word, the synthesizer word, the negated phase error, the
       proportional term, the integrator at its rail, the phase in 1/1024
       symbol and all 18 interpolator outputs of ``dt_tr`` are the clamps
       of their full values, and a taken target move stays inside 16 bits.
       The tone, determinant and CORDIC modules are black boxes.
     - prove, smtbmc
     - induction 4
     - PASS, 32 s

5.1 Saturation proofs
---------------------

The requirements ask that saturating arithmetic never wraps. Every unit
that narrows a value with saturation has a proof of it at ``P = 4``:
``dt_fe``, ``dt_cdc``, ``dt_cdg``, ``dt_cde``, ``dt_tr``, ``dt_mimo``,
``dt_eqa``, ``dt_foe``, ``dt_cpr`` and ``dt_dmap``. Each property compares
the narrowed value with a reference that rounds, shifts and clamps the full
value at least two bits wider than either end, so a wrap anywhere between
the full value and the output makes them differ. Most proofs bind the
generic property ``formal/dt_sat_prop.sv`` to the full-width net of the
design. Where the full value exists only inside a function (the rotator of
``dt_foe`` and the roundings and errors of ``dt_cpr``), the reference
recomputes it from the function's inputs. The update sums of
``dt_eqa_upd`` are taken from the design, whose width holds the step, the
tap and the leak together.

A stage without a reset starts from a free value in the proof, so its check
begins in the clock after its first load. Black boxes and cut products turn
their outputs into free values at every clock, which only adds behaviour,
so a pass also holds for the real blocks. The bind files of ``dt_cde``,
``dt_eqa`` and ``dt_tr`` name the ``P = 4`` instances one by one, and none
of the proofs covers the widths at ``P`` = 16 or 64.

Three ranges are proved as well as the clamps. The rounded coefficient
parts of ``dt_cdg`` stay within 12 bits, because the CORDIC starts at 9949
on one axis and its gain of 1.647 brings it to about 16,384, which rounds to
about 1,024. The CD value of ``dt_cde`` stays within 16 bits, because the
scan index has 11 bits and the conversion multiplies it by ``5P/16``. The
rounded candidate sums of ``dt_cde`` stay within 24 bits. The clamp arms of
the first two are therefore unreachable, which section 4.2 uses.

The clamp of the ``dt_cpr`` decision error cannot be reached either,
because a symbol part lies in [-512, 511] and the nearest level in [0, 765],
and the error is at most the larger of the part and the level below it. That
follows from the widths and is not proved separately. Three narrowings have
no proof. The round accumulators of ``dt_cde`` do not saturate and rely on
the number of blocks in a round, which only the simulation assertion
``a_acc_no_wrap`` checks. The tap updates of ``dt_eqa_upd`` beyond its
first eight parts are the same generate body, but the proof time grows
quickly with the parts named (30 parts took 14 minutes 46 seconds, and all
120 did not finish in 20 minutes), so the proof names eight. The
out-of-band leak of ``dt_eqa_upd`` is narrowed to the tap width without a
clamp, because its rounded value is stated to fit, and no proof checks
that.

5.2 Planted wraps
-----------------

Each saturation proof was shown to fail on a copy of the sources with a
planted wrap. The planted wraps are deliberate test bugs. They are kept in
``formal/planted.tsv``, and ``formal/planted.sh`` applies each to a copy
under ``build/planted`` and runs the proof there, never on the design.
``make formal-planted`` runs every row. A plant counts as caught only when
the proof fails in its base case, with a trace from reset. An induction
failure alone is not counted. The plants are
listed in the following table with the assertion that failed and the time of
the run, all on the design at commit ``f62383a``.

.. list-table::
   :header-rows: 1
   :widths: 7 16 45 25 7

   * - plant
     - proof
     - change in the copy
     - assertion that failed
     - time
   * - W01
     - ``dt_cdg_sat``
     - CORDIC start magnitude 9949 doubled
     - ``a_coef_in_range``
     - 178 s
   * - W02
     - ``dt_cdg_sat``
     - coefficient clamp removed
     - ``a_clamp``
     - 10 s
   * - W03
     - ``dt_foe_sat``
     - positive clamp of the rotator removed
     - ``a_rotate_sat``
     - 19 s
   * - W04
     - ``dt_foe_sat``
     - clamp of the frequency integral removed
     - ``a_int_sat``
     - 23 s
   * - W05
     - ``dt_dmap_llr_sat``
     - positive LLR clamp removed
     - ``a_llr_sat``
     - 35 s
   * - W06
     - ``dt_cpr_sat``
     - clamp of the rotation rounding removed
     - ``a_round_sat``
     - 65 s
   * - W07
     - ``dt_cpr_sat``
     - clamp of the negation in the quadrant turn removed
     - ``a_turn_sat``
     - 29 s
   * - W08
     - ``dt_cpr_sat``
     - clamp of the halved pilot error removed
     - ``a_pilot_sat``
     - 19 s
   * - W09
     - ``dt_cde_sat``
     - clamp of the real band-edge sum removed
     - ``a_sat_q`` (tone)
     - 25 s
   * - W10
     - ``dt_cde_sat``
     - CD conversion factor ``5P`` raised to ``500P``
     - ``a_in_range`` (CD value)
     - 24 s
   * - W11
     - ``dt_tr_sat``
     - clamp of the loop word removed
     - ``a_loop_word_sat``
     - 38 s
   * - W12
     - ``dt_tr_sat``
     - integrator rail removed
     - ``a_int_rail``
     - 32 s
   * - W13
     - ``dt_tr_sat``
     - clamp of the interpolator outputs removed
     - ``a_sat_q`` (interpolator)
     - 43 s
   * - W14
     - ``dt_tr_sat``
     - clamp of the phase removed
     - ``a_sat_q`` (phase)
     - 55 s
   * - W15
     - ``dt_eqa_upd_sat``
     - clamp of the tap update removed
     - ``a_sat`` (tap update)
     - 27 s
   * - W16
     - ``dt_eqa_upd_sat``
     - clamp of the bus rounding removed
     - ``a_sat`` (bus tap)
     - 68 s
   * - W17
     - ``dt_eqa_sat``
     - clamp of the CMA and RDE error removed
     - ``a_sat_q`` (CMA)
     - 117 s
   * - W18
     - ``dt_eqa_sat``
     - clamp of both DD error turns removed
     - ``a_sat``, ``a_sat_q`` (DD)
     - 63 s
   * - W19
     - ``dt_eqa_upd_sat``
     - clamp of the error power removed
     - ``a_power_sat``
     - 81 s
   * - W20
     - ``dt_tr_sat``
     - range test of a target move removed
     - ``a_in_range`` (target)
     - 48 s

W01 and W10 enlarge a value rather than remove a clamp, so that the range
assertions of ``dt_cdg`` and ``dt_cde`` fail. The candidate rounding of
``dt_cde`` has no clamp to remove and no plant.

5.3 Concurrent assertions
-------------------------

The requirements ask for each proved property to exist also as concurrent
SVA that runs in Verilator. The following table gives the bound checker that
holds each one and the Verilator run in which it is active.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - proof
     - concurrent SVA
     - Verilator run
   * - ``dt_cdc_bank``
     - ``dt_cdc_chk``: ``a_one_bank``, ``a_sel``, ``a_ack``
     - the ``dt_cdc`` unit testbench and every top-level test in ``make test``
   * - ``dt_cpr_unwrap``
     - ``dt_cpr_unwrap_chk``: ``a_unwrap_equal``, ``a_carry_equal``
     - every top-level test in ``make test``
   * - ``dt_ctl_seq_bound``
     - ``dt_ctl_chk``: ``a_acq_bound``, ``a_llr_only_locked``,
       ``a_coarse_after_search``
     - every top-level test in ``make test``
   * - ``dt_dmap_marker``
     - ``dt_dmap_chk``: ``a_marker_latency``
     - every top-level test in ``make test``
   * - ``dt_cdc_rot_sat`` and ``dt_cdc_sat``
     - ``dt_cdc_sat_chk``: ``a_clamp``, bound four times in ``dt_cdc`` and
       ``dt_cdc_rot``
     - the ``dt_cdc`` unit testbench and every top-level test in ``make test``
   * - ``dt_fe_sat``
     - ``dt_fe_chk``: ``a_v_sat``, ``a_o_sat``, ``a_dc_sat``, ``a_gain_sat``,
       ``a_rho_sat``, ``a_cross_sat``
     - every top-level test in ``make test``
   * - ``dt_mimo_sat``
     - ``dt_mimo_chk``: ``a_sat_no_wrap``
     - every top-level test in ``make test``

   * - ``dt_cdg_sat``
     - ``dt_cdg_chk``: ``u_coef_sat_chk.a_clamp``, ``dt_cdg_sat_chk``:
       ``a_coef_in_range``
     - every top-level test in ``make test``
   * - ``dt_foe_sat``
     - ``dt_foe_chk``: ``a_rotate``, ``a_fine_no_wrap``,
       ``dt_foe_sat_chk``: ``a_int_sat``
     - every top-level test in ``make test``
   * - ``dt_dmap_llr_sat``
     - ``dt_dmap_sat_chk``: ``a_llr_sat``
     - every top-level test in ``make test``
   * - ``dt_cpr_sat``
     - ``dt_cpr_sat_chk``: ``a_round_sat``, ``a_dec_err_sat``,
       ``dt_cpr_perr_sat_chk``: ``a_pilot_sat``, ``dt_cpr_turn_sat_chk``:
       ``a_turn_sat``
     - every top-level test in ``make test``
   * - ``dt_cde_sat``
     - ``dt_cde_chk``: ``a_tone_sat_re``, ``a_tone_sat_im``,
       ``dt_cde_sat_chk``: ``a_round_fits``, ``a_cd_in_range``
     - every top-level test in ``make test``
   * - ``dt_eqa_sat`` and ``dt_eqa_upd_sat``
     - ``dt_eqa_chk``: ``a_update_no_wrap``, ``a_bus_no_wrap`` (every part
       of all four filters), ``dt_eqa_sat_chk``: ``a_cma_err_sat``,
       ``dt_eqa_dd_sat_chk``: ``a_phase_sat``, ``a_nco_sat``,
       ``dt_eqa_power_sat_chk``: ``a_power_sat``
     - every top-level test in ``make test``
   * - ``dt_tr_sat``
     - ``dt_tr_chk``: ``a_loop_word_sat``, ``a_synth_sat``,
       ``a_error_negated``, ``a_integrator_update``, ``a_phase_sat``,
       ``a_farrow_sat_x``, ``a_farrow_sat_y``, ``dt_tr_sat_chk``:
       ``a_prop_sat``, ``a_target_fits``
     - every top-level test in ``make test``

The top-level testbench binds every unit checker of ``dv/checkers``, so the
properties run in every top-level test at ``P`` = 4 and 16. The new checkers
were linted at ``P`` = 4 and 16 on the design at commit ``f62383a`` and ran
in three ``P = 4`` tests on it:
``test_loop_rails_and_whole_sample_skews_p4`` and
``test_rde_entry_power_p4[qam16]`` passed, and ``test_qpsk_cd_fixed_p4``
failed with no assertion firing, because no superframe marker arrived
within its 6,185 clocks. They have not run at ``P = 16``.

``make formal`` runs in the per-landing CI beside the other targets. With
the eight saturation proofs it runs 17 proofs, and the times above add
about 21 minutes to the 7 minutes 35 seconds of the first nine, measured
one proof at a time at a load average of about 27. ``make formal`` with all
17 proofs then passed in one run of 15 minutes 43 seconds on the design at
commit ``f62383a``, at a load average of about 22.

6 Mutants
=========

6.1 Drawing
-----------

The mutants are deliberate test bugs. They are kept in
``dv/mutants/table.tsv`` as the file, the line number, the old text, the
new text and the test that must catch the fault. Every mutant is applied to
a copy of the design in ``build/mutants``, never to the design itself.

``dv/mutants/draw.sh COUNT SEED`` draws the rows. Its candidates are the
lines of the committed unit sources (``rtl/units``) that hold one of the
operators below, without comments, declarations, loop headers and the
generated constant tables. A line counts as control logic when it lies in
``dt_ctl`` or names control state (valid, state, enable, lock, request,
acknowledge, count, tag, select, busy, done, flag, open, abort, last or
start). Half of the rows are drawn from the control lines and half from the
rest. Each pool is shuffled with ``shuf`` from a random stream seeded by
``SEED``, and the first lines that take an operator are kept. The operators
are tried in the following order, and the first one found on the line is
applied to its first occurrence.

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - old
     - new
   * - ``==``
     - ``!=``
   * - ``!=``
     - ``==``
   * - ``&&``
     - ``||``
   * - ``||``
     - ``&&``
   * - ``+``
     - ``-``
   * - ``-``
     - ``+``
   * - ``>=``
     - ``>``
   * - ``>``
     - ``>=``
   * - ``<``
     - ``>=``
   * - ``&``
     - ``|``
   * - ``|``
     - ``&``
   * - ``1'b1``
     - ``1'b0``
   * - ``1'b0``
     - ``1'b1``
   * - ``~`` (removed)
     -
   * - ``!`` (removed)
     -

The first draw was ``draw.sh 30 dittany`` at commit ``d56c5ef``, and the
table was committed before any run. A later draw appends rows with a new
seed, numbers them past every row ever drawn and skips lines whose text is
already in the table. ``draw.sh COUNT SEED CONTROL`` takes the number of
control rows when the table is to be brought back to half control. A row
leaves the table only when it does not build or its line is gone, and a
comment line in the table gives the reason.

The lines of M05, M19 and M23 (``dt_tr`` and ``dt_tr_loop``), M28
(``dt_cpr_vv``) and M29 (``dt_dmap``) were gone at commit ``bb40b3d``, so
these rows left the table. The second draw, ``draw.sh 5 dittany-2 1`` at
commit ``cb1e9d7``, added one control row and four data rows (M31 to M35)
and was committed before any run. The table holds 30 live rows, 15 of them
in control logic.

The line of M16 moved unchanged from ``dt_cpr.v`` to ``dt_cpr_perr.v`` when
``dt_cpr`` was split at commit ``06d8d80``, so the row keeps its old and new
text and names the line's new file and number, and a comment line in the
table gives the line it was drawn at.

In the same way the line of M22 moved unchanged from ``dt_dmap_noise.v`` to
``dt_dmap_scale.v`` when the noise estimate was split from the pilot sums,
and the function of M26 (``bit_errors``) stayed in ``dt_dmap_noise.v`` at a
new line number. Neither row has been run again since the split.

6.2 Running
-----------

``dv/mutants/run.sh [-j JOBS] [-t] [ID ...]`` copies the work tree (tracked
files and new files that are not ignored) to ``build/mutants/tree``. It first
elaborates every unit named by the selected rows and runs every named test
on the unmutated copy. A row whose unit does not elaborate or whose test
fails unmutated is reported as not run. With ``-t`` a test gets no such
baseline when ``make test`` runs it unchanged (section 6.5). Each job then
keeps one copy, takes the next row that no job has taken, in the order of
the command line or of the table, and applies it to its copy. The drawn line
is found by its text. Where the text occurs more than once in the file, the
occurrence of the same rank as at the draw commit is taken, and the one
nearest to the drawn number when the count of occurrences has changed. The
line used is listed with each result. The result of a row is decided by the
rules in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - result
     - condition
   * - no build
     - the mutated unit does not elaborate in Verilator at ``P = 16``, or
       the test reports a failed build
   * - killed
     - the test fails, including on an assertion or on the testbench's cycle
       watchdog
   * - survived
     - the test passes, with nothing skipped or deselected
   * - timeout
     - the wall-clock limit (``MUTANT_TIMEOUT``, 1,800 s by default) or the
       test's own wall-clock limit is reached. This is never a kill.
   * - error
     - pytest ends in any other way, for example a test id that no longer
       exists
   * - proved
     - the row names an equivalence proof (section 6.4.1) and it passes
   * - not proved
     - the proof fails, is undecided or reaches the wall-clock limit

Waivers are listed in ``dv/mutants/waivers.tsv`` with a reason each, and at
most two rows can be waived. A row passes ``make mutants`` when it is killed,
proved or waived.

6.3 Tests of the top-level rows
-------------------------------

A top-level row names a short test that runs the top level at ``P = 4``
with the short frame of the formal builds (``FRAME_LEN`` 256, ``TRAIN_LEN``
16, ``PILOT_GAP`` 8). The tests are in ``dv/tests/test_top_small.py`` unless
the table names another file. Their build takes a few minutes where the
``P = 16`` testbench takes 20 to 30, so every row can build its own mutated
copy. The expected values come from the model and the interface and design
specifications. The tests are listed in the following table with the rows
that name them.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - test
     - checks
     - rows
   * - ``test_registers_p4``
     - the register test of ``test_top_apb.py`` (reset values, access types,
       strobes, APB errors and wait states)
     - ``dt_ctl_regs``
   * - ``test_qpsk_cd_fixed_p4``
     - acquisition with CD set by register, then six superframes. Every stage
       but the scan against the model, complete superframes, unused LLRs
       zero, one marker latency, and STATUS in LOCKED with every lock flag
       set and ACQ_FAIL clear
     - the datapath units and ``dt_ctl_seq``
   * - ``test_qpsk_random_state_p4``
     - as ``test_qpsk_cd_fixed_p4``, from random initial state
       (``+verilator+rand+reset+2``) and another seed
     - none
   * - ``test_qpsk_timing_loop_p4``
     - as ``test_qpsk_cd_fixed_p4``, with the timing loop on from the start.
       An expected failure (section 12)
     - none
   * - ``test_qpsk_coarse_offset_p4``
     - as ``test_qpsk_cd_fixed_p4`` at a carrier offset of +7 GHz, where the
       differential products of the training lie past a quarter turn and the
       coarse CORDIC starts from its half-turn branch. The offset is outside
       the coarse range of the specification
     - M33
   * - ``test_timing_loop_enable_word_p4``
     - acquisition with the timing loop enabled and SYNTH_BASE 0x321.
       ``synth_freq`` holds SYNTH_BASE from two clocks before to two clocks
       after ``ctl_tr_loop_en`` rises, because the loop terms are 0 while
       the loop is open and change only at a loop update
     - M21
   * - ``test_top_reset_values.py::test_reset_values_after_each_reset_p4``
     - from random initial state, every register against its reset value in
       the first clocks after the first reset and after a hard reset in lock.
       During a datapath reset in lock, STATUS (LOS and DP_RESET set, the kept
       fields masked) and the datapath status and monitor registers read
       their reset values, and the first access after its release reads LOS
       set and FSYNC_STAT, TS_LO, TS_HI, FOE_FREQ and NOISE_VAR zero. The
       first access completes within three clocks of each release,
       ``synth_freq`` is 0 while either reset holds the datapath and
       SYNTH_BASE otherwise, and no beat leaves during either reset
     - M18 and M30
   * - ``test_top_small_monitor.py::test_noise_var_against_pilots_p4``
     - six NOISE_VAR reads in lock against the model's pilot estimate of the
       superframe two before the last one at dt_cpr's output, and 0 for the
       first two superframes after lock
     - M22
   * - ``test_top_small_frame.py::test_training_misses_drop_frame_p4``
     - in lock, the same symbols sent 100 symbols later from a fixed clock, so
       that three trainings in a row are missed. STATUS.CAUSE holds FRAME
       alone, and ``dt_fe`` to ``dt_fsync`` match the model, whose frame
       state clears ``found`` at the third miss
     - M34
   * - ``test_cd_scan_p4``
     - a CD scan from random initial state with the flatness check off
       (CDE_CFG.FLAT_RATIO 0), ``dt_fe``, ``dt_cdc``, ``dt_cdg`` and
       ``dt_cde`` against the model
     - M15
   * - ``test_cd_scan_flat_p4``
     - two scans with the flatness check at its reset value, both ending
       flat, from random initial state. ``dt_fe``, ``dt_cdc`` and ``dt_cde``
       against the model
     - none
   * - ``test_loss_of_signal_p4``
     - light lost in lock, then regained. LOCK_LOST is clear before the loss
       and set after it, STATUS.CAUSE holds LOS, RETRY_COUNT goes from 0 to
       at least 1, and the receiver locks again
     - M02
   * - ``test_rde_entry_power_p4``
     - the power test before RDE of the Design Specification, section
       4.12.3, with MOD16 set. A 16QAM field at 16 dB passes through RDE to
       FRAME_SRCH with no failure, and a QPSK field at 20 dB, whose CMA
       power sits near ``R2``, fails in CMA without entering RDE
     - none

M07 names a unit test of ``dt_cde`` instead. Its fault shows only with a
gap in the edge words before the last block of a phase or with rounds
shorter than the result path, and the top-level scans run at ``B = 6`` with
an edge word on every clock. The test
(``dv/tests/test_cde_unit.py``) drives ``dt_cde`` alone at ``P = 4`` from
``dv/unit/cde/tb_cde.sv``, with the bound checker of the unit and from random
initial state. Each of its four cases runs two to four scans on random
edge words, and checks the clock of every ``cde_done``, ``cde_fail``,
``cde_cd_value`` and the ``cde_busy`` window against the model, which takes
the live blocks of the first round from the clocks with ``cdc_edge_valid``
high and replays them for every later round, as the Design Specification,
section 4.4.6, states. The cases are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - case
     - scans
   * - ``short_rounds``
     - ``B`` of 0, 0, 1 and 2 with ``R`` of 0, 255, 0 and 32, and a block on
       every clock. A round of one to four blocks ends before the result of
       the round ahead of it comes back.
   * - ``gap_before_last``
     - ``B`` of 2, 1, 3 and 6, blocks on 60 to 80 % of the clocks, and no
       block on the clock before the last live block
   * - ``blocks_above_store``
     - ``B`` of 7 and 15, which the unit takes as 6
   * - ``random_gaps``
     - ``B`` of 0, 4 and 6 with blocks on 50 to 90 % of the clocks

Each case is meant to kill M07 on its own. The ``B`` of 0 to 2 lie inside
the 4-bit field of CDE_CFG, although the scan budget of the acquisition
plan assumes ``B = 6``.

The same file holds ``test_cde_accuracy``, which checks the refined value
against the channel rather than the model, at ``P = 64`` and ``P = 16``
(built at ``-O0`` in ``build/cde_accuracy``). For eleven dispersions from
``-10,000*P/64`` to ``+10,000*P/64`` ps/nm, each with its own carrier offset
within ±2.5 GHz, the band-edge blocks come from a channel formed in the test
(root-raised-cosine pulses of roll-off 0.2, the dispersion, the offset,
white noise at an Es/N0 of 10 dB, the 8-bit ADC) and the model of dt_cdc
with a unity bank. One scan at ``B = 6`` must end within one refine step
(``20*P/64`` ps/nm) of the channel's dispersion.

Two further tests of that file run one scan each at ``P = 64``, ``B = 6``
and the reset flat ratio ``R = 32``, and compare the clock, ``cde_fail``
and ``cde_cd_value`` with the model. ``test_cde_scan_under_dgd`` takes the
band-edge blocks of an emulator field (DP-QPSK at an Es/N0 of 12 dB, 15 ps
of DGD with the principal states at 45 degrees to the lanes), sampled at
two samples per symbol into 8-bit lanes and passed through the models of
dt_fe and dt_cdc. Eight cases from -9,900 to +9,700 ps/nm with offsets
within ±2.3 GHz must end without ``cde_fail`` and within one coarse step
(200 ps/nm) of the fiber. With two polarizations of equal power the summed
clock tone fades to ``cos(pi*Rs*DGD)`` at any SOP, so the angle of the
principal states is as bad as any. ``test_cde_noise_only_is_flat`` takes
four seeds of Gaussian lanes of 28 LSB, the level of a signal, and the scan
must end with ``cde_fail`` set.

The CD metric is too flat at ``P = 4`` for the scan to find the channel's CD
or pass its flatness check, so ``test_cd_scan_p4`` holds the scan to the
model only. The ``P = 4`` builds are compiled at ``-O0`` (``dv/tb/tbrun.py``),
because their runs last seconds and their compile at ``-O2`` takes far
longer. The figures are listed in the following table. They were taken on
the shared 8-core machine at a load average of 15 to 37, so they are far
above what an idle machine gives.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - build
     - time
   * - ``P = 4`` at ``-O0``, two jobs
     - 327 s (Verilator 125 s, compile 202 s), and 160 s at a lower load
   * - ``P = 4`` at ``-O2``, two jobs
     - stopped after 35 minutes with 5 of about 45 objects compiled
   * - ``P = 16`` at ``-O2``, two jobs
     - stopped after 33 minutes (Verilator 5.5 minutes) with 5 of about 100
       objects compiled
   * - ``P = 8``
     - not measured

6.4 Results
-----------

The table was first run with ``make mutants`` (``run.sh -j 2``) at commit
``e5e0103``, where every top-level row named ``test_registers_p4``,
``test_qpsk_cd_fixed_p4`` or ``test_cd_scan_p4``. The rows that survived
were given the tests of section 6.3 that were added after it, and were run
again with ``run.sh`` and their ids at commits ``e0f7f6a`` (M02 and M10),
``2237f3c`` (M12 and M13), ``60e25c0`` (M03, M07 and M18) and ``02756a7``
(M34). M15 was run again at commit ``60e25c0`` because ``test_cd_scan_p4``
had since been made to start from random state. ``test_qpsk_cd_fixed_p4``
gained its STATUS check after the first run. The rows it killed there were
not run again, because the check only adds a condition to the same
deterministic run.

Thirteen rows survived those runs. Six of them were then given a killing
test and two an equivalence proof, and these eight were run again with
``run.sh`` and their ids. M18, M22, M30 and M34 ran on the work tree of
commit ``54fc44c`` with their new tests, which commit ``9e1e279`` added, and
M21, M26, M32 and M33 ran at commit ``776cd0b``. That left M03 and M10
waived and M07, M13 and M24 surviving. M07 was then given the unit test of
section 6.3 and the four others a miter proof (section 6.4.1), and the five
were run with ``run.sh -j 3`` and their ids at commit ``62a68fa``. Every row
is now killed or proved. Every baseline test passed
unmutated in each run, and no row failed to build or lost its line.
After its line moved (section 6.1), M16 was run again alone with
``run.sh M16`` at commit ``065eb40``. Its baseline passed, and the mutant
was killed by the pilot error saturation assertion of the dt_cpr checker.

The results are listed in the following table, each with the test or proof
the row names now and the make target that runs it. The seconds are the
wall time of a row with its build, with two rows at a time and other runs
beside them on the shared machine (load average 12 to 19 in the first runs
and 15 to 30 in the last). The builds dominate them, and the last runs
found the compiler cache filled. The five rows run at commit ``62a68fa`` ran
three at a time with ``make mutants-ci`` beside them, at a load average of
15 to 20. M16 ran alone at commit ``065eb40`` with two build jobs, at a
load average of about 13.

.. list-table::
   :header-rows: 1
   :widths: 6 14 8 38 10 8 16

   * - id
     - unit
     - class
     - test or proof
     - result
     - seconds
     - target
   * - M01
     - ``dt_ctl_regs``
     - control
     - ``test_top_small.py::test_registers_p4``
     - killed
     - 187
     - ``mutants-ci``
   * - M02
     - ``dt_ctl_seq``
     - control
     - ``test_top_small.py::test_loss_of_signal_p4``
     - killed
     - 326
     - ``mutants-ci``
   * - M03
     - ``dt_cde``
     - control
     - ``sby:cde``
     - proved
     - 136
     - ``mutants``
   * - M04
     - ``dt_cpr_slip``
     - control
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 172
     - ``mutants-ci``
   * - M06
     - ``dt_eqa_grad``
     - control
     - ``test_eq_unit.py::test_eqa_cma_against_model``
     - killed
     - 78
     - ``mutants-ci``
   * - M07
     - ``dt_cde``
     - control
     - ``test_cde_unit.py``
     - killed
     - 34
     - ``mutants-ci``
   * - M08
     - ``dt_foe_coarse``
     - control
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 163
     - ``mutants-ci``
   * - M09
     - ``dt_ctl_regs``
     - control
     - ``test_top_small.py::test_registers_p4``
     - killed
     - 102
     - ``mutants-ci``
   * - M10
     - ``dt_fsync_quad``
     - control
     - ``sby:fsync_quad``
     - proved
     - 65
     - ``mutants``
   * - M11
     - ``dt_ctl_regs``
     - control
     - ``test_top_small.py::test_registers_p4``
     - killed
     - 97
     - ``mutants-ci``
   * - M12
     - ``dt_ctl_seq``
     - control
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 417
     - ``mutants-ci``
   * - M13
     - ``dt_foe``
     - control
     - ``sby:foe``
     - proved
     - 246
     - ``mutants``
   * - M14
     - ``dt_tr``
     - control
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 152
     - ``mutants-ci``
   * - M15
     - ``dt_cde``
     - control
     - ``test_top_small.py::test_cd_scan_p4``
     - killed
     - 364
     - ``mutants-ci``
   * - M16
     - ``dt_cpr_perr``
     - data
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 114
     - ``mutants-ci``
   * - M17
     - ``dt_cdc_bfly``
     - data
     - ``test_cdc_unit.py::test_unit_against_model``
     - killed
     - 36
     - ``mutants-ci``
   * - M18
     - ``dt_fe_los``
     - data
     - ``test_top_reset_values.py::test_reset_values_after_each_reset_p4``
     - killed
     - 837
     - ``mutants-ci``
   * - M20
     - ``dt_cpr_slip``
     - data
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 271
     - ``mutants-ci``
   * - M21
     - ``dt_tr_loop``
     - data
     - ``test_top_small.py::test_timing_loop_enable_word_p4``
     - killed
     - 109
     - ``mutants-ci``
   * - M22
     - ``dt_dmap_scale``
     - data
     - ``test_top_small_monitor.py::test_noise_var_against_pilots_p4``
     - killed
     - 732
     - ``mutants-ci``
   * - M24
     - ``dt_fsync_ts``
     - data
     - ``sby:fsync_ts``
     - proved
     - 48
     - ``mutants``
   * - M25
     - ``dt_mimo``
     - data
     - ``test_eq_unit.py::test_mimo_fixed_taps``
     - killed
     - 438
     - ``mutants-ci``
   * - M26
     - ``dt_dmap_noise``
     - data
     - ``eqy:bit_errors``
     - proved
     - 6
     - ``mutants``
   * - M27
     - ``dt_cdc``
     - data
     - ``test_cdc_unit.py::test_unit_against_model``
     - killed
     - 151
     - ``mutants-ci``
   * - M30
     - ``dt_fsync``
     - data
     - ``test_top_reset_values.py::test_reset_values_after_each_reset_p4``
     - killed
     - 967
     - ``mutants-ci``
   * - M31
     - ``dt_dmap_out``
     - control
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 217
     - ``mutants-ci``
   * - M32
     - ``dt_cpr``
     - data
     - ``eqy:err_part``
     - proved
     - 23
     - ``mutants``
   * - M33
     - ``dt_foe_coarse``
     - data
     - ``test_top_small.py::test_qpsk_coarse_offset_p4``
     - killed
     - 101
     - ``mutants-ci``
   * - M34
     - ``dt_fsync``
     - data
     - ``test_top_small_frame.py::test_training_misses_drop_frame_p4``
     - killed
     - 180
     - ``mutants-ci``
   * - M35
     - ``dt_cdc_bfly``
     - data
     - ``test_cdc_unit.py::test_unit_against_model``
     - killed
     - 35
     - ``mutants-ci``

6.4.1 Equivalence proofs
~~~~~~~~~~~~~~~~~~~~~~~~

A row whose test is ``eqy:FUNCTION`` is proved equivalent by ``run.sh``
between the unmutated tree and the mutated copy, and the row passes only on
a passing proof. A failed or undecided proof, or one that reaches
``MUTANT_TIMEOUT``, leaves the row unproved.

``dv/mutants/function_eqy.py`` handles a fault inside a function. It first
checks that the mutated file differs from the unmutated one only inside the
named function, then wraps each version of the function in a module at
``P = 4`` with the short frame and proves the two equal with eqy (SAT
strategy). Because the rest of the unit is the same text, the two units are
then equivalent at that size. The proofs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - id
     - function
     - reason
   * - M26
     - ``bit_errors`` of ``dt_dmap_noise``
     - The widened operand is zero-extended, and the sum is cut to ``ERR_W``
       bits.
   * - M32
     - ``err_part`` of ``dt_cpr``
     - The narrowed operand is still zero-extended to the width of the sum.

The same script was checked against a fault it must find. ``err_part`` with
the sum of the mutated line turned into a difference fails the proof.

``dv/mutants/miter_sby.py`` handles a fault whose effect is sequential. A row
whose test is ``sby:PROOF`` names one of its proofs, which gives the unit,
the flip-flops that may differ between the two halves and a checker module
from ``dv/mutants/miter_checkers.sv``. The script elaborates the unit from
both trees at ``P = 4`` with the short frame, builds a Yosys miter of the two
halves and proves it with SymbiYosys by k-induction (``smtbmc yices``), with
the asynchronous reset made synchronous by ``async2sync``. Reset can be
asserted at any clock. The proof starts from any state in which every
flip-flop pair of the two halves is equal, and it asserts that the outputs
are equal, that every pair not named as free is equal, and the invariants of
the checker, which bound when the free pairs can differ.

The multipliers of both halves, and the submodules that the proof names, are
cut out. Their inputs become miter outputs, so the proof also asserts that
they are equal in both halves, and each of their outputs becomes one free
input shared by both halves. The abstraction is sound because equal inputs
give equal products, and a submodule that is fed equal inputs from equal
state gives equal outputs. Any trace of the real pair is therefore a trace
of the cut pair as long as the cut inputs stay equal, which the proof
asserts at every clock. A multiplier whose operands can themselves differ
between the halves is not cut that way. It gets one free output per half,
and the miter assumes the two equal whenever both operands are equal, which
every multiplier satisfies. Case tables are kept as logic (``proc -norom``),
because a ROM left as a memory is free state in the induction step. The
proofs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 12 54

   * - id
     - proof
     - cut
     - k
     - invariant and reason
   * - M03
     - ``cde``
     - 73 multipliers, ``dt_cde_tone``, ``dt_cde_tree``, ``dt_cde_ramp_rom``
     - 3
     - ``r2_valid_q`` can differ only while the scan is idle,
       ``phase_done_q`` only up to round 0 of a coarse phase and
       ``flat_check_q`` up to round 1. ``best_m_q``, ``best_n_q`` and
       ``coarse_sum_q`` can differ only while idle or in a coarse phase
       whose last block of round 0 has not yet reached the running peak.
       While that block is in the pipeline, the round count has advanced by
       at most one per stage, so CWAIT cannot come first. The registers of
       the flat test can differ one clock longer. The three multipliers of
       the flat test and the result get one free output per half.
   * - M10
     - ``fsync_quad``
     - 4 multipliers
     - 3
     - ``s2_valid`` can differ only in the first clock after a reset and
       ``s3_valid`` only in the second, with no first or last training word
       in those stages. The training sum ``acc`` can then differ only while
       no last word is ahead of the first word of its run, and
       ``acc_ready`` is low, so ``quad_value`` takes only equal sums.
   * - M13
     - ``foe``
     - 36 multipliers, ``dt_foe_coarse``, ``dt_foe_fine``
     - 3
     - ``freq_used`` can differ only in the first clock after a reset and
       ``phase_next`` only in the second. The proof assumes ``fsync_valid``
       low in that second clock, so the lane phases take ``phase_cur``.
   * - M24
     - ``fsync_ts``
     - 2 multipliers
     - 2
     - ``cap_phase`` can differ only while ``pend`` is zero, because every
       capture writes it. It is read only at ``close``, which needs a
       capture in ``pend``.

The assumption of M13 is proved by the same script on the unmutated
``dt_mimo`` and ``dt_fsync`` at ``P = 4``, with every other input free and
only the input cone of the assertion kept (k-induction, ``k`` = 4).
``fsync_valid`` is registered from ``mimo_valid``, which is itself a
register, and both are reset by the datapath reset that ``dt_foe`` shares at
the top level, so ``fsync_valid`` is low in the first two clocks after it.

The script was checked against faults it must find, each on its own copy.
A capture of ``cap_phase`` from the wrong stage of ``phase_line`` fails the
``fsync_ts`` proof in the base case, and an ``acc_ready`` set on every valid
word fails the ``fsync_quad`` proof, and the fault of M07 fails the ``cde``
proof in the base case. The ``foe`` proof fails with its
assumption removed, and its discharge fails when ``mimo_valid`` leaves reset
high. Before the input cone was cut, the discharge passed with no assertion
left in it, so the script now requires at least one assertion in each proof.

6.4.2 Waivers and survivors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

No row is waived, and ``dv/mutants/waivers.tsv`` holds only its header. No
row survives.

6.5 Rows in CI
--------------

``make regress`` starts ``make mutants-ci`` beside ``make test-full``.
The rows left ``.ci/run`` when it was sized for a two-core machine, and
``make regress`` is run before each landing instead. ``mutants-ci`` runs the
24 rows that section 6.4 lists as killed by a test, two at a time with two
build jobs each. The rows are listed
longest first, and each job takes the next row that is left, so the short
rows fill in behind the long ones. Each job's copy keeps its testbench build
from row to row, and the builds go through ccache when it is installed.
``make test`` starts the ``P = 16`` testbench build at once, beside the unit
and model tests, because every top-level test waits for it.

For each row, ``mutants-ci`` checks that the unit elaborates unmutated and
that the row's test fails on the mutated copy. It runs no unmutated baseline
of a test that ``make test-full`` runs in the same ``make regress`` run
(``run.sh -t``), so ``make mutants-ci`` must not be run alone as a check. A test
counts as run by ``make test`` when pytest collects the same cases for it
with and without the ``not sweep`` selection of ``make test`` and none of
them is marked as an expected failure. Those cases then run in ``make test``
at the same size and settings on the same tree, so a test that fails
unmutated fails ``make test`` and with it the CI run, and a row cannot pass
on a broken test. At present every test named by a ``mutants-ci`` row
qualifies, so the target runs no baseline at all. ``make mutants`` keeps the
baselines, because it runs alone. The proved rows run in ``make mutants``
only, because a proof checks no test and takes up to about 4 minutes.

The first run of all 30 rows (``run.sh -j 2``) took 63 minutes at a load
average of 12 to 23, with other runs beside it. On a clean clone with an
empty HOME, ``.ci/run`` took 33 minutes, of which ``make test`` was 30
minutes (258 tests passed, 14 expected failures), with 17 ``mutants-ci``
rows beside it. At commit ``900b4f9``, with a filled compiler cache,
``make mutants-ci`` took 29 minutes (1,753 s) for 23 rows at a load average
of about 21, of which the baselines run one after another took 506 s.

At commit ``a683204``, with the rows in their present order and ``-t``,
``make mutants-ci`` took 47 minutes (2,833 s) for 24 rows, every one killed,
and it was not run beside ``make ci``. The compiler cache was emptied first,
as on a clean clone, and other runs of the same work tree went on beside it
(both lint builds, five rows of ``make mutants`` three at a time, and the
miter proofs), at a load average of 15 to 20. Choosing the baselines took
2 minutes, the unit elaboration included, and no baseline ran. The rows took
20 to 593 s each, about twice their time in the run at ``900b4f9``, so the
figure cannot be set against the earlier 29 minutes, and the run time of
``.ci/run`` against its 30-minute aim was not measured again.

7 Carrier recovery and adaptation
=================================

7.1 Top-level tests
-------------------

The tests of ``dv/tests/test_top_carrier.py`` run the top level at ``P =
16`` through the acquisition sequencer, with DD adaptation from frame lock
on as the sequencer sets it. Every stage of each run is replayed by the
model, the CD scan stage only where the scan ran, including dt_cpr's
decision-error stream and the 16QAM LLRs. The CMA radius and the DD level
are written as the pairs that the dt_eqa section gives, EQ_CMA_R2 16,562
with the QPSK level 91 (which a DD_LEVEL of 0, its reset value, gives in
DP-QPSK), and 16,170 with the 16QAM level 35. The BER is held to the closed-form
curve at the run's Es/N0, and where the channel has PMD and PDL, to the
linear MMSE reference of section 7.3.

The tests are listed in the following table with their limits.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - test
     - channel
     - pass condition
   * - ``test_qam16_cd_scan_end_to_end``
     - DP-16QAM, 1,800 ps/nm found by the scan, +1.5 GHz, 200 kHz, Es/N0
       for a BER of 2e-2
     - every stage matches, taps adapt in DD, penalty at most 0.8 dB
   * - ``test_qpsk_dgd_pdl_sop_dd``
     - DP-QPSK, 2,000 ps/nm, 15 ps DGD, 2 dB PDL, 500 krad/s SOP rotation,
       +1.5 GHz, 200 kHz, Es/N0 at which the reference of section 7.3 gives
       a BER of 1e-3
     - every stage matches, taps adapt in DD, penalty at most 0.5 dB
   * - ``test_pdl_singularity_reinitialized``
     - DP-QPSK, 9 dB PDL behind a 45 degree SOP, so that X dominates both
       inputs, Es/N0 18 dB, CMA step doubled and dwell quadrupled
     - a singular tap set is followed by the orthogonal Y reload before
       lock, and after lock each polarization has a BER below 1e-2 against
       its own data
   * - ``test_swapped_inputs_dd``
     - X/Y swap with CD set, and IQ swap on both polarizations with the CD
       scanned, each in DP-QPSK and DP-16QAM at the target BER
     - every stage matches, taps adapt in DD, penalty within the limit of
       the modulation
   * - ``test_cycle_slips_corrected_at_pilot``
     - quarter-turn phase jumps 13 symbols after a pilot, 1 after, 5
       before, 8 before a training, and 5 before the last pilot of a
       superframe, in DP-QPSK at 16 dB and DP-16QAM at 22 dB
     - every symbol error lies between 16 symbols before a jump and the
       first pilot after it, or for the jump before the last pilot, the
       first pilot of the next superframe, and every stage matches. Every
       superframe after lock is charged, the two sent with the start values
       of the dt_dmap section included.
   * - ``test_qam16_start_values_at_high_esn0``
     - DP-16QAM, 700 ps/nm set, -0.8 GHz, 100 kHz, Es/N0 22 dB
     - no level bit fails in the two superframes sent with the start values
       after lock (closed-form BER 7e-9), and every stage but the scan
       matches
   * - ``test_top_fine_loop.py::test_fine_loop_pull_in_and_tracking``
     - DP-QPSK, 400 ps/nm set, +1.9 and -1.3 GHz, 200 kHz, Es/N0 10 dB
     - the frequency word, replayed by the model from the recorded pilot
       errors and held word for word to the rotator, has its 128-clock mean
       within 1 MHz of the offset at most 3,000 clocks after the fine loop
       starts, its error from lock on is below 1 MHz RMS, and every stage
       but the scan matches
   * - ``test_top_apb.py::test_decision_level_follows_modulation``
     - no signal, CTRL.MOD16 and EQ_DD_CFG.DD_LEVEL written in turn
     - ``ctl_eq_dd_level`` is 91 from reset, 35 with MOD16 set and DD_LEVEL
       0, and a written level in both modulations, each change two clocks
       after its write completes (Interface Specification, section 4.11)
   * - ``test_qpsk_penalty_split``
     - the DP-QPSK case with CD only of section 7.2 (release sweep)
     - every float twin runs, the sliced dt_cpr output agrees with the LLR
       signs, and the penalty is at most 0.5 dB
   * - ``test_qpsk_pdl_penalty_split``
     - the stimulus and script of ``test_qpsk_dgd_pdl_sop_rotation``
       (release sweep)
     - as ``test_qpsk_penalty_split``, against the reference of section 7.3
   * - ``test_qam16_penalty_split``
     - the stimulus and script of ``test_qam16_cd_scan_end_to_end``, three
       and nine superframes (release sweep)
     - every float twin runs, the genie BER at dt_foe is at most the sliced
       BER of dt_cpr, which is at most 1.25 times the BER of the LLR signs
       in each scale group of section 7.4, and the penalty is at most 0.8 dB

The tests of ``dv/tests/test_top_dd_steady.py`` follow the same rules and
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - test
     - channel
     - pass condition
   * - ``test_dd_penalty_after_lock_and_steady[qpsk]``, ``[qam16]``
     - DP-QPSK at 1,500 ps/nm and +0.8 GHz, DP-16QAM at 1,800 ps/nm and
       +1.5 GHz, 200 kHz, Es/N0 for the target BER, 29 superframes after
       lock in one run
     - every stage matches, taps adapt in DD, the penalty over the first
       nine superframes after lock (131,072 symbols or more of both
       polarizations) and over nine superframes from the 21st on (ten DD
       out-of-band time constants of 16,384 symbols at ``P = 16``) each
       within the limit of the modulation
   * - ``test_pdl_dd_each_output[qpsk]``, ``[qam16]``
     - 1,500 ps/nm, 15 ps DGD behind 6 dB PDL on the same axes, 45 degrees
       from the lanes, Es/N0 at which the reference of section 7.3 gives
       the target BER, nine superframes
     - every stage matches, taps adapt in DD, each output's gain against the
       nominal constellation level (a least-squares fit of dt_cpr's output
       to the sent payload) within the 0.88 to 1.05 in which dt_cpr locks,
       and each output's penalty
       against its own MMSE reference SNR within the limit of the
       modulation
   * - ``test_dgd_monitor_against_channel[dgd0]``, ``[dgd10]``, ``[dgd15]``,
       ``[dgd20]``
     - DP-QPSK, 1,500 ps/nm, 0, 10, 15 and 20 ps DGD, Es/N0 12 dB
     - four DGD reads in lock within the accuracy that the Interface
       Specification, section 4.9, states against the channel's DGD,
       every stage matches

A DD-mode run counts as adapting when the taps change at least once more
than two superframes' worth of clocks after ``ctl_eq_mode`` became 3.

The last results are given in the following table. They were measured on
the design with the revised dt_cpr, dt_eqa and dt_ctl merged (branch commit
``5ccc254``), each test run alone with ``python3 -m pytest
dv/tests/test_top_carrier.py -k NAME -s``, and the stage replays with
``python3 -m dtmodel.check``. The tests that reached lock failed then only
on a dt_dmap checker and model that predated the revised noise estimate.
With both brought up to the dt_dmap section, the PDL, QPSK swap and QPSK
slip tests pass in CI on the final design, every stage matching the model.
The 16QAM tests and the DGD, PDL and SOP test with DD stay expected
failures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - ``qam16_cd_scan_end_to_end[short]``
     - No frame lock within 24,000 clocks. The attempt fails in CARRIER at
       cycle 18,807 because ``cpr_lock`` never rises. On branch commit
       ``12bfb7f`` (revised dt_cpr lock rule and search grid, DD_MU 6),
       dt_cpr matches the model on every word, and the lock score on the
       recorded input has 21.6% rough words. In RDE the equalizer output
       falls from an RMS of 107 to 85 LSB between cycles 6,000 and 16,500,
       which is 0.77 of the level 35, so the failure lies in the RDE gain.
   * - ``qpsk_dgd_pdl_sop_dd[short]``
     - Frame lock at cycle 7,825 is lost at 8,748, about 1,900 clocks after
       DD starts, so no superframe completes. dt_mimo, dt_eqa, dt_fsync,
       dt_foe and dt_cpr match the model.
   * - ``pdl_singularity_reinitialized``
     - The Y rows are reloaded at cycle 6,888, lock follows at 19,855, and
       both polarizations have a BER of 0 over 47,244 bits each. Every
       stage up to dt_cpr matches, dt_eqa through the firing and in DD.
   * - ``swapped_inputs_dd[qpsk_xy]``
     - Penalty 0.27 dB (BER 1.38e-3 at Es/N0 9.80 dB) with DD adapting.
       Every stage up to dt_cpr matches.
   * - ``swapped_inputs_dd[qpsk_iq]``
     - Penalty 0.19 dB (BER 1.25e-3 at Es/N0 9.80 dB), CD found by the scan,
       DD adapting on a conjugated stream. Every stage up to dt_cpr matches.
   * - ``cycle_slips_corrected_at_pilot[qpsk]``
     - No symbol error past the next pilot, 123 inside the jump windows,
       CPR_SLIPS 8 (four jumps on two polarizations). Every stage up to
       dt_cpr matches.
   * - ``cycle_slips_corrected_at_pilot[qam16]``
     - No frame lock before the run's cycle limit of 15,172 clocks, as in
       the 16QAM end-to-end test.
   * - the 16QAM swaps
     - No frame lock, as in the 16QAM end-to-end test (CI run on the final
       design).
   * - the long variants
     - not run

The tests were run again on branch commit ``12bfb7f``, which adds DD_MU 6
and the revised dt_cpr. ``swapped_inputs_dd[qpsk_xy]`` measures 0.35 dB
(BER 1.49e-3) and ``swapped_inputs_dd[qpsk_iq]`` 0.19 dB (BER 1.25e-3),
``cycle_slips_corrected_at_pilot[qpsk]`` leaves no error
past the next pilot (123 inside the windows), and
``pdl_singularity_reinitialized`` reloads the Y rows at cycle 6,888 with a
BER of 0 on both polarizations. ``qpsk_dgd_pdl_sop_dd[short]`` still loses
frame lock at cycle 8,748 with timing lock lost as the cause. The 16QAM
swap and slip tests were not run there.

On commit ``54fc44c`` with the test changes of branch commit ``31c3acf``,
DP-16QAM locks and every stage matches the model.
``qam16_cd_scan_end_to_end[short]`` locks at cycle 12,657 and measures a BER
of 5.18e-2 against 2.00e-2 over three superframes, a penalty of 2.30 dB,
which section 7.4 splits. ``cycle_slips_corrected_at_pilot[qam16]`` locks at
9,611, corrects every jump at its pilot (CPR_SLIPS 8, 122 symbol errors in
the windows) and leaves 279 symbol errors in the two superframes at the
initial scale and 3 isolated ones in Y outside the windows, in superframes
24 and 25. The float receiver on the same field shows noise excursions of 3
to 4 standard deviations at those three symbols, which the tap noise floor
of section 7.4 pushes across a decision threshold. The test stays an
expected failure on those three errors.

The 16QAM swap cases on the same design match the model at every stage.
``swapped_inputs_dd[qam16_xy]`` measures a BER of 4.88e-2 (2.12 dB) and
``swapped_inputs_dd[qam16_iq]`` 4.96e-2 (2.16 dB). In both, the two
superframes at the initial scale of dt_dmap lose 2.06 and 2.08 dB in the
LLR signs against the sliced output of dt_cpr, and the third loses nothing
there, while the sliced output of dt_cpr lies 0.55 and 0.64 dB below the
closed-form curve in that third superframe.

With the start values of the dt_dmap section that follow the decision
level (branch commit ``c705b74``, the model brought to that section), every
stage of the 16QAM runs matches the model. ``qam16_cd_scan_end_to_end[short]``
locks at cycle 12,657 as before and measures a BER of 3.05e-2, a penalty of
0.90 dB, which section 7.4 splits. ``swapped_inputs_dd[qam16_xy]`` measures
2.75e-2 (0.66 dB) and ``swapped_inputs_dd[qam16_iq]`` 2.80e-2 (0.70 dB),
so both pass. ``cycle_slips_corrected_at_pilot[qam16]`` locks at 9,611,
corrects every jump at its pilot (CPR_SLIPS 8, 122 symbol errors in the
windows) and leaves 9 symbol errors in the two superframes at the start
values, all in level bits, against 279 before. The same 3 isolated errors
of Y in superframes 24 and 25 keep it an expected failure.
``test_qpsk_cd_fixed_p16`` passes on that design with a BER of 1.07e-3
(0.26 dB), every stage matching the model, whose QPSK LLRs use only ``K``.
The end-to-end case and ``swapped_inputs_dd[qam16_xy]`` were run again on
branch commit ``527cb9b``, which adds the sized rounding constant of the
dt_dmap start level, with the same figures and every stage matching.

With the DD leak of the dt_eqa section (branch commit ``f6855ab``, design
and model with the leak), ``qam16_cd_scan_end_to_end[short]`` locks at
cycle 11,633 and measures a BER of 2.78e-2, a penalty of 0.69 dB against
0.8 dB, with every stage matching the model, so it passes.
``cycle_slips_corrected_at_pilot[qam16]`` corrects every jump at its pilot
(CPR_SLIPS 8, 124 symbol errors in the windows) and leaves no error outside
them after the start-value superframes, so it passes too.
``qpsk_dgd_pdl_sop_dd[short]`` measures 1.41e-3 (0.29 dB) on the same
design. The nine-superframe run of the 16QAM case has not been made with the
leak.

In DP-16QAM the lock score of the dt_cpr section depends on how close the
signal sits to the search grid. An equalizer that minimizes the error
leaves the signal at ``SNR / (1 + SNR)`` of the decision level, 0.95 at
Es/N0 12.71 dB. With the earlier rule, in which one rough lane made a rough
word, and the grid at ``(L + 1) >> 1``, the model's estimates of synthetic
DP-16QAM words with 200 kHz linewidth gave 3.7% rough words at 0.95 ``L``,
above the one word in 33 that the score absorbs, and ``cpr_lock`` never
rose. With the rough-lane count and the grid of the current section they
give 0.3% and lock (``test_model_carrier.py::test_qam16_lock_at_target``).
In the seed 2101 runs the signal sits at 0.935 ``L`` and the rough words
come in clusters, which section 7.4 describes.

With the RDE targets of the dt_eqa section, set for the MMSE gain at Es/N0
12.7 dB, the model's blind error has no radial component at a gain of
0.951 of the grid for CMA and 0.950 for RDE
(``test_model_carrier.py::test_rde_holds_the_cma_level``, which passes).

7.2 Implementation penalty split
--------------------------------

The penalty of one recorded run is split by stage with the floating-point
model. The quantization loss of a stage is the SNR of its recorded output
against its float twin driven by the recorded input of the same stage,
added as noise at the run's Es/N0. Two data-aided measurements against the
sent symbols give the rest. The SNR and slicer BER of dt_foe's output with
a genie phase (the angle of a 129-symbol moving mean of the received symbol
times the conjugate of the sent one) give the loss ahead of dt_cpr, and the
same at dt_cpr's output gives the carrier recovery loss. The least-squares
2x2 equalizer of dt_mimo's shape, fitted to the first half of the recorded
dt_tr output and measured on the second half, bounds what the taps could
reach, so the gap to the recorded taps is the adaptation loss of dt_eqa. The
LLR loss is the change from the slicer BER of dt_cpr's output to the BER of
the LLR signs. An SNR loss is taken against the SNR of the reference
receiver of section 7.3, which is Es/N0 itself with CD only, as the mean of
both polarizations. A BER is turned into a loss through the Es/N0 at which
the reference curve gives it. ``make penalty`` runs both split tests.

The split is measured with ``make penalty`` on two DP-QPSK runs at ``P =
16``. ``test_qpsk_penalty_split`` is seed 1304 at Es/N0 10 dB, 2,300 ps/nm
set by register, -0.3 GHz and 100 kHz, the stimulus of
``test_cd_set_by_register[p2300]``, over 94,488 payload bits of three
superframes. ``test_qpsk_pdl_penalty_split`` is the stimulus and script of
``test_qpsk_dgd_pdl_sop_rotation`` (section 7.3) at Es/N0 9.90 dB over
283,464 bits of nine superframes. Both ran on branch commit ``12bfb7f``,
which has DD_MU 6 and the revised dt_cpr. The results are given in the
following table, in dB.

.. list-table::
   :header-rows: 1
   :widths: 26 44 15 15

   * - stage
     - measure (CD only, then PDL)
     - CD only
     - PDL
   * - front end (dt_fe)
     - twin SNR 37.5 and 36.7 dB, loop state fitted per 64 words
     - 0.008
     - 0.009
   * - CD filter (dt_cdc)
     - twin SNR 51.8 dB
     - 0.000
     - 0.000
   * - interpolator (dt_tr)
     - twin SNR 51.9 and 52.0 dB
     - 0.000
     - 0.000
   * - equalizer filter (dt_mimo)
     - twin SNR 49.5 dB
     - 0.000
     - 0.000
   * - equalizer adaptation (dt_eqa)
     - least-squares bound against the recorded taps, X and Y (9.77 and
       9.81 against 9.69 and 9.72 dB, then 9.25 and 9.75 against 9.18 and
       9.68 dB)
     - 0.08
     - 0.07
   * - rest ahead of dt_mimo
     - reference SNR less the least-squares bound, less the three twins
       above
     - 0.20
     - 0.32
   * - NCO (dt_foe)
     - twin SNR 48.0 and 48.1 dB
     - 0.001
     - 0.001
   * - carrier recovery (dt_cpr)
     - slicer BER with the genie phase against dt_cpr's output (1.20e-3
       against 1.41e-3, then 1.75e-3 against 1.98e-3), twin SNR 34.8 and
       35.4 dB
     - 0.14
     - 0.11
   * - LLR (dt_dmap)
     - slicer BER of dt_cpr's output against the LLR signs
     - -0.01
     - 0.01
   * - total
     - BER against the reference (1.40e-3, then 2.00e-3)
     - 0.49
     - 0.62
   * - channel, not charged
     - reference against the curve without PMD and PDL
     - 0.00
     - 0.10

The rows up to dt_foe come from the data-aided SNR, and those from dt_cpr on
from the BER. Ahead of dt_cpr the two measures give 0.27 and 0.34 dB with CD
only and 0.42 and 0.49 dB with PDL, so the rows do not add up exactly to the
total. A BER row rests on 130 to 570 bit errors and moves by about 0.05 dB
between runs. Quantization is below 0.02 dB in every stage. On the RTL of
commit ``bb40b3d`` (DD_MU 7) the totals were 0.47 and 0.58 dB, with 0.08
and 0.03 dB of adaptation, and the CD-only case measured 0.51 dB on the
merged design of section 7.1 (commit ``5ccc254``). The rest ahead of
dt_mimo (0.20 to 0.32 dB) is not split further. It holds the genie's own
averaging noise, about 0.03 dB for 129 symbols, the ADC's 8-bit
quantization and clipping, and the timing error that dt_tr leaves, which a
filter fitted once over the record cannot follow.

The float receiver of the model runs the same channel without the RTL
(``make penalty``, first two steps). It removes CD and the frequency offset
exactly, fits a data-aided 2x2 filter of dt_mimo's shape on a field without
phase noise, and compares the 33-symbol Viterbi-Viterbi window with the
genie phase on a field with the linewidth. The results over 262,144 symbols
per polarization are given in the following table, in dB, each within about
0.02 dB.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - case
     - equalizer structure
     - Viterbi-Viterbi window
     - channel
   * - CD only, seed 1304, Es/N0 10 dB
     - 0.02
     - 0.10
     - 0.00
   * - static DGD, PDL and SOP, seed 1101, Es/N0 9.90 dB
     - 0.02
     - 0.13
     - 0.10

A filter of 15 taps at ``T/2`` comes within 0.02 dB of the unconstrained
reference on both channels, so the length of dt_mimo is not a limit. The
float window loses 0.10 and 0.13 dB, against 0.14 and 0.11 dB for dt_cpr in
the record split, and dt_cpr's twin SNR of 35 dB adds almost nothing.
dt_cpr's share is therefore the loss of the 33-symbol window itself at 100
kHz and 10 dB, not its arithmetic. The float receiver has no ADC, front-end
loops or timing recovery, and loses nothing ahead of the filter, so the
0.20 to 0.32 dB ahead of dt_mimo in the record split belongs to those
stages.

7.3 Reference with PMD and PDL
------------------------------

The emulator adds the noise after PMD and PDL, so PDL changes the SNR that
any receiver can reach. That loss belongs to the channel and is not charged
to the receiver. The reference is an unconstrained linear MMSE equalizer
that knows the channel. With ``H(f)`` the Jones matrix of the PMD and PDL
(CD and SOP rotation are unitary and lie ahead of the noise, so they change
nothing), the matched-filter Gram matrix folded to one symbol-rate period is

.. code-block:: none

   G(f)   = sum_k RC(f + k) H(f + k)^H H(f + k)          k = -1, 0, 1
   SNR_p  = 1 / mean_f [(I + Es/N0 G(f))^-1]_pp - 1      MMSE, unbiased
   SNR_p  = Es/N0 / mean_f [G(f)^-1]_pp                  zero forcing

with ``f`` in symbol rates over [-0.5, 0.5), ``RC`` the raised-cosine power
response of roll-off 0.2, and ``p`` the polarization. The reference BER is
the mean of the closed-form curve at the two ``SNR_p``, which treats the
residual interference of the MMSE filter as Gaussian. The tests set Es/N0
so that the reference gives the target BER, and the penalty of a measured
BER is Es/N0 less the Es/N0 at which the reference gives it. The zero-forcing
form gives a bound that is at most 0.02 dB lower for the channels of the
tests, and ``test_model_theory.py`` checks both forms against closed forms,
a Monte Carlo run and the float filter of section 7.2.

The reference of the static channel of ``test_qpsk_dgd_pdl_sop_rotation``
(2,000 ps/nm, 15 ps DGD at 0.4 rad, 2 dB PDL at 1.0 rad) is given in the
following table. The 500 krad/s SOP rotation of ``test_qpsk_dgd_pdl_sop_dd``
lies after the PDL and does not change it.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - receiver
     - Es/N0 for 1e-3, dB
     - SNR of X and Y at 9.90 dB
   * - AWGN without PMD and PDL
     - 9.80
     - 9.90, 9.90
   * - unconstrained zero forcing
     - 9.92
     - 9.55, 10.07
   * - unconstrained MMSE (the reference)
     - 9.90
     - 9.57, 10.09

An earlier run of ``test_qpsk_dgd_pdl_sop_rotation`` gave a BER of 2.3e-3
at Es/N0 9.94 dB, which the test then set from a zero-forcing inverse that
was not folded to the symbol rate, and called that 0.77 dB. Against the
MMSE reference the same BER is 0.80 dB, and against the curve without PMD
and PDL 0.89 dB, so the channel took 0.10 dB of it. On branch commit ``12bfb7f`` the test matches the
model at every stage and measures a BER of 2.00e-3 at Es/N0 9.90 dB, which
is 0.62 dB against the reference and misses the 0.5 dB target. The split
of the same run (``make penalty``, section 7.2) puts 0.32 dB ahead of
dt_mimo, about 0.12 dB more than with CD only, and 0.11 dB in dt_cpr, which
is the window's own loss. The filter structure and the tap adaptation take
0.02 and 0.07 dB.

7.4 DP-16QAM loss
-----------------

The DP-16QAM case is the stimulus and script of
``test_qam16_cd_scan_end_to_end``: seed 2101 at ``P = 16``, Es/N0 12.71 dB
(a BER of 2e-2 on the closed-form curve), 1,800 ps/nm found by the scan,
+1.5 GHz and 200 kHz. ``test_qam16_penalty_split[short]`` splits its three
superframes after lock by the method of section 7.2 (``make penalty``). For
16QAM words the float twin of dt_cpr is a 33-symbol blind phase search with
32 test phases and exact distances to a grid at 0.97 ``L``, and the LLR loss
is also taken apart for the two superframes that the dt_dmap section sends
with its start values and for those scaled by a pilot estimate. The run was
made on branch commit ``c705b74``, whose design has the start values that
follow the decision level, and the end-to-end test of the same stimulus
matches the model at every stage.
The sequencer enters RDE at cycle 6,459 and DD at 11,722, and frame lock
follows at 12,657, so CMA and RDE end before the measured superframes and
the adaptation loss after lock belongs to DD. The results are given in the
following table, in dB.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - stage
     - measure
     - loss
   * - front end (dt_fe)
     - twin SNR 36.9 dB
     - 0.016
   * - CD filter (dt_cdc)
     - twin SNR 51.8 dB
     - 0.001
   * - interpolator (dt_tr)
     - twin SNR 52.1 dB
     - 0.001
   * - equalizer filter (dt_mimo)
     - twin SNR 50.0 dB
     - 0.001
   * - equalizer adaptation (dt_eqa)
     - least-squares bound against the recorded taps, X and Y (12.58 and
       12.53 against 12.13 and 12.06 dB)
     - 0.46
   * - rest ahead of dt_mimo
     - reference SNR less the least-squares bound, less the three twins
       above
     - 0.14
   * - NCO (dt_foe)
     - twin SNR 48.2 dB
     - 0.001
   * - carrier recovery (dt_cpr)
     - slicer BER with the genie phase against dt_cpr's output (2.74e-2
       against 3.05e-2)
     - 0.25
   * - LLR (dt_dmap)
     - slicer BER of dt_cpr's output against the LLR signs, three
       superframes
     - 0.00
   * - total
     - BER 3.05e-2 against the closed-form curve
     - 0.90

Ahead of dt_cpr the SNR and the BER measures give 0.62 and 0.63 dB. The
twin of dt_cpr reaches an SNR of only 22.9 dB, because the fixed and the
float search often settle on neighbouring test phases. That figure measures
the disagreement of two estimators, not a loss against the sent symbols,
and it is not charged. The BER row of dt_cpr is the charged figure.

The LLR row splits by scale as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 14 16 16 16 18

   * - scale
     - superframes
     - genie BER at dt_foe
     - sliced BER of dt_cpr
     - BER of the LLR signs
     - LLR loss, dB
   * - start values
     - 26, 27
     - 2.76e-2
     - 3.08e-2
     - 3.07e-2
     - 0.00
   * - pilot estimate
     - 28
     - 2.67e-2
     - 2.99e-2
     - 3.01e-2
     - 0.01

The start values of the dt_dmap section give ``d0 = 33`` for ``L = 35``,
so the level bit of each part is decided at ``|v| = 66``. The signal at
dt_cpr has an inner level of 32.7 (0.935 of ``L``), where the equalizer
holds it, so the threshold lies at 2.02 inner levels, and the LLR signs of
the first two superframes follow the slicer as closely as those scaled by a
pilot estimate. The earlier design started from a fixed ``d = 42``, a
threshold at 2.57 inner levels. On the same stimulus it measured a BER of
5.18e-2 (2.30 dB), and the LLR signs of the first two superframes reached
6.27e-2 against a sliced 3.08e-2, which cost 1.41 dB of the total.

The float receiver of section 7.2 runs the same channel for 16QAM
(``make penalty``, third step), with the filter held at its least-squares
solution at the MMSE gain, where the equalizer leaves the signal. Its
results over 262,144 symbols per polarization are given in the following
table, each within about 0.03 dB. The DD-LMS rows adapt a float filter of
dt_eqa's structure from the least-squares start, as described below, and
the losses without linewidth are taken against the genie phase on that
field (BER 1.96e-2).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - phase estimate and slicer
     - BER
     - loss, dB
   * - genie phase, level threshold following the signal
     - 2.01e-2
     - 0.00
   * - search of 33 symbols, 32 test phases, grid 0.97 (as specified)
     - 2.22e-2
     - 0.20
   * - same, without linewidth
     - 2.18e-2
     - 0.21
   * - grid 1.00 of the decision level
     - 2.28e-2
     - 0.26
   * - grid 0.93 of the decision level
     - 2.20e-2
     - 0.18
   * - 16 or 64 test phases
     - 2.26e-2, 2.22e-2
     - 0.23, 0.20
   * - window of 17, 49 or 65 symbols
     - 2.88e-2, 2.14e-2, 2.12e-2
     - 0.76, 0.12, 0.10
   * - search of 33 symbols, fixed start ``d = 42`` of the earlier design
     - 5.45e-2
     - 2.45
   * - search of 33 symbols, start ``d = 33`` (``d0`` for ``L = 35``) or 34
     - 2.22e-2, 2.25e-2
     - 0.20, 0.22
   * - DD-LMS at DD_MU 5, 6 or 7, genie phase, without linewidth
     - 2.07e-2, 2.03e-2, 2.02e-2
     - 0.11, 0.07, 0.06
   * - DD-LMS at DD_MU 6 behind the search of 33 symbols
     - 2.27e-2
     - 0.25

The least-squares filter reaches the reference SNR of 12.71 dB on the
payload, so the filter structure costs nothing. The search loses 0.20 dB
with or without the linewidth, so 200 kHz of phase noise costs it nothing
measurable and its loss is the noise average of the 33-symbol window. A
window of 65 symbols would recover 0.10 dB, and the number of test phases
is not a limit. The start value ``d0 = 33`` that the dt_dmap section takes
from ``L = 35`` costs no more than the pilot estimate, against 2.45 dB for
the fixed ``d = 42``. The dt_cpr share of the record
split (0.25 dB) is within 0.05 dB of its float window.

The equalizer adaptation loses 0.46 dB at the target, and 1.9 dB at Es/N0
22 dB (the 16QAM slip case, seed 2502, least-squares bound 21.3 dB against
19.4 dB for the recorded taps). A float DD-LMS of dt_eqa's structure (15
taps at ``T/2``, the gradient of each 16-symbol block applied 23 blocks
later, the step of the dt_eqa section on unit-power samples, the fixed
decision grid) started from the least-squares filter loses only 0.06 to
0.11 dB at DD_MU 5 to 7 on the float field, and 0.05 dB behind the float
search. The loss is therefore neither the step nor the search.

It was traced with a closed-loop model on the record of
``test_qam16_penalty_split[short]`` made on the design before the DD leak
(locked at cycle 11,633, BER 3.08e-2, 0.91 dB, adaptation row 0.44 dB).
The loop runs the dt_mimo and dt_eqa models with dt_cpr's search and
decision error on its own output, the recorded NCO phasors and dt_fsync
flags, from the model's internal taps at cycle 10,700 to the end of the
record. With the arithmetic of the specification it reproduces every
recorded dt_mimo word from there on (2,952 words). The changes measured on
the same input are given in the following table. The SNR is data-aided with
the genie phase on the second half of the payload of superframes 24 to 26,
X and Y. The BER is that of the slicer after the fixed search, with the
quadrant taken from the sent symbols, over the whole three superframes, and
the gain is the signal gain against ``L``.

.. list-table::
   :header-rows: 1
   :widths: 46 18 12 12 12

   * - change to the DD path
     - SNR, dB
     - BER
     - penalty, dB
     - gain
   * - none, as built before the leak
     - 12.20, 12.10
     - 3.05e-2
     - 0.90
     - 0.94
   * - every fixed-point step exact (filter output, NCO turn, ``y'``, both
       error turns, tap update, tap bus)
     - 12.20, 12.10
     - 3.10e-2
     - 0.93
     - 0.94
   * - start from the least-squares filter of the second half
     - 12.59, 12.52
     - 2.40e-2
     - 0.36
     - 0.94
   * - DD_MU 4 instead of 6
     - 12.30, 12.21
     - 2.86e-2
     - 0.75
     - 0.94
   * - DD_MU 5 instead of 6
     - 12.37, 12.29
     - 2.80e-2
     - 0.70
     - 0.94
   * - DD_MU 7 instead of 6
     - 12.01, 11.91
     - 3.39e-2
     - 1.09
     - 0.94
   * - leak of ``h_int >>> 12`` per update in DD (the dt_eqa section)
     - 12.47, 12.38
     - 2.72e-2
     - 0.64
     - 0.92
   * - leak of ``h_int >>> 11`` per update
     - 12.54, 12.44
     - 2.81e-2
     - 0.70
     - 0.89
   * - leak of ``h_int >>> 12`` from the least-squares start
     - 12.59, 12.50
     - 2.49e-2
     - 0.44
     - 0.92

No width, rounding or truncation of the DD path makes the loss, and from the
least-squares start the loop holds its SNR, so the taps have no noise floor
at the DD equilibrium. The loss is the tap error that CMA and RDE leave in
the directions of the ``T/2`` filter outside the signal band. Projected on
the eigenvectors of the input correlation of the record, the excess error
of the recorded taps over the least-squares filter is 34% of the
least-squares error at cycle 10,700, 27% at lock and 16% at the end of the
record (13,699), and 26%, 19% and 9% of it lie in the 12 eigenvalues at
0.05 to 0.085 of the mean, against about 2 for the in-band ones. The
decision error restores those directions 25 to 40 times more slowly than
the in-band ones, with a time constant of about 3,000 words at DD_MU 6
(2,800 from the decay of the out-of-band part), and more slowly still at a
higher SNR, which is why the loss grew with the SNR and why a smaller step
made it worse. A larger step within the register's range shortens it but
does not remove it, and DD_MU 4 or 5 breaks the loop-delay rule of the
dt_eqa section at ``P = 64``, so the step register is not the remedy.

The dt_eqa section now leaks every internal tap by ``2^-16`` per symbol in
DD mode. From the least-squares start the leak holds the SNR (12.59 and
12.50 against 12.59 and 12.52 dB). It lowers the signal gain from 0.94 to
0.92 of ``L``, inside dt_cpr's lock range of 0.88 to 1.05, with 1.3% rough
words and a peak lock score of 16 in the loop. A leak of ``h_int >>> 11``
is not taken, because it lowers the gain to 0.89 with 3.0% rough words and
a peak score of 82. On the record of the 16QAM slip case (Es/N0 22 dB, loop
from cycle 8,700, superframes 22 to 26) the leak raises the SNR from 18.04
and 18.11 dB to 19.00 and 19.08 dB, against 19.17 and 19.23 dB from the
least-squares start.
``test_model_carrier.py::test_dd_leak_sheds_out_of_band_taps`` checks the
leak in the model on a synthetic channel at 22 dB. The out-of-band tap
energy falls to 0.14 of its start in 3,000 words, against 0.57 without the
leak and the limit 0.4 that the leak's own rate sets.

The leak of every tap costs gain for as long as DD runs, while its benefit
lasts only as long as the out-of-band error, so the dt_eqa section now
leaks only the taps' response beyond the signal band (section 4.7.5 of the
Design Specification). The floating-point equalizer model
(``python3 -m dtmodel.eqfloat --P 16 --mod 16qam --case nominal``, and
``--P 64``, ``--mod qpsk`` and ``--case pdl6``, with ``dv`` and ``dv/model``
on the Python path, about ten minutes each, run by hand outside any make
target) compares the candidates over the first
131,072 symbols after DD entry and in steady state, symbols 786,432 to
1,048,576. With the chosen leak of ``2^-14`` per symbol the DP-16QAM penalty
against the linear receiver is 0.23 and 0.08 dB at ``P = 16`` (no leak 0.53
and 0.07 dB, the leak of every tap 0.64 and 0.40 dB) and 0.19 and 0.21 dB
at ``P = 64``, at a gain of 0.94 of ``L``. The model has an ideal carrier
phase, so these are the equalizer's share, not the receiver's penalty.
At the top level, ``test_qam16_cd_scan_end_to_end[long]`` (sweep, nine
superframes, 131,072 symbols after lock) gave 0.46 dB (BER 2.51e-2), with
the BER falling from 2.68e-2 in the first superframe to 2.35e-2 in the
ninth, and 4 slip corrections. That run was compared with a model that
still had the leak of every tap and the centroid in the timestamp, so its
eqa and fsync stages did not match (52 and 5 mismatches), and every other
stage matched. The top-level runs cover less than ten
out-of-band time constants (164,000 symbols), so the steady state rests on
the floating-point model.

A run of the same seed over nine superframes
(``test_qam16_penalty_split[long]``, whose emulator draws differ from the
short run) locks at cycle 11,633 and loses carrier lock at 13,336, with
two superframes complete. The model's lock score of dt_cpr on the recorded
input reaches 128 at word 13,328. Only 1.30% of the words between lock and
the fall are rough, but they come in clusters (two rough words in a row at
13,104), which a score step of 32 per rough word does not absorb. The short
run has 1.02% rough words and a peak score of 74. With the step of 8 for a
rough 16QAM word in the revised lock rule of the dt_cpr section, the
model's score on the same recorded input peaks at 16 and ``cpr_lock``
holds, and ``test_model_carrier.py::test_qam16_lock_holds_below_the_grid``
holds lock over 8,000 synthetic words at 11.7 dB and 0.935 ``L`` (peak 16,
against a fall at word 4,654 with a step of 32). The top-level run with
the revised RTL has not been made.

The split tables come from ``make penalty``. The SNR per superframe, the
22 dB bound, the alignment and equilibrium of the decision error, the lock
scores of the recorded runs and the noise excursions of the slip case were
taken by hand with the model's own functions (``chain_losses``,
``equalizer_bound``, ``dd_errors``, ``Cpr.run``, ``ideal_front_end``) on the
records of those tests, outside any make target. The closed-loop table and
the eigenvalue split come from ``float_model.dd_closed_loop`` and
``float_model.tap_error_split``, run by hand on the record named above
(``python -m dtmodel.float_model --dd-loop RUN_DIR``), also outside any make
target.

Of the 0.90 dB, 0.46 dB is therefore the out-of-band tap error that DD
inherits from the blind modes, 0.25
dB the 33-symbol search of dt_cpr, and 0.14 dB lies ahead of dt_mimo. The
front end, CD filter, interpolator, filter and NCO arithmetic together cost
0.02 dB, and the LLRs nothing measurable.

7.5 Polarization alignment
--------------------------

CMA can converge the two filter rows onto neighbouring symbols, and the
lag check of dt_fsync with the row move of dt_eqa must remove that offset
before LOCKED (Design Specification, sections 4.7.9 and 4.8.6). The tests
of ``dv/tests/test_top_pol_align.py`` hold every superframe that is
delivered in LOCKED to the transmitter's bits. For each polarization they
count the bit errors at lag 0 against that polarization's own payload, and
a polarization with more than 1e-3 of its bits wrong fails. The message
names the sent polarization, lag (-2 to +2 symbols), conjugation and
quarter turn per pilot interval that explain its decisions best. A
superframe that a loss of lock cuts short is checked on the beats that it
delivered. STATUS is read back to back from the first read in LOCKED to the
end of the run, and any state other than LOCKED fails. Every
timestamp must lie within 2/64 symbol of the true arrival, and every stage
but the scan must match the model. The tests are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - test
     - channel
     - run
   * - ``test_clean_channel_aligned_p64`` (sweep)
     - DP-QPSK without noise, DGD, PDL or offset, a static Jones rotation
       of 0.82 rad with a phase of 2.04 rad, I and Q exchanged on both
       polarizations, carrier phase 4.72 rad, training symbol 0 at sample
       97.14 of its ADC word, CD_SET 0, TIMEOUT4 2,048, TIMEOUT11 256,
       timing loop on
     - six superframes after lock
   * - ``test_dgd_pdl_aligned_p64`` (sweep)
     - DP-QPSK at Es/N0 14 dB, 2,000 ps/nm set, 12 ps DGD and 3 dB PDL on
       axes of their own, static SOP, +0.8 GHz, 100 kHz, timing loop on
     - six superframes after lock
   * - ``test_dgd_pdl_aligned_p16``
     - DP-QPSK at Es/N0 12 dB, 1,500 ps/nm set, 15 ps DGD and 3 dB PDL on
       axes of their own, static SOP, +0.7 GHz, 100 kHz, timing loop on
     - four superframes after lock
   * - ``test_dgd_pdl_aligned_p16_seeds``
     - the channel of ``test_dgd_pdl_aligned_p16`` on seeds 3002 to 3007
     - four superframes after lock
   * - ``test_model_lag.py``
     - the lag sums against a complex form, the lag decision with its
       ties and threshold, the move requests of a lagged output with and
       without an exchange of X and Y, the row move of dt_eqa, a slip in
       the training and the frame search with one output lagged at
       ``TRAIN_LEN = 16``, and the lag check at the search check: its
       margins up to 0.0977 turn per symbol, the share of lagged
       trainings that pass the joint threshold and are found lagged, its
       moves under both exchanges, ``eqa_reload`` and ``ctl_quad_en``, and
       a training that it moved left unmarked by the check at dt_cpr's
       output
     - model only; at ``TRAIN_LEN = 16`` the tests check that the search
       check gives no lag verdict and moves no row
       (``test_short_training_search_check_moves_nothing``) and that the
       check at dt_cpr's output finds no aligned pair lagged
       (``test_aligned_pair_is_never_found_lagged``)
   * - ``test_model_lag.py::test_lagged_from_found_until_the_row_has_moved``,
       ``test_search_check_moves_the_lagged_row``,
       ``test_outputs_on_one_polarization_are_never_lagged``,
       ``test_aligned_outputs_are_never_lagged``
     - the model's frame search on ``P = 16`` dt_mimo words, with one
       output a symbol early or late until the row move takes effect or
       past both moves, both outputs on X's training with Y up to a symbol
       off for two trainings after ``found``, and aligned outputs
     - ``fsync_lagged`` on the clocks of the Design Specification, section
       4.8.5. It is 1 from the check that sets ``found`` to the check of
       the first training after the move (the move itself at the check in
       between), stays 1 while a lag outlasts both moves, and is 0 for an
       output on no training and for aligned outputs. Model only
   * - ``test_model_lag.py::test_check_that_clears_found_loads_lagged_and_moves_nothing``
     - the model's frame search and dt_foe on ``P = 16`` words with
       ``ctl_quad_en`` and ``eqa_reload`` low. Three aligned trainings set
       ``found``, two trainings carry no training, and the next has Y a
       symbol early or late and five symbols of X's training negated, so
       that its check is the third miss in a row. Aligned trainings follow
       until ``found`` rises again
     - the premises by the rule of section 4.8.5 (X matches at ``L = 0``,
       Y at its lag, the joint metric misses), ``found`` falling at that
       check and rising three trainings later, ``fsync_lagged`` loaded
       with 1 by the clearing check and held while ``found`` is 0 until the
       next check loads 0, no row move, and dt_foe's estimate of that
       training dropped while the other tagged trainings keep theirs.
       Model only
   * - ``test_model_lag.py::test_lagged_is_loaded_while_the_quadrant_enable_is_high``
     - Y a symbol late on six of nine trainings, with ``ctl_quad_en`` high
       from reset, rising in the clock of the check that sets ``found`` or
       in the clock after it, or falling between two later checks
     - ``fsync_lagged`` loaded at every check with 1 for a lagged training
       and 0 for an aligned one whatever ``ctl_quad_en`` holds, and row
       moves only from checks that see ``ctl_quad_en`` low. Model only
   * - ``test_model_lag.py::test_fsync_enable_low_clears_lagged``
     - ``ctl_fsync_en`` low for one clock, with ``found`` 0 after the
       clearing check of the case above, or with ``found`` 1, Y a symbol
       late and ``ctl_quad_en`` high
     - ``fsync_lagged`` 0 from the clock after the low clock until a check
       after ``found`` rises again loads it. Model only
   * - ``test_model_lag.py::test_foe_discards_the_estimate_of_a_lagged_training``,
       ``test_foe_discard_samples_the_clock_of_completion``,
       ``test_foe_lock_judges_kept_estimates_and_clears_with_the_enable``
     - the dt_foe model on ``P = 16`` words turned by 0.01 turn per symbol,
       with three trainings, Y a symbol late on the second and
       ``fsync_lagged`` high from its search check to the next one, the
       flag high in single clocks around the completion of an estimate,
       and a list of estimates around a low ``ctl_foe_en``
     - the lagged estimate dropped with no load, no ``foe_coarse_done``
       and no judgement of ``foe_lock``, the next estimate loaded with the
       weight of 1/4 and judged against the first, the kept estimates
       within 4,096 (6.25 MHz) of the offset, and the flag sampled in the
       clock before ``foe_coarse_done``. Model only
   * - ``test_ctl_unit.py::test_frame_search_holds_while_lagged``
     - the dt_ctl harness with ``fsync_found`` high and ``fsync_lagged``
       high from the start, falling at clock 110 or never
     - FRAME_SRCH held while ``fsync_lagged`` is high, and FAIL_STATE
       FRAME_SRCH at T5 without the release
   * - ``test_ctl_unit.py::test_frame_search_leaves_at_once_without_lag``
     - the dt_ctl harness with ``fsync_found`` high and ``fsync_lagged``
       low from the start, STATUS read at every clock over two runs
     - FRAME_SRCH lasts one clock, between CMA and COARSE
   * - ``test_eq_unit.py::test_row_move_against_model``
     - the dt_eqa harness at ``P = 8`` with five row moves, one of them
       cancelled by ``ctl_eq_init``
     - ``eqa_taps`` and ``eqa_err_power`` equal to the model on every
       clock, the moved row shifted by two taps and the other held
   * - ``test_eq_unit.py::test_delay_follows_row_move_past_one_symbol``
     - the dt_eqa harness at ``P = 8``, a lag-0 X row with a quarter of the
       tap energy at +2.2 samples and the Y row moved up onto it from
       +0.2 samples, taps held in mode 0
     - ``eqa_delay`` within 8/1024 symbol of the rows' delays, 1.2 samples
       before the move and 2.2 after it, although the engine alone reads
       the moved pair two symbols low
   * - ``test_eq_unit.py::test_singularity_one_symbol_apart``
     - the dt_eqa harness at ``P = 8``, CMA from a Y row that is the X row
       moved two taps either way (scaled by 0.6 - 0.5j), the pair one tap
       off centre, which the test at zero shift does not see
     - ``eqa_singular`` by the rule at the three shifts, the Y row reversed
       about the X row's centroid, and ``eqa_taps`` and ``eqa_err_power``
       equal to the model on every clock
   * - ``test_eq_unit.py::test_row_move_dropped_after_init``
     - the dt_eqa harness at ``P = 8``, row moves after reset, after a
       ``ctl_eq_init`` with a training 2 clocks after it and after a later
       training
     - only the moves after an engine start that clears ``eqa_reload`` are
       applied, and the spike holds otherwise
   * - ``test_model_units.py::test_delay_timeline_unwraps_after_row_move``,
       ``test_reload_after_reset_init_and_firing``
     - the model's ``D_now`` on the same rows, and ``eqa_reload`` after
       reset, ``ctl_eq_init`` and a firing
     - model only
   * - ``test_eq_unit.py::test_delay_valid_after_singular_reload``
     - the dt_eqa harness at ``P = 8``, nearly parallel rows that fire the
       detector, with trainings before the firing, inside the reload hold
       and after it
     - ``eqa_delay_valid`` on every clock against the clocks of the Design
       Specification, section 4.7.11, and against the model
   * - ``test_eq_unit.py::test_delay_valid_after_init_and_row_move``
     - the dt_eqa harness at ``P = 8``, a ``ctl_eq_init`` that aborts a
       run, trainings 2 clocks after the pulse and 3 clocks after a row
       move, and later trainings
     - as above
   * - ``test_model_units.py::test_delay_valid_follows_replacements``,
       ``test_timestamp_withheld_on_delay_valid``
     - the model's valid bit against a clock-by-clock reading of its rules
       over ten sets of replacements, and the timestamps of a run whose
       valid bit is low over two trainings
     - model only
   * - ``test_top_release.py::test_timestamp_after_singular_frame_lock``
       (sweep)
     - DP-QPSK without noise, CD_SET 0, a static Jones rotation of 2.14 rad
       with a phase of 2.86 rad, I and Q exchanged on both polarizations,
       carrier phase 0.108 rad and the Y polarization turned by a further
       2.262 rad, seeds 5301, 5303 and 5304, each with a singular
       reinitialization in FRAME_LOCK
     - every stamp delivered within 2/64 symbol, at least three of the six
       superframes after lock stamped. On the product build of commit
       ``ee51ffc`` the firings fall at clocks 3,541 to 3,565 in FRAME_LOCK,
       LOCKED follows at 4,027 once the engine has measured the reloaded
       row, and the 18 stamps of the three seeds are within 0.25/64

``make ts-split`` runs the seven ``P = 16`` cases and splits every stamp
that the model takes in their records into the terms of the Design
Specification, section 4.8.7 (``dv/tb/ts_split.py``). The symbol count,
start lane, constant, group-delay and curvature terms, the timing phase and
the equalizer delay are replayed by the model as the fsync stage forms
them (section 8.1). The truth of every clock of a superframe is the ADC
model's arrival of its training, carried back along the receive grid by the
recorded ``synth_freq``. The error of a stamp is split into the wander, the
age and the rest. The wander is the true arrival's mean over the averaged
clocks less its value at the training word, which the average cannot
follow. The age is the engine's delay on the training word's own taps less
the mean equalizer delay that the stamp used, which the engine gives only
for the training before. The rest is the error of the timing phase, of
the engine and of ``g`` and ``q`` against the truth.

The stamps of the seven runs on this design are given in the following
table, in 1/64 symbol, for the four complete superframes after lock that
the tests check. No run makes a row move.

====== ======= ======= ======= =======
seed   first   second  third   fourth
====== ======= ======= ======= =======
3001   +2.56   -4.50   +4.66   -3.41
3002   +3.53   -5.16   +3.16   -0.89
3003   +1.72   -1.03   -0.22   -1.14
3004   -1.47   -0.34   -2.05   +4.00
3005   -0.69   -0.66   +2.12   -1.16
3006   +1.59   -0.34   +6.28   -1.53
3007   +2.25   -3.52   +0.66   +1.06
====== ======= ======= ======= =======

Over the 35 stamps that the model takes in the runs, the fifth of each in a
superframe that the end of the run cuts short included, the error is
2.77/64 symbol RMS with a mean of +0.13/64. The age contributes 2.27/64
RMS, the wander 1.38/64 and the rest 1.15/64. The engine's delay on the
training words reaches ±49/1024 symbol, because the DD taps take up part
of the loop's wander. In seed 3001 the wander has a period of about 1,000
clocks, two superframes, so a delay one superframe old is often of the
other sign. Only seed 3003 keeps every stamp within ±2/64. The error is
therefore not the spread that the budget of the Design Specification,
section 4.5.9, allows, which puts three standard deviations within
16/1024 symbol (one of 0.33/64).
Every stage but the scan matches the model in all seven runs, checked by
hand with ``python3 -m dtmodel.check`` on the records.

The same seven cases were run by hand on commit ``35e27a1``, before the
dispersion was given the fiber's sign, with ``dv/tb/ts_split.py`` applied to
their records outside any make target. There every seed moved the Y row once
before lock, seed 3001 at clock 7,581 with lock at 8,595 and stamps of
+2.28, -0.34, +1.03 and -0.41/64. Over the 35 stamps the error was 1.93/64
RMS (worst 3.97/64), with the age at 1.45/64, the wander at 0.76/64 and the
rest at 1.08/64. The first stamps after the moves had an RMS error of
2.15/64 and a mean of +0.42/64. A step of the move missing from the
equalizer delay, or applied at the wrong training, would put a first stamp
8/64 off, and the age of those stamps was at most 3.00/64. The +2.28/64 of
seed 3001 has an age of 0.19/64 and no wander, and its rest, the timing
phase of the training word alone with the engine's error, lies 34/1024
symbol above the truth. The mean of ``d`` over the superframe before it
would have given +1.12/64. Every stage but the scan matched the model
in all seven runs, across the row move and the recentering move that
followed it. The RTL of dt_eqa, dt_fsync, dt_tr and dt_mimo on that commit
differs from this design's only in the sign of the group-delay constant.

8 Timing and acquisition
========================

8.1 Method
----------

The tests of ``dv/tests/test_top_timing.py``, ``test_top_acq.py``,
``test_top_los.py`` and ``test_top_monitor.py`` run the top level at ``P = 16`` and replay every
stage of each run through the model, the CD scan stage only where the scan
ran. The channel truth comes from the emulator and the ADC model. The
sampling phase of every ADC word is rebuilt from the recorded
``synth_freq``, the clock offset and the ADC model's start time, and the
rebuilt clock must place every training arrival where the ADC model did to
within 10^-3 sample before any phase error is computed. The interpolation
phase error of a dt_tr word is its ``tr_phase``, plus one sample for every
acknowledged recentering toward a later sample, less the offset of the
nearest transmit symbol from its first sample and less the group delay of
the carrier through the CD bank. A timestamp error is the marker's
timestamp less the true arrival of the superframe's training on the time
base. The model of dt_tr forms the determinant and the coherence test of
every block of a stretch after reset, and walks the smoothing, the lock
windows, the loop centre, the held requests and the loop together clock by
clock, because the smoothing reads the centre and the centre reads the
target. The tr stage compares ``tr_lock`` and, at every
acknowledged recentering, the move direction and the seam samples, which the
recorder writes with the acknowledge. A CD scan result may be off by 200 ps/nm, the product's coarse step,
which the Design Specification, section 4.4.9, gives as a residual that the
equalizer takes up.

``eqa_delay`` is not recorded, so the fsync stage forms it from the model
of dt_eqa's delay engine (``dtmodel.eqdet``): the engine runs on the
recorded tap bus at every training word on dt_fsync's output with
``ctl_eq_init`` low, and the delay follows the acknowledged recentering
moves and the ``ctl_eq_init`` pulses as the dt_eqa section, section 4.7.11,
gives. The engine model was written from that section and agrees with the
integer reference of ``test_ctl_dgd_unit.py`` on 400 random tap sets
(checked by hand, outside any make target). The same engine gives the DGD
values that ``test_top_monitor.py`` accepts.

The true arrival is the emulator's transmit time of training symbol 0,
which is the mean arrival of the two principal states at the transmit
carrier, because the emulator delays the states by minus and plus half
the DGD about zero and CD has no group delay at the carrier.
``test_emu_truth.py`` checks this on generated fields with CD, a static
SOP and PDL on other axes than the PMD: the 2x2 response fitted from the
field and the sent symbols gives principal-state delays of -7.493 and
+7.501 ps for 15 ps DGD (-9.991 and +10.001 ps for 20 ps), their mean and
the half phase slope of the response's determinant within 0.02 ps of zero,
and the PDL as the ratio of its singular values, at 0, 3 and 6 dB.

The emulator writes the fiber as ``exp(+j*pi*lambda^2*D*f^2/c)``, the
transfer in the receiver's convention of a baseband ``exp(+j*2*pi*f*t)`` with
FREQ_OFFSET positive for a carrier above the local oscillator, so a positive
``D`` delays the lower frequencies. ``test_emu_truth.py`` (``make test``)
fits the response of a field at -4,000 and +4,000 ps/nm with the carrier
1.5 GHz above the oscillator, taken back to the transmit carrier, and finds
a group delay of 0.012 ps at the carrier and a delay slope within 0.01% of
``-lambda^2*D/c``, with the arrivals unchanged. A test of the CD timing truths
subtracts the shift of the compensated stream at the carrier, which is then
``-lambda^2*D*f_c/c`` toward earlier samples.

The recorder also writes ``eqa_out_power`` at every change, and the RDE
entry test forms it from the recorded dt_mimo words and decides every CMA
exit from it as the sequencer does.

The ADC model takes clock-offset steps, a second field that replaces the
first after a loss of signal (a protection switch) or at a fixed cycle, and
a blend of the two fields along a piecewise-linear weight (Dittany-DSP
verification notes, section 4). The sequencer is followed by reading STATUS continuously, so the
clocks spent in each state are exact to the read period of 3 to 4 clocks.

8.2 Tests
---------

The tests are listed in the following table. A test marked sweep runs only
with ``make sweep``, and the P = 64 acquisition tests run from ``make acq``.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - test
     - stimulus
     - pass condition
   * - ``test_pull_in_at_range_edge``
     - +100 and -100 ppm, loop on, sampling phase 3/8 symbol, 800 ps/nm
     - timing and frame lock, word within 1 ppm of the offset, stages match
   * - ``test_rms_phase_error_loop_80ppm``
     - +80 ppm, loop on, 1,500 ps/nm, +1.5 GHz, 200 kHz
     - RMS interpolation phase error after lock at most 1/50 symbol
   * - ``test_rms_phase_error_requirement_channel``
     - the requirements' penalty channel with its CD scaled to the ``P = 16``
       range (2,000 ps/nm, 15 ps DGD, 500 krad/s SOP, +1.5 GHz, 200 kHz),
       +80 ppm, loop on, Es/N0 10.3 dB, 17 superframes after lock
     - DD throughout, timing lock at the end, RMS interpolation phase error
       of every word from the first valid LLR on, over at least 131,072
       symbol periods and transients included, at most 1/50 symbol, stages
       match
   * - ``test_loop_at_rail_recovers``
     - +-100 ppm with TR_RAIL at 80 ppm, then a step to +-60 ppm
     - lock held at the rail with the phase of the Design Specification,
       section 4.5.8, word within 1 ppm after the step, phase back to zero
   * - ``test_timestamp_at_rail``
     - clean DP-QPSK, CD 0 set, +-100 ppm with TR_RAIL at 80 ppm, loop on,
       synthesizer latency 4 and 16, six superframes after lock
     - smoothed phase at least half the rail phase, every timestamp within
       2/64 symbol, no bit error, stages match
   * - ``test_timestamp_offset_step_onto_rail``
     - clean DP-QPSK, CD 0 set, TR_CFG and EQ_CFG at reset, TIMEOUT4 2,048,
       TIMEOUT11 256, loop on, offset stepped from +-60 to +-100 ppm at clock
       8,000, TR_RAIL at 80 ppm and at reset
     - lock held, no bit error, smoothed phase after the step within 12/1024
       of the rail phase (0 at reset), stages match, every timestamp within
       2/64 symbol
   * - ``test_recentering_each_way_in_lock``
     - 30 ps DGD blended in and out over eight superframes each behind 6 dB
       PDL on the same axes, 45 degrees from the lanes, in lock
     - one recentering each way and no second one, no bit error, one marker
       latency, timestamps next to each move within 2/64 symbol, stages match
   * - ``test_timestamp_across_cd``
     - -2,400 to +2,450 ps/nm, 15 ps DGD, +80 ppm, loop on (two cases in CI,
       three in the sweep)
     - every timestamp within 2/64 symbol, one marker latency
   * - ``test_timestamp_frequency_offset``
     - -2.5, 0, +1.5 and +2.5 GHz at 2,000 ps/nm
     - every timestamp within 2/64 symbol
   * - ``test_timestamp_residual_cd``
     - CD_SET 300 ps/nm away from a 1,500 ps/nm channel, at 1,200 with
       +1.5 GHz and at 1,800 with -2.0 GHz, DP-QPSK at Es/N0 12 dB, no
       clock offset, loop on, six superframes after lock
     - DD throughout, every timestamp after lock within 2/64 symbol of the
       arrival at the transmit carrier, one marker latency, stages other
       than dt_cde match
   * - ``test_offset_step_in_lock``
     - a step of the clock offset in lock, +80 to +40 ppm without DGD and
       +80 to +95 ppm with 15 ps DGD, loop on
     - RMS phase error from 8,000 clocks after the step at most 1/50 symbol,
       word within 1 ppm, no loss of lock, stages match
   * - ``test_loop_enabled_in_lock``
     - lock with the loop open, SYNTH_BASE cancelling +80 ppm and the
       sampling phase on the symbol grid, then the loop closed and
       SYNTH_BASE cleared in lock
     - phase error within 1/8 symbol, RMS over the last four superframes at
       most 1/50 symbol, word within 1 ppm, no loss of lock, stages match
   * - ``test_weak_blocks_hold_phase``
     - one loss of light of 1,536 clocks in lock at +80 ppm with the words
       still arriving, noise on the lanes
     - from ``N`` blocks after the loss to its end every block weak, the
       smoothed phase unchanged and ``synth_freq`` constant while the loop
       is enabled, stages match
   * - ``test_timestamp_dgd_pdl[pdl3]``, ``[pdl6]``
     - 15 ps DGD behind 3 and 6 dB PDL on the same axes, 45 degrees from
       the lanes, 1,300 ps/nm, +80 ppm, loop on
     - every timestamp within 2/64 symbol of the mean arrival of the two
       principal states, one marker latency, stages match
   * - ``test_top_stamp_replace.py::test_timestamp_after_init_in_lock``
     - DP-QPSK at Es/N0 16 dB, 2,000 ps/nm set, a static rotation of
       0.3 rad, loop on, LOL_CFG with the miss and slip counts and SING_EN
       off, EQ_CFG.INIT written after two markers in LOCKED, five
       superframes watched
     - lock held, no marker stamped from a training that enters dt_fsync
       between the pulse and the first training 4 clocks or more after it,
       the model's ``eqa_delay_valid`` low at each such training, the
       marker one superframe after that training stamped, every stamp
       within 2/64 symbol
   * - ``test_top_stamp_replace.py::test_timestamp_after_singular_in_lock``
     - DP-QPSK at Es/N0 18 dB, 700 ps/nm set, +0.5 GHz, LOL_CFG with the
       counts and SING_EN off, a switch in lock at clock 16,512 to 12 dB
       PDL behind a 45 degree rotation, twelve superframes watched
     - a singular firing in LOCKED and lock held, no marker stamped from a
       training between a firing and the first training after its reload
       hold of 1,024 clocks, the model's ``eqa_delay_valid`` low at each,
       the marker one superframe after the last such training stamped,
       every stamp within 2/64 symbol
   * - ``test_top_pair_delay.py::test_pair_first_attempt``
     - five inputs on which CMA leaves the outputs two or three symbols
       apart, on the two polarizations or on one signal, DP-QPSK and
       DP-16QAM, four noise-free with a static rotation and CD set, one on
       the requirements' channel with its CD scaled to 2,000 ps/nm, EQ_CFG
       step of 5
     - a singular reinitialization before FRAME_SRCH, the first attempt
       reaches LOCKED with RETRY_COUNT 0, both outputs on their own
       polarization at one symbol in lock, no bit error (noise-free) or a
       penalty of at most 0.5 dB over three superframes
   * - ``test_timing_lock_across_dgd[dgd0]``, ``[dgd15]``, ``[dgd20]``
     - the requirements' channel scaled to the build with 0, 15 and 20 ps
       DGD, at the DP-QPSK operating point of the linear MMSE reference
     - lock reached, ``tr_lock`` never falls after it, TR_LOCK at the end,
       stages match, penalty recorded
   * - ``test_timestamp_offset_change_between_locks``
     - lock at +80 ppm, loss of light, the clock offset changed to -60 ppm
       in the dark, relock, 15 ps DGD
     - every timestamp of both locks within 2/64 symbol, one marker
       latency, stages match
   * - ``test_two_recentering_moves_same_way``
     - in lock, a blend over 16 superframes into the same field one symbol
       earlier (a two-path channel whose delay moves by one symbol, with a
       band-edge null halfway), Es/N0 20 dB
     - two recentering requests the same way during the ramp, never LOCKED
       without TR_LOCK in STATUS read every 512 clocks, a departure from
       LOCKED only with LOCK_LOST and a cause, stages match
   * - ``test_gap_without_blocks``
     - 400 clocks of ``adc_valid`` low in lock
     - CAUSE LOS, TIMING of the next attempt ends on a lock window judged
       from blocks after the gap, relock, stages match
   * - ``test_timestamp_two_reacquisitions``, ``..._ten_...`` (sweep)
     - losses of light and datapath resets in turn, +80 ppm, 15 ps DGD
     - timestamps within 2/64 symbol and one marker latency over all locks
   * - ``test_acquisition_sequence_p16``
     - two of the eight seeds, CD unknown, signal after a dark start
     - states in order without FAIL, first LLR within the sequencer's bound
   * - ``test_acquisition_time_p64`` (``make acq``)
     - the eight seeds at P = 64
     - first LLR within 24,000 clocks of the signal, states in order
       without FAIL, RETRY_COUNT zero, BER below 1e-4
   * - ``test_protection_switch_to_new_cd``
     - loss of light in mid-superframe, return at -1,900 ps/nm from 1,400
     - abort beat, new scan within 200 ps/nm, LOS cause, no bit error
       after relock, one marker latency before and one after
   * - ``test_negative_cd_scan_iq_swap``
     - +2,100 ps/nm with both polarizations IQ-swapped, CD scanned
     - scan within 200 ps/nm of -2,100, CONJ set, lock
   * - ``test_cd_sign_p16[m1500]``, ``[m1500_conj]``
     - a fiber of -1,500 ps/nm scanned with the loop on, then CD_FIXED with
       CD_SET at -1,500; the second case with both polarizations
       IQ-swapped and the scan alone
     - CDE_RESULT.CD within 200 ps/nm of -1,500 (+1,500 conjugated),
       CD_CHANNEL within 200 ps/nm of -1,500, CONJ as sent, lock with
       CD_SET -1,500 within 24,000 clocks and CD_APPLIED and CD_CHANNEL
       -1,500, BER below 1e-4, stages match
   * - ``test_coarse_offset_edge_locks``
     - +-2.5 and +-2.45 GHz, in DP-QPSK at 12 dB and in DP-16QAM at the
       Es/N0 of a BER of 2e-2
     - lock, FOE_FREQ within 1 MHz, stages match, a BER below 1e-4 in
       DP-QPSK and a penalty of at most 0.8 dB in DP-16QAM
   * - ``test_unmodulated_input_declares_no_frame``
     - a constant point, and a dotting pattern with a clock tone
     - no state past FRAME_SRCH, no quadrant, FSYNC_STAT.FOUND clear
   * - ``test_rde_entry_check_p4`` (``P = 4``)
     - DP-16QAM at Es/N0 16 dB, and a DP-QPSK field with MOD16 set
     - ``eqa_out_power`` equals the model at every change, every CMA exit
       with MOD16 set goes to RDE or FAIL as the power band of the Design
       Specification, section 4.12.3, gives, stages up to dt_eqa match
   * - ``test_sequencer_timeouts``
     - each failing timeout in turn, then changed dwell timeouts
     - STATUS.FAIL_STATE names the state, one retry, dwells as programmed
   * - ``test_timing_timeout_with_loop_open``
     - +200 ppm with the loop open and TIMEOUT3 at 256, then the loop closed
       at +60 ppm
     - FAIL_STATE TIMING on two attempts, 257 clocks in TIMING, one retry
       each, no TR_LOCK and no beat, then lock
   * - ``test_training_miss_loses_lock``
     - a quarter turn 8 symbols before a training, MISS_LIMIT 1, slips off
     - CAUSE MISS alone, one retry, FAIL_STATE kept, abort beat in the clock
       after ``ctl_llr_en`` falls when a superframe is open
   * - ``test_slip_limit_loses_lock``
     - a quarter turn in mid-superframe, SLIP_LIMIT 1, misses off
     - as above with CAUSE SLIP alone
   * - ``test_singularity_in_lock_loses_lock``
     - a switch in lock to 20 dB PDL behind a 45 degree rotation, SING_EN,
       counts off
     - as above with CAUSE SING alone, ``ctl_llr_en`` falls at the firing
   * - ``test_access_after_each_reset``
     - accesses right after the hard reset and the datapath reset
     - no wait state past the first clock, STATUS.DP_RESET follows the release
   * - ``test_first_word_after_hard_reset_p4`` (``P = 4``)
     - rst_n low for four clocks in mid-run, STATUS read in the clock of
       the release
     - STATUS 0x00000010 in the first clock with ``pready`` high, and the
       first FE_POWER that of the 16 ADC words from that clock on
   * - ``test_garbled_training_counts_one_miss_p4`` (``P = 4``)
     - clean DP-QPSK with both loss-of-lock counts off, in lock one
       training and later two in a row sent off the pilot grid as random
       points
     - FSYNC_STAT.MISS steps 0, 1, 3, and frame lock and LOCKED are held
   * - ``test_pilot_monitors_and_channel_figures``
     - Es/N0 9 dB, -1,700 ps/nm scanned, 10 ps DGD, +1.2 GHz
     - NOISE_VAR, SNR and PILOT_ERR equal the model on the recorded pilots,
       CD_CHANNEL and FREQ_OFFSET near the channel
   * - ``test_snapshot_capture_and_read``
     - a tr capture in lock, a read and a START during it
     - every entry equals the tr record, the read is refused
   * - ``test_snapshot_across_datapath_reset_p4`` (``P = 4``)
     - an fe capture that runs through a datapath reset of 40 clocks
     - every entry equals the fe record with the words of the capture hold
       (Design Specification, section 4.12.4) left out, the hold holds fe
       words and the reset asserts within it

8.3 Results
-----------

``test_cd_sign_p16`` (``make test``) passes on the design with the fiber's
sign and the tone-matrix metric, every stage matching the model. The fiber
of -1,500 ps/nm scans at -1,580 ps/nm with CD_CHANNEL -1,580, and CD_SET at
-1,500 locks 8,156 clocks after the restart with no retry. Conjugated, the
scan gives +1,615 with CONJ set and CD_CHANNEL -1,615. On the design before
the change the same cases scanned at +1,595 and -1,505, and CD_SET at
-1,500 found no lock in 24,000 clocks.

The tests were run once at ``P = 16`` on the design with the timing-loop,
timestamp, sequencer, monitor and frame-search changes together. The
figures are given in the following table. A run listed as not run was not
made before this revision of the plan.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - test
     - figure
     - result
   * - ``test_pull_in_at_range_edge[plus100]``, ``[minus100]``
     - with the revised gears ``[plus100]`` word mean -429,979 for -429,497
       (std 1,145), RMS phase error 3.45/1024 symbol, every stage matching
       the model. Word mean -432,924 (std 2,763), RMS 4.38/1024 with the
       reworked gears. With the earlier gear
       -432,533 (std 3,508) and +432,351 for +429,497 (std 68,252), RMS 6.63
       and 15.1/1024
     - pass
   * - ``test_rms_phase_error_loop_80ppm``
     - RMS phase error 3.40/1024 symbol (limit 20.5), mean -1.00, worst 8.3
       with the revised gears, every stage matching the model, and 3.79,
       -1.48 and 9.8 with the reworked gears, every stage matching the model (7.71, -0.27
       and 23.6 with the earlier tracking gear, 17.0, -0.5 and 68.9 before it)
     - pass
   * - ``test_rms_phase_error_requirement_channel``
     - RMS phase error 22.53/1024 symbol (limit 20.5), mean -16.26, worst
       53.6 over 2,581 words in DD with the revised gears, lock held, every
       stage but cde matching the model in a replay of the record after the
       failed check. RMS
       29.73/1024, mean -19.24, worst 65.9 with the reworked gears, lock held, every
       stage matching the model. The error is a swing to -54/1024 over some
       3,000 clocks after the change of gear, with a standard deviation of 3
       to 10/1024 within every 256 clocks. With
       the earlier tracking gear 70.07/1024 over 2,504 words, then timing
       lock lost (STATUS 0x00200025)
     - fail (expected)
   * - ``test_loop_at_rail_recovers[plus100]``, ``[minus100]``
     - with the revised gears, phase at the rail +34.1 and -34.1/1024 symbol,
       word after the step 1,727 and 761 from the new offset, phase after
       0.0 and 0.3, settled 2,275 and 2,357 clocks after the step, every
       stage matching the model (34.1 given by section 4.5.8). With the
       reworked gears the word was 8,928 and 4,086 off (limit 4,295) and the
       phase after -13.6 and +8.5 (limit 8), because the tracking gear rose
       about 1,100 clocks after the step from an integrator average taken
       while the integrator was still leaving the rail. With the earlier
       gear 1,724 and 755, phase after 0.0 and 0.3
     - pass
   * - ``test_recentering_each_way_in_lock``
     - one request each way (direction 0 at cycle 31,147, 1 at 49,128) with
       the seam path, no bit error over 3,370,072 bits, marker latency 73
       clocks throughout, timestamps -5.33 and -4.22, then +8.16 and
       +8.25/64 symbol either side of the moves and up to 31.2/64 while the
       taps settle, every stage matches the model
     - fail (expected)
   * - ``test_timestamp_across_cd[p2450]``
     - errors -0.09, +0.81, +1.12 and +1.47/64 symbol with the revised gears,
       latency 73 clocks
     - pass
   * - ``test_timestamp_across_cd[m2400]``
     - errors -3.39, +6.72, +0.12 and -0.41/64 symbol with the revised gears,
       because the tracking gear starts 1,054 clocks after frame lock and
       the first two stamps fall in the acquisition gear (section 8.4).
       Errors +3.53, +3.41, +3.09, +2.41 and, at ``[p2450]``, -2.09, -1.70,
       -0.11, +1.06/64 symbol with the reworked gears, timing lock held, latency 73
       clocks. With the earlier tracking gear -4.73 and +6.06/64, then timing
       lock lost (STATUS 0x00200065), and +0.25, -3.92, -1.97, +5.38/64
     - fail (expected)
   * - ``test_timestamp_frequency_offset[m2p5]``, ``[zero]``
     - ``[zero]`` +0.91, -0.28 and +0.62/64 symbol with the revised gears.
       Worst errors 1.25 (before the tracking gear) and 0.78/64 symbol (with
       the earlier tracking gear), marker latency 73 clocks
     - pass
   * - ``test_timestamp_frequency_offset[p2p5]``
     - stamps -0.41, +0.38 and +0.34/64 symbol with the revised gears, and
       +0.88, +0.97 and +1.31/64 symbol with the reworked gears
       (-0.20, +2.03 and +1.09 with the earlier tracking gear), marker
       latency 72 clocks
     - pass
   * - ``test_timestamp_two_reacquisitions``
     - with the revised gears errors mean -1.39, std 2.05, worst -5.55/64
       symbol at the first stamp of the second lock, latency 73 clocks in
       all three locks. With the reworked gears errors mean -0.73, std 0.98, worst -2.39/64
       symbol over 7 stamps (-2.39 and -1.78 in the third lock), marker
       latency 73 clocks in all three locks. With the earlier gear mean
       -0.19, std 0.96, worst 1.73
     - fail
   * - ``test_timestamp_ten_reacquisitions`` (sweep)
     - errors mean -0.63, std 1.92, worst 4.80/64 symbol over 27 stamps in
       eleven locks, marker latency 73 clocks in every lock, 88 s of
       simulation for 109,600 clocks
     - fail (expected)
   * - ``test_tracking_reentry_after_offset_step[step40]``
     - with the revised gears the tracking gear ends once at 16,709 and
       starts again at 22,897 from 0.14 ppm below the new offset, RMS phase
       error 4.27/1024 symbol from 24,000 (mean -0.13, worst 11.3) and
       28.18/1024 over the whole run after the step, word 40.07 ppm. Before
       the fix the gear ended 11 times and started from stale averages 35.6
       down to 11.1 ppm off, RMS 48.97/1024 from 24,000
     - pass
   * - ``test_tracking_reentry_after_offset_step[dgd15]``
     - the gear ends once at 17,326 and starts again at 23,557 from 0.29 ppm
       off, RMS 9.33/1024 from 24,000 (worst 24.3) and 28.31/1024 over the
       20,000 clocks after the step, word 94.93 ppm. Before the fix the gear
       ended 4 times and started 13.6 to 8.7 ppm off, RMS 16.83 and 30.05
     - pass
   * - ``test_loop_enabled_in_tracking_gear``
     - rule 1 ends the gear 3 clocks after the enable at 8,849, peak phase
       error 63.8/1024 symbol, RMS 4.56/1024 over the last four
       superframes, word 79.94 ppm, lock held. Before the fix the phase
       lagged 259.8/1024 and timing lock was lost
     - pass
   * - ``test_weak_blocks_hold_phase``
     - 1 weak block in 24 bursts of lost light, because the CORDIC output of
       the noise blocks is 651 to 8,287 against the limit of 256, so the
       phase moves 2.82/1024 symbol RMS across a burst against 2.10 across a
       quiet stretch, RMS 4.32/1024, lock held, every stage but cde matching
       the model
     - fail (expected)
   * - ``test_gap_without_blocks``
     - 13 blocks from the pipeline after ``adc_valid`` falls and none after,
       ``tr_lock`` 1 through the gap, CAUSE LOS, TIMING of the next attempt
       left at 9,241 on the window judged at 9,212 from blocks after the
       gap, relock
     - pass
   * - ``test_rde_entry_check_p4[qam16]``, ``[qpsk]``
     - CMA exit at 4,358 clocks for TIMEOUT4 4,096, to RDE at a power of
       12,259 against ``R2`` 16,170 (1.001 of the mean) and to FAIL at
       16,008 against 16,562 (1.276), every change of ``eqa_out_power``
       equal to the model
     - pass
   * - ``test_acquisition_sequence_p16[cd_m6800]``, ``[cd_p4400]``
     - ``[cd_m6800]`` again 10,273 clocks with the revised gears, every
       stage but cde matching the model. 10,273 and 10,270 clocks from signal to the first LLR (FLUSH 220,
       CD_SCAN 2,076, CD_LOAD 56, CMA 4,096, FRAME_SRCH 1,246, COARSE 530,
       PLL 512, DD 512, FRAME_LOCK 1,008 in the first), scans -1,495 for
       -1,700 and 1,100 for 1,100
     - pass
   * - ``test_protection_switch_to_new_cd``
     - scans 1,530 for 1,400 and -1,650 for -1,900 ps/nm, no bit error
       after relock, latency 73 clocks before and after
     - fail (expected)
   * - ``test_negative_cd_scan_iq_swap``, ``test_coarse_offset_edge_locks[p2p50]``
     - lock with the scan's sign right, and at +2.5 GHz
     - pass
   * - ``test_access_after_each_reset``, ``test_snapshot_capture_and_read``
     - every access as specified, all 1,024 entries equal the tr record
     - pass
   * - ``test_sequencer_timeouts``
     - CD_SCAN, CD_LOAD, FRAME_SRCH, COARSE, PLL and FRAME_LOCK fail with
       their state in FAIL_STATE, dwells FLUSH 302, CMA 2,002 and DD 700
       clocks for 300, 2,000 and 700, CARRIER 2 clocks
     - pass
   * - ``test_timing_timeout_with_loop_open``
     - FAIL_STATE TIMING twice after 258 and 256 clocks in TIMING (TIMEOUT3
       256), RETRY_COUNT 1 and 2, no TR_LOCK and no beat with the loop
       open, lock 8,470 clocks after the loop was closed with RETRY_COUNT 7
     - pass
   * - ``test_training_miss_loses_lock``
     - CAUSE MISS alone, ``ctl_llr_en`` low 70 clocks after the ADC word of
       the turn, RETRY_COUNT 0 to 1, FAIL_STATE 0 kept, no superframe open at
       the fall and no beat until the next marker
     - pass
   * - ``test_slip_limit_loses_lock``
     - CAUSE SLIP alone, CPR_SLIPS 2, RETRY_COUNT 0 to 1, abort beat in the
       clock after ``ctl_llr_en`` fell
     - pass
   * - ``test_singularity_in_lock_loses_lock``
     - the squared correlation of the rows peaked at 0.36 within 5,120
       clocks (0.65 with 12 dB PDL), below 3/4, no firing, lock held
     - fail (expected)
   * - ``test_unmodulated_input_declares_no_frame[dotting]``, ``[constant]``
     - FRAME_SRCH times out on every attempt, no quadrant, FOUND clear
     - pass
   * - ``test_pilot_monitors_and_channel_figures``
     - NOISE_VAR, PILOT_ERR, SNR and DGD equal the model on every read, SNR
       7.9 to 9.3 dB at an Es/N0 of 9 dB, DGD 172/1024 symbol for a channel
       of 262 (10 ps), FREQ_OFFSET 1,199,107 kHz for 1.2 GHz
     - pass
   * - ``test_qpsk_cd_fixed_p16`` (existing)
     - every stage matches except cde, which a fixed CD does not start, BER
       1.10e-3 for 7.83e-4 in theory (0.28 dB)
     - pass

The rows of the recentering test, the two and ten re-acquisitions, the
TIMING timeout and the MISS and SLIP causes were measured one test at a time with
the ``pytest`` command of ``make test`` (``make sweep`` for the ten
re-acquisitions) on the design with the tracking gear of the Design
Specification, section 4.5.9, where ``test_rms_phase_error_loop_80ppm``
gave 7.71/1024 symbol with every stage matching the model. The
singularity row was measured on the design before the gear. The rows of
``test_rms_phase_error_loop_80ppm``, ``test_timestamp_across_cd``,
``test_timestamp_two_reacquisitions``, ``test_loop_at_rail_recovers``,
``test_pull_in_at_range_edge[plus100]`` and ``test_qpsk_cd_fixed_p16`` were
measured on the design whose tracking gear
ends only after 256 far values in a row, with every stage except cde
matching the model. The other rows that name the gear were measured while
a single far value ended it, and the ``[minus100]`` pull-in figures were
measured before the gear. The centroid of the recentering run settles
slowly, so the requests came about 6,000
clocks after the DGD stopped growing and 18,000 clocks after it was gone.
The bit errors are those of the seam of section 4.7.9 in DD mode. This
run was the first with a recentering in lock, and it showed two faults of
the model, which read no direction with ``eqa_shift_req`` and decided
requests only in CMA and RDE. Both were fixed before the stages were
compared. The
steps of the timestamp across each move were 0.1 and 1.0/64 symbol, so
the move itself does not disturb it.

The rows that name the reworked gears or the seam path
(``test_rms_phase_error_requirement_channel``,
``test_rms_phase_error_loop_80ppm``, ``test_recentering_each_way_in_lock``,
``test_timestamp_across_cd``, ``test_timestamp_frequency_offset[p2p5]``,
``test_timestamp_two_reacquisitions``, ``test_loop_at_rail_recovers`` and
``test_pull_in_at_range_edge[plus100]``)
were measured one test at a time with the ``pytest`` command of
``make test`` on the design with the gears of the Design
Specification, section 4.5.9, the 16-block weak rule of section 4.5.6 and
the seam of section 4.6.5, with the model following the same text. The
recentering run matched the model in every stage but cde, with ``tr_lock``,
the move directions and the seam samples compared. Its timestamps stay
within 1.3/64 symbol while the channel holds still and follow the
centroid of the taps, which moves to about -520/1024 symbol during the DGD
and takes some 25,000 clocks to come back after it. The timing phase stays
within about 25/1024 symbol of zero outside the ramps, because the loop
steers the ADC clock onto the tone, so the timestamp carries the lag of the
taps. The steps of the timestamp across the two moves were 1.1 and
0.1/64 symbol.

The rows of the re-entry, loop-enable, weak-block, gap and RDE entry tests
and the first figures of ``test_rms_phase_error_loop_80ppm`` were measured
one test at a time with the ``pytest`` command of ``make test`` on the
design with the revised gears, that is the fixes of the Design Review,
section 7, and the start of the tracking gear from two agreeing windows
(Design Specification, sections 4.5.8 and 4.5.9), with the model following
the same text. Their figures marked before the fix come from the design
before those changes, whose records the earlier model matches word for
word.

The marker latency of ``test_timestamp_frequency_offset[p2p5]`` (``make
test``) is 72 clocks against 73 at ``[zero]`` on the design with the
earlier tracking gear, and again 72 with the reworked gears, although every stage from dt_fsync to the
sink has the same latency in both runs. Its arrivals lie 0.06 to 0.13
sample after the start of an ADC word, against 30.0 samples into one at
``[zero]``. Counted in samples, from the arrival to the marker word and
start lane, the latency is 2,303.9 against 2,306.0 samples, and the
difference is the carrier's delay through the CD bank (2.05 samples at
+2.5 GHz and 2,000 ps/nm) and 0.09 sample of timing phase. That delay moves
the compensated training start into the ADC word before the arrival, so
the count in clocks drops by one. The test reports where each arrival lies
in its word.

The P = 64 acquisition figures of ``make acq`` are given in section 10.4.
The other parameter cases (``minus100``, the CD and offset cases not named
above, ``m2p50``, ``p2p45``, ``m2p45``) were not run.

8.4 Split of the timestamp error
--------------------------------

``test_timestamp_across_cd`` splits the error of every stamp, in 1/1024
symbol, into the terms of the timestamp formula of the Design
Specification, section 4.8.7, each taken against the emulator's truth over
the superframe that the stamp averages. The timing term is the mean of
``tr_phase`` less the sampling phase rebuilt from the ADC model, and the
centroid term is minus the mean ``eqa_centroid`` that the formula reads.
The group-delay term is ``g`` less the carrier's true delay through the CD
bank. The averaging term is the mean true sampling phase over the
superframe less the true phase of the training word, which the average of
the formula turns into an error when the loop moves the sampling phase
within a superframe. What is left is the rounding of the stamp to 1/64
symbol, at most 8/1024. The split of the two CI cases on the design before
the fixes of the Design Review, section 7, is given in the following
table, one line per stamp in time order.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - case
     - stamp
     - timing
     - centroid
     - group delay
     - averaging
     - rounding
   * - ``[m2400]``
     - +56.5, +54.3, +49.3, +38.3
     - +11.8, +9.2, +17.0, +18.6
     - +37.0, +28.3, +19.1, +10.5
     - +0.8, -0.2, +0.8, -0.2
     - 0.0, +14.6, +12.8, +9.4
     - +7.0, +2.4, -0.4, +0.1
   * - ``[p2450]``
     - -33.4, -27.3, -1.8, +16.8
     - -34.2, -17.2, +0.3, +8.8
     - -1.0, +4.2, +6.1, +5.9
     - -0.2, -0.2, -0.2, -0.2
     - 0.0, -10.7, -1.6, +2.8
     - +2.0, -3.4, -6.5, -0.6

The group-delay term is exact to within one unit. At -2,400 ps/nm most of
the error is the centroid term, because the tap-energy centroid sits at
-37/1024 symbol at the first stamp after lock and settles toward zero by
about 9/1024 per superframe, while the applied phase is only 12/1024 off,
so the centroid is not the delay of the equalizer while its taps settle.
At +2,450 ps/nm the first stamps carry the loop's own error after the
change of gear (-34.2 and -17.2/1024). The first stamp after lock uses the
training word's own phase and carries no averaging term.

The same split on the revised gears is given in the following table. At
+2,450 ps/nm every stamp is within 1.5/64 symbol. At -2,400 ps/nm the
tracking gear starts at 8,879, after the first two stamps, and the
acquisition gear moves the sampling phase by about 114/1024 symbol within
the superframe of the second stamp, which the average of the formula turns
into an error of 6.72/64.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - case
     - stamp
     - timing
     - centroid
     - group delay
     - averaging
     - rounding
   * - ``[m2400]``
     - -54.3, +107.4, +2.2, -6.4
     - -70.4, -22.5, +4.7, -9.6
     - +11.0, +16.9, +10.7, +12.0
     - +0.8, -0.2, +0.8, -0.2
     - 0.0, +113.8, -18.7, -11.7
     - +4.3, -0.7, +4.8, +3.1
   * - ``[p2450]``
     - -1.6, +12.9, +17.8, +23.5
     - -12.3, +1.9, +13.0, +17.5
     - +7.0, +6.2, +1.9, -1.2
     - -0.2, -0.2, -0.2, -0.2
     - 0.0, +0.2, +3.2, +3.7
     - +4.0, +4.9, -0.1, +3.7

The equalizer term of the stamp is now the determinant delay of the dt_eqa
section (section 4.7.11 of the Design Specification) in place of the tap
centroid. Three timing tests were run
with it on the earlier dt_tr, each compared with a model that still had the
centroid, so the fsync stage did not match: ``test_timestamp_across_cd[p2450]``
gave worst 1.81/64 symbol (mean 1.08, standard deviation 0.72, passing),
``test_timestamp_two_reacquisitions`` worst -2.38/64 (mean -1.11, standard
deviation 0.78 over 7 stamps, still an expected failure) and
``test_recentering_each_way_in_lock`` -8.98 and +8.12/64 during the delay
blends (still an expected failure). The split of this section was not
redone for the new term.

8.5 Split of the RMS phase error
--------------------------------

``make tr-split`` runs ``test_rms_phase_error_requirement_channel`` and
splits the error of the applied phase over the words that the test
measures into four terms, each in 1/1024 symbol. The detector error of a
block is the measured phase of the fixed-point model of dt_tr on the
recorded compensated bins less the true sampling phase of the block's
words. Its mean over the measured stretch is the detector bias and the
rest is the detector noise. The loop term is the true phase passed through
the same smoothing, with the gear of each block from the model, less the
true phase of each word, which holds the loop's lag and the transients of
a change of gear. Each term is read for every word as the applied phase
is, and what is left is the rounding of ``u``, the wrap of the detector
error and any clamp. The interpolator's own delay error, which the
applied phase does not show, is taken from the floating-point cubic
Lagrange response on the root-raised-cosine spectrum at the ``mu`` of each
word. The split of the run on the design with the summed tone and two
gears, made with the split's option ``--design summed``, is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - term
     - RMS
     - mean
   * - detector noise
     - 12.66
     - -4.98
   * - detector bias
     - 3.93
     - -3.93
   * - loop lag and gear transients
     - 5.01
     - -3.10
   * - rest (rounding, detector wrap, clamp)
     - 6.01
     - -4.25
   * - total, 2,581 words from frame lock
     - 22.53
     - -16.26
   * - interpolator delay (not in the total)
     - 1.61
     -

The summed tone's error per block was 216/1024 symbol RMS on this channel,
and the determinant's, formed in floating point from the same recorded
bins, was 118.7/1024 with a mean of -0.6. All 2,581 measured words lie in
the first 4,096 clocks after the change to the tracking gear at clock
6,760, so the loop term is a gear transient, and the slow part of the
detector noise, which the tracking gear's long time constant turns into a
wander, shows as a mean of -5 over so short a stretch. The terms add
mostly through their means. Detector noise is the largest term, so the
redesign of the Design Specification, section 4.5, replaces the summed
tone by the determinant, which halves the block noise on this channel and
does not fade with DGD, and drops the second gear, whose change was the
source of the loop term. Note that the test measures 41,296 symbols, fewer
than the 131,072 of the requirements.

``make tr-wander`` looks for the error above the loop twin in the records
of ``test_rms_phase_error_loop_80ppm``. It takes the fixed-point model's
measured phase of every block on the recorded bins against the true phase
of the block's words, as the split above does, and the true sampling phase
of every measured word. Its figures from lock at clock 7,807 are given in
the following table, in 1/1024 symbol, for the current design and for the
design with the tracking gear of section 8.8. The last column is white
noise of the same power.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - figure
     - current
     - tracking gear
     - white noise
   * - applied phase error, 2,580 words
     - 18.10
     - 21.54
     -
   * - detector error per block, 2,608 blocks, none weak
     - 103.49
     - 103.78
     -
   * - detector bias
     - -2.25
     - -2.16
     -
   * - mean of 8 blocks
     - 38.31
     - 38.31
     - 36.6
   * - mean of 32 blocks
     - 17.03
     - 19.08
     - 18.3
   * - mean of 128 blocks
     - 9.46
     - 9.26
     - 9.2
   * - mean of 512 blocks
     - 6.54
     - 6.99
     - 4.6
   * - true phase about its linear trend
     - 16.04
     - 16.49
     -
   * - true phase about its 256-word mean
     - 3.32
     - 1.32
     -
   * - true phase about its 1,024-word mean
     - 14.97
     - 10.64
     -

The detector error is close to white up to 128 blocks and no block after
lock is weak, so neither the detector nor the weak blocks carry the excess
on this run. The true sampling phase, which only the loop moves once the
offset is taken up, wanders by about 16/1024 RMS about its trend, most of
it slower than 256 words, and the smoothing follows such a wander with its
lag. The loop twin of the Design Specification, section 4.5.9, fed with
white block errors of the same power over the same number of words, was
run outside any make target. At the reset gains it gave a wander of
8.9/1024 and an applied error of 14.1/1024, and switched to the tracking
gear at lock 5.6/1024 and 8.7/1024. The excess over the twin thus lies in a
slow wander of the true phase about twice (current design) to three times
(tracking gear) that of the twin. Its cause was not found. A
floating-point replay of the smoothing on the same blocks did not
reproduce the built applied phase (13.3/1024 RMS apart on the run with the
gear), so no split into noise, lag and rest is given for these runs.

8.6 Meeting points of the interface
-----------------------------------

Wherever two requests can meet on one register, one memory or the output
stream, the Interface Specification gives the outcome or states that the
order is free. Each such point is listed in the following table with the
test that holds it, at ``P = 4`` with the superframe of 256 unless the test
file says otherwise. Expected values come from the rule as written and from
the recorded streams, never from a read of the same register.

A script of the top-level testbench cannot place a slip correction, a loss
of lock or the first clock of FLUSH on a chosen clock, so three points are
tested on dt_ctl alone (``test_ctl_unit.py``, harness
``dv/unit/ctl/tb_ctl.sv`` with the bound checker of the unit, ``P = 4``),
and the soft reset during a capture is tested there as well. The harness
drives APB and the unit inputs from a file, one line per clock, and records
APB read data, ``ctl_eq_init`` and ``ctl_llr_en`` in the same clock, so both
requests are placed on exactly the clocks that the test names. Each of the
three tests moves one request across the other from two clocks before to
two clocks after the meeting clock.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - meeting point
     - outcome (Interface Specification)
     - test
   * - W1C write of IRQ_STATUS.DROP against a drop
     - the bit stays set (section 4.4)
     - ``test_top_meeting.py::test_drop_meets_clearing_writes_p4``, a sweep
       of 64 writes across four training gaps with ``tready`` low, each read
       held to the drops counted from the write's clock to the clock before
       the read, a drop being counted in the clock after its beat
   * - write of DROP_COUNT against a drop
     - the drop is counted after the clear (section 4.5)
     - the same test, with the count read two clocks after each write
   * - read of TS_LO against a new timestamp
     - a whole stamp, old or new (section 4.5)
     - the same test, with reads every two clocks on both clock parities
       across six stamps, each read an exact recorded stamp and the new one
       seen 2 or 3 clocks after ``fsync_ts_valid``
   * - write of CPR_SLIPS against a slip correction
     - the correction is counted after the clear (section 4.5)
     - ``test_ctl_unit.py::test_slip_meets_clearing_write``, eight writes
       with an increase of ``cpr_slip_count`` of 1 or 3 placed from two
       clocks before the write's clock to two after, every read held to the
       counting rule of the dt_ctl section
   * - write of CD_SET as FLUSH ends
     - loaded only if it completes before the last clock of FLUSH
       (section 4.5)
     - ``test_top_meeting.py::test_cd_set_write_as_flush_ends_p4``, six
       attempts that move the write across the transition
   * - TIMEOUTn lowered during its state
     - the state ends within three clocks (section 4.5)
     - ``test_top_meeting.py::test_timeout_lowered_during_state_p4``
   * - CTRL.RUN rising against a RETRY_COUNT, FAIL_STATE or CAUSE update
     - cannot meet, because the sequencer is in IDLE (section 4.5)
     - none needed
   * - write of EQ_CFG.INIT against the reload of FLUSH
     - order free (section 4.5)
     - ``test_ctl_unit.py::test_init_write_meets_flush``, the INIT pulse
       placed 6, 2 and 1 clocks before the first clock of FLUSH, on it and
       1, 2 and 6 clocks after, with FLUSH entered from TIMING by a loss of
       signal, and ``test_eq_unit.py::test_init_pulses_back_to_back`` for
       the two pulses on successive clocks at dt_eqa
   * - read of the snapshot window during a capture, and as it ends
     - ``pslverr`` and zero data while BUSY, then the entry (section 4.8)
     - ``test_top_monitor.py::test_snapshot_capture_and_read`` during the
       capture, ``test_top_meeting.py::test_snapshot_end_meets_read_and_start_p4``
       as it ends
   * - write of SNAP_CTRL during a capture, and as it ends
     - ignored during it, either outcome as BUSY clears (section 4.8)
     - the same two tests
   * - soft reset against an open superframe
     - abort beat before the datapath reset (sections 2.4 and 3)
     - ``test_top_review.py::test_dp_reset_closes_open_superframe``,
       ``test_top_reset.py::test_dp_reset_mid_traffic``
   * - clear of CTRL.DP_RESET before the datapath reset is asserted
     - the reset is cancelled (section 3)
     - ``test_top_meeting.py::test_dp_reset_cleared_in_handshake_p4``
   * - soft reset during a capture
     - the capture goes on (section 3)
     - ``test_ctl_unit.py::test_soft_reset_during_capture``, with the harness
       driving ``dp_rst_n`` and stopping the fe stream as the receiver
       does
   * - hard reset during an APB transfer
     - the transfer completes after the release against reset values
       (section 3)
     - ``test_top_meeting.py::test_hard_reset_meets_transfer_and_capture_p4``
   * - hard reset against an open superframe
     - no closing beat (section 3)
     - ``test_top_reset.py::test_hard_reset_mid_traffic``
   * - hard reset during a capture
     - the capture stops and SNAP_STATUS reads zero (section 3)
     - ``test_top_meeting.py::test_hard_reset_meets_transfer_and_capture_p4``
   * - access in the first clock after each reset
     - completes (section 3)
     - ``test_top_acq.py::test_access_after_each_reset``,
       ``test_top_reset.py::test_hard_reset_mid_traffic``
   * - mode-change write against a loss of lock in the same clock
     - the mode change, in force from the clock after its write, wins, with
       no LOCK_LOST, no cause and no retry (section 4.2)
     - ``test_ctl_unit.py::test_mode_change_meets_loss_of_lock``, for timing
       lock lost, a singular firing and loss of signal in LOCKED, each
       placed from two clocks before the mode change to two after
   * - a miss of the training whose stamp enters LOCKED, made before the
       stamp
     - counted against MISS_LIMIT, so that the limit, 255 included, is
       reached (Design Specification, section 4.12.3)
     - ``test_ctl_unit.py::test_stamp_training_miss_counts``, at limits of
       2, 3 and 255
   * - mode change or stop against an open superframe
     - abort beat (section 2.4)
     - ``test_top_meeting.py::test_mode_change_and_stop_close_superframe_p4``,
       and ``test_top_los.py::test_loss_of_signal_at_word_60`` for a loss
       of lock

The seven tests of ``test_top_meeting.py`` were run at ``P = 4`` on the
design of this revision, and all pass. In the CD_SET sweep the writes that
completed one clock before CD_LOAD (attempts 0 and 4) were not loaded and
the four earlier ones were. The lowered TIMEOUT4 ended CMA two clocks after
the write. The cancelled soft reset never raised ``ctl_dp_reset`` and
FLUSH began two clocks after the clearing write. Four reads of the window
across the end of the capture were refused and the next six returned the
stored entry. Of eight START writes every two clocks across the end of the
next capture, the fifth began a new capture and the others were ignored.
The mode-change and stop writes each gave their abort beat two clocks
after the write. In the drop sweep every read matched the rule with the
drop counted one clock after its beat, two writes met a drop counted in
their own clock alone, and TS_LO showed each new stamp 2 or 3 clocks after
``fsync_ts_valid`` by the parity of the reads.

The six tests of ``test_ctl_unit.py``, which run in ``make test``, were
run on the design of this revision, and all pass in about 4 seconds after a
harness build of under 30 seconds. Every one of the 18 CPR_SLIPS reads matched the counting rule.
After each write the register read 0 when the increase came one or two
clocks before the write's clock and the increase itself (1, or 3 in the
second case) when it came in that clock or later, and a write without byte
strobes cleared it as well. A decrease of ``cpr_slip_count`` in the clock
of a write added nothing. For each of the three causes, a loss of lock one
or two clocks before the mode change set LOCK_LOST, one retry and its own
cause bit, and a loss in the clock of the mode change or after it set none
of them. ``ctl_llr_en`` fell in the clock of the first event and
``ctl_eq_init`` marked the first clock of FLUSH in the next one. The test was
first written with the write's own clock as the meeting clock, and there a
loss of timing lock was counted as a loss of lock, with the mode change
acting one clock later. The Interface Specification did not say in which
clock a mode change takes effect. Section 4.2 now places it in the clock
after the write, in which CTRL first holds the new value, as the APB timing
of the dt_ctl section gives for every register write. That clock also
agrees with the abort beat two clocks after the write measured above. In
the INIT sweep every case pulsed ``ctl_eq_init`` in the clock after the
write and in the first clock of FLUSH, once when the two fell together, with
no other pulse within ten clocks, and STATUS read FLUSH four clocks after
the loss of signal. At dt_eqa (``P = 8``), two pulses on successive clocks
each put the spike on the bus in the next clock, and the taps and error
power then matched the model replayed with both pulses clock for clock. The
capture of the fe stream ran from clock 11 to 1,375
with 391 entries before the soft reset. SNAP_STATUS read BUSY during the
reset (with STATUS.DP_RESET set) and after it, and all 1,024 entries held
the valid words presented while BUSY was set, in order, with none written
during the reset. DONE and IRQ_STATUS.SNAP_DONE were set at the end.

The hold of the equalizer delay after a singular reload (Design Review,
row 66) is tested on dt_eqa alone, because the hold lasts 16,384 symbols
and the top-level scripts cannot make a firing on demand.
``test_eq_unit.py::test_delay_held_after_singular_reload`` (``make test``)
loads nearly
parallel rows at ``P = 8``, takes a training into the delay while the mode
is 0, and lets CMA fire the detector at clock 120. The delay before the
reload was -294/1024 symbol. Four trainings in the hold, from 2 to 2,032
clocks after the firing, met reloaded taps whose engine delay is 0, and
``eqa_delay`` kept -294. The training 60 clocks after the hold brought 0.
The expected values come from the integer engine reference of the dt_eqa
section. The same harness showed that ``eqa_delay`` took a training's
result 55 clocks after the training word, one clock later than the 37 + 17
clocks that the dt_eqa section states, because the engine registered its
slope stage into its output. The engine now sums tap 0 straight from the
bus in its start clock (Design Specification, section 4.7.11), and
``test_eq_unit.py::test_delay_arrival_after_training`` (``make test``)
passes with the delay on ``eqa_delay`` 54 clocks after the training word.
The engine harness of ``test_ctl_dgd_unit.py::test_engine_matches_reference``
had counted from the clock after the start, so it passed the late results
as 36 and 82 clocks. It now counts from the start clock, and the engine
meets 36 and 82. The hold test still leaves one clock on either side of
each arrival unchecked.

8.7 Results on the determinant clock tone
-----------------------------------------

The tests below were run once at ``P = 16`` on the design with the
determinant clock tone of dt_tr, the out-of-band DD leak and the delay
engine of dt_eqa, and the carrier changes of the same round, each built
from the integration of those branches. The model replays of the runs were
made with every stage but the CD scan. The figures are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - test
     - figure
     - result
   * - ``test_rms_phase_error_requirement_channel``
     - timing lock lost twice (CAUSE TR), because 11,191 of the 22,855
       blocks are weak: the coherence of the determinant over 64 blocks on
       the recorded bins lies between 0.28 and 0.62 (median about 0.47)
       against the threshold of 7/16. RMS phase error 240.3/1024 symbol
       (mean 72.9) over the 1,036 words from the first LLR to the loss of
       DD, with the error wrapped to a symbol; the tr stage matches the
       model
     - fail (expected)
   * - ``test_weak_blocks_hold_phase``
     - first weak block 102 clocks after the loss of light, then 1,411
       blocks up to the return of the light, none strong, smoothed phase
       unchanged. The sequencer disabled the loop 93 clocks after the loss,
       so no word was sent with the loop on in the dark and the check of
       ``synth_freq`` held nothing. The run failed on a first version of
       the test whose dark stretch reached 45 clocks past the return of the
       light, and the figures are from that record with the corrected
       stretch, every stage matching the model; the test as committed has
       not run whole
     - pass on the record
   * - ``test_timestamp_dgd_pdl[pdl6]``
     - stamps -0.81, +1.94, -2.92 and +1.97/64 symbol, marker latency 73,
       every stage matching the model
     - fail (expected)
   * - ``test_timing_lock_across_dgd[dgd20]``
     - ``tr_lock`` falls at 8,496, 8,816 and 10,672 after lock at 8,253,
       LOCK_LOST with CAUSE TR (STATUS 0x00200065)
     - fail (expected)
   * - ``test_timing_lock_across_dgd[dgd15]``
     - LOCK_LOST with CAUSE TR (STATUS 0x00200024) before the first
       complete superframe after lock at 8,073, RMS phase error
       103.5/1024 symbol over 2,576 words
     - fail (expected)
   * - ``test_timestamp_dgd_pdl[pdl3]``
     - stamps +0.88, +0.94, -0.53 and +0.22/64 symbol, marker latency 73,
       every stage matching the model
     - pass
   * - ``test_rms_phase_error_loop_80ppm``
     - RMS phase error 21.48/1024 symbol (mean 3.26, worst 71.3) over 2,580
       words after lock, lock held, every stage matching the model;
       3.40/1024 with the summed tone
     - fail (expected)
   * - ``test_dd_penalty_after_lock_and_steady[qpsk]``
     - lock lost before the first complete superframe after lock, so
       neither window has a figure
     - fail (expected)
   * - ``test_two_recentering_moves_same_way``
     - one request before the ramp (direction 0 at 10,905), none during
       it. The receiver leaves LOCKED at 27,586, at a blend weight of 0.38
       on the way to the band-edge null, with CAUSE TR and LOCK_LOST, and
       is never LOCKED without TR_LOCK, so the case of two moves is not
       reached. Every stage matches the model over the 34,000 clocks
     - fail (expected)
   * - ``test_dd_penalty_after_lock_and_steady[qam16]``
     - lock lost four superframes after lock, penalty 0.49 dB (BER
       2.54e-2) over those four, neither window complete. The dmap stage
       mismatches the model in the last bit of 48 LLRs from the first beat,
       every other stage matches
     - fail (expected)
   * - ``test_pdl_dd_each_output[qam16]``
     - lock lost two superframes after lock. Over those two the output
       gains are 0.926 and 0.931 of the grid and the output penalties
       0.62 and 0.66 dB against each output's MMSE reference (12.71 dB),
       every stage matching the model
     - fail (expected)
   * - ``test_pdl_dd_each_output[qpsk]``
     - LOCK_LOST with CAUSE TR (STATUS 0x002000e7) and 69 slip corrections
       before the first complete superframe after lock, the Y output's
       gain at 0.016 of the grid
     - fail (expected)
   * - ``test_dgd_monitor_against_channel[dgd15]``
     - DGD reads 870, 502, 811 and 901 against 393/1024 symbol while the
       receiver loses lock after it (CAUSE TR), so the taps were not
       converged
     - fail (expected)
   * - ``test_dgd_monitor_against_channel[dgd20]``
     - DGD reads 834, 260, 877 and 801 against 524/1024 symbol while the
       receiver loses lock after it
     - fail (expected)
   * - ``test_timestamp_two_reacquisitions``
     - the first lock and both relocks lose lock within two superframes
       (markers stop at 9,973 and 30,964), 2 complete superframes in all
     - fail (expected)
   * - ``test_timestamp_offset_change_between_locks``
     - the lock at 9,699 is lost within four superframes, and the relock at
       26,594 after the change to -60 ppm gives 2 complete superframes in
       all
     - fail (expected)
   * - ``test_eq_unit.py::test_dd_leak``, ``test_dd_leak_against_model``,
       ``test_dd_against_model``
     - the unit harness of dt_eqa follows the out-of-band leak of the model
       in every clock (568 updates, 161 with a step, 8 parts saturated)
     - pass

The loss of timing lock comes from the coherence test of dt_tr. At the
requirements' operating point on the recorded bins about half of the blocks
fall below the threshold, where the section's floating-point figures put
the 1st percentile at 0.56, and a lock window with 16 or more weak blocks
is not clean. The stage replays show that the RTL follows the
specification, so the threshold, or the rule that a window's weak count
decides the lock, is what must change. Until it does, the other tests of
this section measure the loss of lock rather than their own figures.

The interpolation phase error is taken modulo one sample (512/1024
symbol), because the determinant loop settles at either of two phases half
a symbol apart and the taps take up the choice as they take up a
recentering move (Design Specification, section 4.5.1). The runs of the
table above were evaluated modulo a symbol, before this change.

The first ``P = 16`` run of the determinant design, with a coherence
threshold of 7/16, ran the requirements' channel (seed 2112) for 17
superframes after lock. The tr stage matched the model with no mismatch,
but 47% of the blocks were judged weak, lock windows failed, and the
sequencer left lock on the timing cause 1,521 and 1,542 clocks after each
DD entry, so the RMS error from the first LLR was 240/1024 over 1,036
words. The same design at +80 ppm on the easier channel of
``test_rms_phase_error_loop_80ppm`` (12 dB, no DGD) also lost lock 1,644
clocks after DD entry. Its error in steady stretches had a standard
deviation of 14 to 18/1024 per 1,000 clocks, and 33.8/1024 RMS over
9,229 words from the first LLR with the re-acquisitions. The threshold is
now 4/16 at ``P = 16`` (Design Specification, section 4.5.3).

With the threshold at 4/16 the same two runs held timing lock, DD and
frame lock to the end (17 complete superframes, STATUS 0x00000bed). On the
requirements' channel the RMS error from the first LLR was 33.30/1024
symbol (mean -3.58, worst 96.7) over 8,721 words (139,536 symbols), and
32.95/1024 from timing lock, against the 20.48/1024 target, with a BER of
8.6e-4. At +80 ppm on the easier channel it was 20.56/1024 from the first
LLR (20.36 from lock). The split of the requirements' channel run
(``--design det``, 9,237 words from lock) is given in the following table.
The rest term here is large, and it holds what the floating-point replay
of the smoothing does not: the weak blocks that hold ``s``, the wrap of
the detector error at a quarter symbol, which a block error of 117/1024
RMS passes on about 3% of blocks, and the fixed-point detector.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - term
     - RMS
     - mean
   * - detector noise
     - 16.36
     - 0.76
   * - detector bias
     - 1.37
     - -1.37
   * - loop lag
     - 10.43
     - -0.08
   * - rest (weak blocks, detector wrap, rounding, clamp)
     - 18.54
     - -2.11
   * - total, 9,237 words from timing lock
     - 32.95
     - -2.80
   * - interpolator delay (not in the total)
     - 2.22
     -

The gains are programmable (TR_CFG), so a second attempt changed them
without a new build. With KP 5 and KI 10 the requirements' channel gave
26.96/1024 from the first LLR over 8,721 words with lock held, and the
synthesizer word's spread fell from 15.5 to 6.4 ppm. With KP 6 and KI 12
the acquisition needed retries, and the loop then settled half a symbol
from the test's truth with no recentering move. The equalizer takes such
an offset up within its taps, but the test's error, taken modulo one
symbol, reads it as 495/1024. A test of the determinant design must take
the error modulo half a symbol or add the equalizer's delay.

8.8 Tracking gear of dt_tr
--------------------------

A tracking gear was tried on dt_tr to lower the smoothed block noise: while
``tr_lock`` was 1 the smoothing shift was 7 instead of 5 and the integral
shift ``KI + 10`` instead of ``KI + 7``, with the proportional shift
unchanged. The ``P = 16`` tests below were run once on that design and, for
comparison, on the current design without the gear, each design from one
build. The model does not have the gear, so on that design the figures are
those that the tests print. The figures are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - test
     - tracking gear
     - current design
   * - ``test_rms_phase_error_loop_80ppm``
     - fail: 21.54/1024 symbol RMS (mean -5.82, worst 54.1) over 2,580
       words after lock at 7,807. ``tr_lock`` rose at 496, 212 clocks after
       the loop was enabled, so the pull-in ended in the tracking gear
     - pass (expected failure passing): 18.10/1024 (mean -2.69, worst
       48.3) over the same words, every stage matching the model
   * - ``test_rms_phase_error_requirement_channel_long``
     - fail: 117.76/1024 over the first 8,192 words (131,072 symbols) from
       the first LLR at 11,114 and 143.15 over the 12,813 after them.
       ``tr_lock`` fell at 14,384 and DD was left at 14,385 with CAUSE TR
       and CAR (STATUS 0x00270ce7), BER 8.7e-4
     - fail: 44.46/1024 (mean 0.41) over the first 8,192 words from the
       first LLR at 9,065 and 38.51 over the 12,812 after them. DD was
       left at 9,640 with CAUSE SLIP (STATUS 0x02000065), BER 0.27, with
       ``tr_lock`` held
   * - ``test_rms_phase_error_requirement_channel``
     - fail: 95.60/1024 (mean -7.34) over 9,228 words from the first LLR
       at 13,673, DD left at 14,116 with CAUSE SLIP (STATUS 0x020003ed)
     - fail (expected): 33.30/1024 (mean -3.58, worst 96.7) over 8,721
       words from the first LLR at 8,553, lock held (STATUS 0x00000bed),
       BER 8.4e-4
   * - ``test_pull_in_at_range_edge[minus100]``
     - fail: ``synth_freq`` mean 423,586 against 429,497, 1.4 ppm from
       the offset against 1 ppm. RMS 8.42/1024
     - fail: ``synth_freq`` mean 437,549, 1.9 ppm from the offset.
       RMS 17.31/1024, lock held
   * - ``test_pull_in_at_range_edge[plus100]``
     - fail on tr stage mismatches from clock 248, just after ``tr_lock``
       rose. ``synth_freq`` within 0.4 ppm, RMS 11.46/1024, lock held
     - pass: ``synth_freq`` within 0.6 ppm, RMS 17.29/1024
   * - ``test_weak_blocks_hold_phase``
     - fail: 75 of the 1,411 blocks in the dark strong, the first at
       10,172, the smoothed phase moved by 89.2/1024
     - fail: 76 strong, the first at 10,172, moved by 87.6/1024
   * - ``test_timestamp_frequency_offset[p1p5]``
     - fail: stamps -0.44, -3.09 and +2.97/64 symbol, worst 3.09 against
       2/64
     - pass: -0.91, -0.19 and -0.39/64 symbol

The gear raised the error at 80 ppm and the timestamp spread, and in the
long run lost timing lock. It is taken from ``tr_lock``, which can rise
while the loop is still pulling in, so the slow integrator was left to
finish the pull-in. The gear was withdrawn and dt_tr is as before. A gear
that waits for a clean window with the loop enabled and the phase settled
was not built. On the current design the test of 17 superframes gives
33.30/1024 with lock held, as in section 8.7, while the long run, whose
longer record gives another stimulus from the same seed, loses lock with
CAUSE SLIP and a BER of 0.27 575 clocks after the first LLR. That loss was
not looked into.

The ``P = 4`` tests of ``test_top_small.py`` were run on the design with the
gear. Six passed. ``test_qpsk_cd_fixed_p4`` failed on tr stage mismatches
from clock 244, eight clocks after ``tr_lock`` rose, because the model has
no gear, and it passed on the current design.
``test_qpsk_random_state_p4``, ``test_qpsk_timing_loop_p4`` and
``test_qpsk_coarse_offset_p4`` (no superframe marker after lock) and
``test_timing_loop_enable_word_p4`` (``synth_freq`` 0x000321 during a
datapath reset, assertion ``synth_zero_in_reset``) failed the same way on
the current design. ``make lint-p16 lint-p4 lint-p64`` passed on the design
with the gear. ``make elab`` passed, its ``P = 16`` part on the design with
the gear and its ``P = 4`` part on the current design.

8.9 Rerun of the expected failures
----------------------------------

The expected failures outside the timing files and the sweep, and the tests
that section 12 listed as not run, were run again at ``P = 16`` on this
design with ``pytest -n 3 --runxfail``, so that each gives its own assertion
message. These are the tests that ``make test-full`` runs with their marks.
The results are given in the following table. The run times are those of
one run on the heavily loaded shared machine, without the wait for the
testbench build.

.. list-table::
   :header-rows: 1
   :widths: 34 46 10 10

   * - test
     - figure
     - result
     - time
   * - ``test_protection_switch_to_new_cd``
     - scans 1,345 for 1,400 and -1,760 for -1,900 ps/nm, relock 9,722
       clocks after the light returns, no bit error before or after,
       latency 73 clocks before and after
     - pass
     - 275 s
   * - ``test_coarse_offset_edge_locks[qam16_p2p50]``, ``[qam16_p2p45]``
     - penalty 0.55 and 0.63 dB, FOE_FREQ 671 and 108 kHz from the offset
     - pass
     - about 2 min
   * - ``test_coarse_offset_edge_locks[qam16_m2p50]``
     - penalty 0.54 dB, FOE_FREQ 281 kHz from the offset, every stage
       matching the model. The fsync stage differed in one stamp bit
       (cycle 10,864) while the delay engine gave its result one clock
       late (section 8.6).
     - pass
     - 134 s before the fix
   * - ``test_qam16_start_values_at_high_esn0``
     - one level bit in the second start-value superframe
     - fail (expected)
     - 133 s
   * - ``test_cd_found_by_scan``, four cases
     - errors +165, -80, -20 and -35 ps/nm, lock lost at 1,730 ps/nm
     - fail (expected)
     - 113 to 134 s
   * - ``test_dd_penalty_after_lock_and_steady[qam16]``
     - 0.49 dB (BER 2.539e-2) over the first nine superframes after lock,
       0.54 dB (BER 2.599e-2) from the 20th, lock held over 29
       superframes, 18 slip corrections
     - pass
     - 223 s
   * - ``test_dd_penalty_after_lock_and_steady[qpsk]``
     - 0.28 dB over the first nine superframes, lock lost (CAUSE TR)
       after 15
     - fail (expected)
     - 126 s
   * - ``test_pdl_dd_each_output[qpsk]``, ``[qam16]``
     - lock lost (CAUSE SLIP) after one superframe, Y gain 0.016 and 0.010
     - fail (expected)
     - 113 to 136 s
   * - ``test_dgd_monitor_against_channel[dgd20]``
     - reads 534, 506, 516 and 497 for 524/1024 symbol, lock held
     - pass
     - 123 s
   * - ``test_dgd_monitor_against_channel[dgd0]``
     - reads 54, 46, 33 and 16 against a floor of 51
     - fail (expected)
     - 115 s
   * - ``test_dgd_monitor_against_channel[dgd10]``, ``[dgd15]``
     - lock lost (CAUSE SLIP) after one superframe
     - fail (expected)
     - 155 to 167 s
   * - ``test_pilot_monitors_and_channel_figures``
     - SNR 9.50 dB at an Es/N0 of 9.0 dB, DGD 250 to 264 for 262/1024
     - fail (expected)
     - 63 s
   * - ``test_cde_unit.py::test_cde_accuracy``, eleven ``P = 16`` cases
     - errors -306 to +205 ps/nm, RMS 174
     - fail (expected)
     - 30 s build, under 1 s each

The tests of ``test_top_dd_steady.py`` first failed on the cde stage,
because they set the CD and the checker reports a stage that never ran.
They now leave that stage out, as the other tests with a fixed CD do, and
the three cases that had failed only on that stage were run again. No
test of the table took more than 5 minutes. The ``P = 64`` cases of
``test_cde_accuracy``, the sweep and the timing files were not run.

9 Synthesis and timing
======================

9.1 Method
----------

``make synth`` runs ``syn/run.sh`` on the modules listed in ``SYN_MODULES``,
three at a time (``SYN_JOBS``). Synthesis and timing each run under a 6 GB
memory limit (``SYN_MEM_KB``) and a 45-minute time limit (``SYN_TIMEOUT``).
The two largest jobs, ``dt_eqa`` and ``dt_cpr`` whole at ``P = 4``
(``SYN_LARGE``), run after the others, side by side, with a 14 GB limit and
6,000 s. A run that passes its limit is listed as failed or timed out, and
any failed run or negative slack makes the target fail. A job is written ``MODULE:P``. A further suffix of module names (for
example ``dt_cpr:4:dt_cpr_bps``) leaves those submodules out as black boxes,
whose pins are then not timed, and a suffix ``NAME=VALUE`` (for example
``dt_cdc_rot:64:SIZE=256``) sets a parameter of the module. Yosys reads the
sources with ``read_slang`` and keeps the hierarchy, so that each lane or
instance is mapped on its own. Generic synthesis (``synth -noabc -booth``)
maps carry chains to Kogge-Stone prefix trees, as the stock OpenROAD flow
does, and multipliers to Booth-encoded partial products summed in a
carry-save tree. With the default array multiplier, whose partial products
pass through a chain of adders, six of the eight twiddle quarters at 256
points missed the clock by 41 to 144 ps.
``dfflibmap`` and ABC then map to the ASAP7 RVT libraries of the slow
corner, without the cells that the flow does not use. ABC runs a short
script (``dc2``, then ``&nf`` with a 2,500 ps target) in place of its
default one, which ran for over 20 minutes on the frame search alone. Its
slacks are expected to be pessimistic. Flip-flops are then named after their
nets (``autoname``), so that a timing report names the registers at both
ends of a path. OpenROAD then buffers the nets that break the slew,
capacitance or fanout limits (``repair_design -pre_placement``), because
Yosys leaves every enable and select unbuffered, and times the netlist
against ``syn/dt_rx.sdc``. Its report also lists the worst
register-to-register paths, which an input port can hide. ``syn/dt_rx.sdc``
is the one constraint file of the top, and its values are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - constraint
     - value
     - applies to
   * - clock period
     - 2,500 ps
     - ``clk``
   * - input delay, maximum and minimum
     - 500 ps, 50 ps
     - every input except ``clk``
   * - output delay, maximum and minimum
     - 500 ps, 50 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every data input
   * - load
     - 2 fF
     - every output
   * - maximum fanout
     - 32
     - every net

The clock is ideal and the nets carry no wire load, because the netlist is
not placed. Resets are not buffered before placement, so paths from the
reset ports are false paths and recovery and removal are not checked. Only
data pins are timed.

A job with the suffix ``:unbuffered`` skips the buffering and times the
netlist as Yosys leaves it. Every net is then driven by its one mapped cell
with the whole load of its fanout, so such a figure is an estimate and not
a sign-off figure. No job of ``make synth`` uses it. The gradient of
``dt_eqa`` at ``P = 4`` (490,819 cells) is buffered in 17 minutes and
``dt_eqa`` whole (1,231,098 cells) in 46 minutes.

Files in ``syn/`` whose names end in ``_path.v`` are timing harnesses. They
are read beside the sources and never simulated. ``dt_cdc_rot_path`` holds
the twiddle multiply of a range of points of one stage, copied from the
``g_pos`` body of ``dt_cdc_rot.v``. ``dt_cdc_bmul_path``
instantiates ``dt_cdc_bank`` and repeats the bank multiply of one bin of
``dt_cdc`` for both polarizations, so that the path from a bank register
through the bank select and the multiply into the product register is
timed at 256 bins. Its multiply is a copy of the ``g_bin`` body of
``dt_cdc.v``. Both copies must be changed with their sources.

9.2 RAM macros
--------------

The RAM wrappers (``dt_ram_1p`` and ``dt_ram_1r1w``) hold a behavioral array
and instantiate no macro, so synthesis maps none of them to the PDK's
fakeram or fakeregfile macros. In the standard runs they are kept as black
boxes and left out of the timed netlist, because OpenROAD needs a LEF master
for every instance. The paths into and out of the five RAMs, listed in the
following table, are therefore not timed by those runs.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - instance
     - wrapper
     - words x bits at ``P = 64``
     - unit
   * - ``u_ram``
     - ``dt_ram_1p``
     - 1,024 x 32
     - ``dt_ctl`` (snapshot)
   * - ``u_store``
     - ``dt_ram_1p``
     - 64 x 6,144
     - ``dt_cde`` (block store)
   * - ``u_smp_ram``
     - ``dt_ram_1r1w``
     - 32 x 5,120
     - ``dt_eqa``
   * - ``u_err_ram``
     - ``dt_ram_1r1w``
     - 16 x 2,560
     - ``dt_eqa``
   * - ``u_phasor_ram``
     - ``dt_ram_1r1w``
     - 16 x 1,280
     - ``dt_eqa`` (decision-directed error)

Every wrapper registers its read data, so a macro with a registered output
meets the same clock boundary.

A job with the suffix ``:ram`` (``dt_eqa:4:ram:dt_eqa_grad`` in
``SYN_MODULES``) times
the three one-read one-write RAMs of ``dt_eqa`` as the PDK's register file
macro would see them. ``syn/dt_ram_1r1w_macro.v`` then replaces the
behavioral wrapper and places ``fakeregfile_32x46`` macros side by side
across the word, with the write mask tied high and the address padded to
five bits. The macros stay in the netlist, and OpenROAD times their pins
from the macro's Liberty model, whose figures are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - parameter
     - value
   * - clock to read data
     - 218 ps
   * - setup and hold of every input
     - 50 ps
   * - characterized corner
     - typical only (``tt_1.0_25.0``)
   * - macros per RAM at ``P = 4``
     - 7 (samples), 4 (errors), 2 (phasors)
   * - macros per RAM at ``P = 64``
     - 112 (samples), 56 (errors), 28 (phasors)

The macro model has no slow corner, so the RAM pins are timed with typical
macro figures against slow-corner cells. Its read data become unknown while
the read enable is low, where the behavioral wrapper holds its last word,
so the file serves timing only and is never simulated. At ``P = 64`` the
address and enable nets fan out to 16 times as many macros, which the
buffering of a placed design must absorb, while every data bit sees the same
path as at ``P = 4``. The snapshot RAM of ``dt_ctl`` stays untimed, because
no single-port macro was mapped in the time available.

9.3 Sizes
---------

No whole unit runs at ``P = 64``. The front end stopped at the memory limit
in technology mapping at that size in an earlier run. A whole unit is
therefore synthesized at ``P = 4``, where every per-lane path is the same as
at the product size. The submodules that hold logic across the lanes or the
taps are synthesized alone at ``P = 64``, so that every path that grows with
``P`` is timed at the product size. The following table lists them with the
logic that grows.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module at ``P = 64``
     - lane-wide or tap-wide logic
   * - ``dt_fe_loop``
     - sum trees of the DC, gain and IQ loops (``dt_fe_tree``)
   * - ``dt_fe_los``
     - power sum over the 512 ADC samples (``dt_fe_tree``)
   * - ``dt_cdg``
     - bin address and phase constant of the 256-bin coefficient bank
   * - ``dt_cde_tree``
     - clock-tone sum over the 48 edge bins (default parameters)
   * - ``dt_eqa_tap``
     - products, group sums and block sum of one tap's gradient over the
       64 symbols of a word
   * - ``dt_eqa_upd``
     - gradient average and tap update
   * - ``dt_eqa_cent``, ``dt_eqa_sing``
     - tap energy, centroid and singularity sums over the 60 taps
   * - ``dt_eqa_energy``
     - block error energy over the 128 error samples
   * - ``dt_tr_loop``
     - loop filter, whose phase step scales with ``P``
   * - ``dt_tr_det``
     - coherence window of 16 blocks, the window CORDIC and the threshold
       product, which exist only at ``P`` of 16 and above
   * - ``dt_cde_tree`` with ``IN_W=33`` and ``OUT_W=39``
     - sum of one tone matrix part over the 48 edge bins (``dt_tr_tone``)
   * - ``dt_foe_coarse``
     - training correlation sum over the 128 symbols of a word
   * - ``dt_foe_lanes``
     - lane phase offsets of the NCO (up to 63 times the frequency word)
   * - ``dt_fsync_heap``
     - registered maximum over 64 lanes and four hypotheses (seven levels)
   * - ``dt_cdc_bank``
     - coefficient write decode over 128 bin pairs and bank select across
       the 256 bins
   * - ``dt_cdc_rot_path``, 64 points at a time
     - twiddle multiply of the 256-point forward FFT (first group) and,
       with ``CONJ=1``, of the IFFT (last group)
   * - ``dt_cdc_bfly`` with ``SPAN`` of 128 and 64
     - one butterfly level over the 256 points, plain (``IN_W=16``) and
       with the lower input turned by -j or +j (``IN_W=17``)
   * - ``dt_cdc_bmul_path``
     - bank registers, bank select and the multiply of one bin for both
       polarizations
   * - ``dt_dmap_noise``
     - noise and pilot error sums over the pilots of a word
   * - ``dt_ctl_dgd``, ``dt_ctl_mon``
     - DGD tap power and monitor averages
   * - ``dt_cpr_unwrap``, ``dt_cpr_pilot``
     - prefix unwrap and pilot sums

The tap-wide sums of ``dt_eqa_cent``, ``dt_eqa_sing``, ``dt_ctl_dgd`` and
``dt_ctl_mon`` do not grow with ``P``, so their runs at ``P = 64`` repeat
what the units' runs at ``P = 4`` time, alone and with less buffering. The
``dt_cde_tree`` run also covers the smaller instances of the same tree in
``dt_tr``. The 60 instances of ``dt_eqa_tap`` in ``dt_eqa_grad`` differ only
in which window samples and which polarization's errors they are wired to,
so one tap alone at ``P = 4`` and ``P = 64`` holds every path of one tap's
gradient. The fanout of the error and window registers to the 60 taps is
timed by ``dt_eqa_grad`` at ``P = 4`` from its input ports and by ``dt_eqa``
whole at ``P = 4``, with its gradient and its RAM macros, from the
registers themselves. ``dt_cpr`` whole at ``P = 4`` times the paths between
its two blind phase searches and the rest of the unit.

The frame search (``dt_fsync_srch``) did not finish at ``P = 64`` (its
generic synthesis was still running after 28 minutes) or at ``P = 8`` (the
default ABC script was still running after 25 minutes), and both runs were
stopped. Its correlation and metric stages are per lane, so the run of
``dt_fsync`` at ``P = 4`` times them, and its heap is timed alone at
``P = 64``.

The FFT and IFFT of ``dt_cdc`` are built from butterfly levels and twiddle
stages. A butterfly level adds and subtracts two points a fixed span apart.
Its logic per pair depends only on the input width and on the turn of the
lower input, so the three kinds of level are run at 256 points with the
spans of the first group. The span changes only the wiring. A twiddle stage
multiplies each point by a constant and rounds and saturates the product
into a register. The constants of the 256-point group include those of
every smaller group of the same direction, at the same input width, so one
forward and one inverse stage at 256 points hold every twiddle multiply of
both transforms. A whole stage of 256 points (467,382 cells) did not
finish its buffering in 30 minutes in an earlier run, and in this round its
synthesis was stopped by the kernel for memory at 3.1 GB on the shared
machine. Every point of a stage uses only its own input and output, so the
stage is run a quarter at a time through ``syn/dt_cdc_rot_path.v``, whose
``FIRST`` and ``COUNT`` select the points (section 9.1). Four runs per
direction cover all 256 points and every path of the stage.
``syn/rot_path_equiv.sh`` proves the harness equivalent to ``dt_cdc_rot``
with Yosys (``equiv_simple`` and ``equiv_induct``) over all 16 points of
the 16-point stage at ``P = 4``, in both directions. It was not run at
256 points. The timing of a stage runs from its input ports, after the
500 ps input delay, where the transform has the butterfly registers.

The bank multiply is one complex multiply per bin and polarization, the
same at every size, and every pair of bins in the bank keeps its own copy
of the bank select. ``dt_cdc_bmul_path`` times the path from the bank
registers through that select and one bin's multiply into the product
register at 256 bins. The 255 other bins leave through output ports, so
their select and the write decode are timed as in ``dt_cdc_bank``. The
multiply of the other bins is the same logic on other wires.

In ``dt_tr`` the tone products (four per element of each edge bin) and the
four-tap filters of the interpolator are the same for every bin and every
sample, and ``dt_tr`` at ``P = 4`` times them with 3 edge bins and 9
outputs per polarization. At ``P = 64`` there are 48 bins and 129 outputs.
From the counts at ``P = 4`` (81,971 cells for the tone with its 12 bin
elements and 67,333 for each interpolator) that would be about 1.3 million
cells for the tone and 0.97 million for each interpolator, so neither was
run at ``P = 64``. The fanout of the weight register (four 14-bit weights)
to the 258 filter parts and of the integer select to the 132 window
positions of each polarization is therefore not timed at the product size,
against 18 parts and 12 positions at ``P = 4``. The tone's sums over the 48 bins are timed by the
``dt_cde_tree`` row at the tone's widths. At ``P = 4`` the coherence test
is off, and synthesis removes its threshold product and the window CORDIC,
whose result only the test reads. ``dt_tr_det`` times them at ``P = 64``.

9.4 Results
-----------

The following table gives every job of ``make synth`` with its cell count
after synthesis and its slacks after buffering at the slow corner. The
figures come from one run of ``make synth`` on a clean clone of commit
``465ad81`` on eight cores, beside layout runs. The reset change of
``dt_cpr_confirm``, ``dt_cpr_unwrap`` and ``dt_cpr_pilot`` came after that
run, so the jobs that hold those modules were run again with
``syn/run.sh`` on the later RTL, as noted in the table. The blind phase
search alone (``dt_cpr_bps:4``) timed out in synthesis at 2,700 s in that
run, on the loaded machine, and is now one of the large jobs. Run alone
with their limits of 14 GB and 6,000 s on the same RTL, it took 3,165 s
and met timing.

.. list-table::
   :header-rows: 1
   :widths: 34 6 12 14 14 12 8

   * - job
     - P
     - cells
     - worst setup slack (ps)
     - total negative slack (ps)
     - worst hold slack (ps)
     - run
   * - ``dt_cde_tree`` (``IN_W=33:OUT_W=39``)
     - 64
     - 9,567
     - 653.2
     - 0
     - 88.2
     - make synth
   * - ``dt_tr_loop``
     - 64
     - 15,295
     - 472.7
     - 0
     - 35.3
     - make synth
   * - ``dt_tr_det``
     - 64
     - 37,092
     - 615.0
     - 0
     - 35.3
     - make synth
   * - ``dt_cdc_bfly`` (``SPAN=128``)
     - 64
     - 45,065
     - 1,212.9
     - 0
     - 59.8
     - make synth
   * - ``dt_cdc_bfly`` (``SPAN=64:IN_W=17:ROT=1:ROT_SIZE=256:ROT_LO=128:ROT_HI=192``)
     - 64
     - 49,659
     - 1,167.0
     - 0
     - 60.0
     - make synth
   * - ``dt_cdc_bfly`` (``SPAN=128:IN_W=17:ROT=2:ROT_SIZE=256:ROT_LO=64:ROT_HI=128``)
     - 64
     - 49,590
     - 1,153.9
     - 0
     - 60.0
     - make synth
   * - ``dt_cdc_bmul_path``
     - 64
     - 63,197
     - 230.7
     - 0
     - 72.7
     - make synth
   * - ``dt_cdc_bank``
     - 64
     - 55,234
     - 1,496.4
     - 0
     - 72.7
     - make synth
   * - ``dt_cdc_rot_path`` (``FIRST=0``)
     - 64
     - 7,424
     - 1,629.5
     - 0
     - 61.5
     - make synth
   * - ``dt_cdc_rot_path`` (``FIRST=64``)
     - 64
     - 135,773
     - 284.0
     - 0
     - 65.4
     - make synth
   * - ``dt_cdc_rot_path`` (``FIRST=128``)
     - 64
     - 137,929
     - 271.4
     - 0
     - 65.4
     - make synth
   * - ``dt_cdc_rot_path`` (``CONJ=1:FIRST=0``)
     - 64
     - 4,480
     - 1,858.9
     - 0
     - 63.2
     - make synth
   * - ``dt_cdc_rot_path`` (``FIRST=192``)
     - 64
     - 137,364
     - 234.1
     - 0
     - 65.4
     - make synth
   * - ``dt_cdc_rot_path`` (``CONJ=1:FIRST=64``)
     - 64
     - 136,431
     - 236.2
     - 0
     - 63.2
     - make synth
   * - ``dt_eqa_upd``
     - 64
     - 309,232
     - 491.0
     - 0
     - 77.6
     - make synth
   * - ``dt_cdc_rot_path`` (``CONJ=1:FIRST=128``)
     - 64
     - 138,317
     - 208.4
     - 0
     - 63.2
     - make synth
   * - ``dt_cdc_rot_path`` (``CONJ=1:FIRST=192``)
     - 64
     - 138,253
     - 162.3
     - 0
     - 63.2
     - make synth
   * - ``dt_tr``
     - 4
     - 202,924
     - 381.0
     - 0
     - 35.3
     - make synth
   * - ``dt_cdc``
     - 4
     - 247,889
     - 404.1
     - 0
     - 42.4
     - make synth
   * - ``dt_fe``
     - 4
     - 235,955
     - 487.2
     - 0
     - 68.2
     - make synth
   * - ``dt_eqa_grad``
     - 4
     - 490,819
     - 659.7
     - 0
     - 35.9
     - make synth
   * - ``dt_eqa_tap``
     - 4
     - 8,106
     - 707.6
     - 0
     - 100.5
     - make synth
   * - ``dt_eqa_tap``
     - 64
     - 129,260
     - 665.6
     - 0
     - 98.1
     - make synth
   * - ``dt_eqa_energy``
     - 64
     - 12,140
     - 727.9
     - 0
     - 35.9
     - make synth
   * - ``dt_eqa_cent``
     - 64
     - 96,734
     - 401.7
     - 0
     - 71.9
     - make synth
   * - ``dt_mimo``
     - 4
     - 582,404
     - 602.8
     - 0
     - 37.9
     - make synth
   * - ``dt_cdg``
     - 64
     - 15,130
     - 835.3
     - 0
     - 63.1
     - make synth
   * - ``dt_eqa_sing``
     - 64
     - 199,583
     - 688.6
     - 0
     - 69.4
     - make synth
   * - ``dt_ctl``
     - 4
     - 105,435
     - 154.9
     - 0
     - 41.7
     - make synth
   * - ``dt_ctl_mon``
     - 64
     - 3,375
     - 141.8
     - 0
     - 35.3
     - make synth
   * - ``dt_ctl_dgd``
     - 64
     - 93,177
     - 328.6
     - 0
     - 72.4
     - make synth
   * - ``dt_fe_los``
     - 64
     - 159,275
     - 995.3
     - 0
     - 36.1
     - make synth
   * - ``dt_fe_loop``
     - 64
     - 214,692
     - 406.1
     - 0
     - 35.3
     - make synth
   * - ``dt_cpr`` (``dt_cpr_bps``)
     - 4
     - 96,814
     - 142.7
     - 0
     - 35.9
     - again on the later RTL
   * - ``dt_cpr_slip``
     - 64
     - 5,761
     - 52.4
     - 0
     - 35.9
     - make synth
   * - ``dt_cpr_pilot``
     - 64
     - 447
     - 1,364.8
     - 0
     - 35.3
     - again on the later RTL
   * - ``dt_cpr_unwrap``
     - 64
     - 3,131
     - 854.5
     - 0
     - 66.0
     - again on the later RTL
   * - ``dt_eqa`` (``ram:dt_eqa_grad``)
     - 4
     - 734,800
     - 315.8
     - 0
     - 15.1
     - make synth
   * - ``dt_dmap_noise``
     - 64
     - 22,746
     - 667.7
     - 0
     - 35.3
     - make synth
   * - ``dt_dmap``
     - 4
     - 51,531
     - 864.0
     - 0
     - 35.9
     - make synth
   * - ``dt_cde_tree``
     - 64
     - 9,294
     - 627.5
     - 0
     - 88.6
     - make synth
   * - ``dt_foe``
     - 4
     - 35,300
     - 622.9
     - 0
     - 35.9
     - make synth
   * - ``dt_foe_lanes``
     - 64
     - 17,210
     - 828.2
     - 0
     - 58.8
     - make synth
   * - ``dt_foe_coarse``
     - 64
     - 176,238
     - 716.0
     - 0
     - 71.1
     - make synth
   * - ``dt_fsync_heap``
     - 64
     - 24,227
     - 1,012.7
     - 0
     - 82.0
     - make synth
   * - ``dt_fsync``
     - 4
     - 124,066
     - 342.0
     - 0
     - 35.3
     - make synth
   * - ``dt_cde``
     - 4
     - 362,523
     - 549.5
     - 0
     - 35.9
     - make synth
   * - ``dt_cpr_bps``
     - 4
     - 449,064
     - 362.5
     - 0
     - 35.3
     - alone, 6,000 s limit
   * - ``dt_eqa`` (``ram``)
     - 4
     - 1,231,098
     - 351.3
     - 0
     - 15.1
     - alone, same RTL and flow, before the run
   * - ``dt_cpr``
     - 4
     - not run on this RTL
     - none
     - none
     - none
     - stopped, see below


Every job that finished meets setup and hold at the slow corner. The
smallest setup slack is that of ``dt_cpr_slip`` at ``P = 64`` (52.4 ps), on
the joint pilot turn from the input ``slip_sym_y``. With Booth multipliers
the twiddle quarters at 256 points have 162.3 to 284.0 ps (the quarters of
points 0 to 63 hold the trivial twiddles and have over 1,600 ps), where six
of them had missed by 41.1 to 144.0 ps with the array multiplier, on paths
from the input ports through the constant multiply, rounding and
saturation into the output register. Booth encoding made the frequency
monitor of ``dt_ctl_mon`` miss by 110.9 ps (``dt_ctl`` at ``P = 4`` by
69.2 ps), on the path from the input ``foe_nco_freq`` through the block sum
and the product by 100,000 into ``mon_freq_offset``. That product is now
written as a sum of the six shifted copies of the mean that the constant
selects, which Yosys equivalence (``equiv_simple`` and ``equiv_induct``)
shows equal to the earlier module at ``P = 4``, and the two jobs have 141.8
and 154.9 ps.

The symbol split of ``dt_dmap`` was rewritten after the clean run, so
that a standard event-driven simulator runs it, and the ``dt_dmap`` job
was run again alone with ``syn/run.sh`` on the present RTL. It gave the
figures of the table (51,531 cells, 864.0 ps setup, 35.9 ps hold).

No unit runs whole at ``P = 64``, where the receiver is millions of
cells, so the product size is timed through the lane-wide parts of
section 9.3 and every unit whole at ``P = 4``. The tone and interpolator
of ``dt_tr`` are timed at ``P = 4`` only (section 9.3).

``dt_eqa`` whole at ``P = 4`` with its gradient and RAM macros was run
alone with the same RTL and flow shortly before the clean run (1,231,098
cells, 351.3 ps, 46 minutes). Its row in the clean run was stopped after
56 minutes in synthesis, to leave the machine to the CI run. ``dt_cpr`` whole at ``P = 4`` was
stopped in the clean run, because that run held the RTL before the reset
change, and it was not run on the present RTL in the time available, so
the paths between the two blind phase searches and the rest of ``dt_cpr``
have no figure on this release.

10 Product runs
===============

10.1 Method
-----------

The requirements give every target at ``P = 64``, so the release figures
come from two make targets on the product build. ``make acq`` runs the
eight named acquisition seeds of section 8.2, and ``make sweep`` runs every
test marked sweep, among them the cases of ``dv/tests/test_top_release.py``
listed in section 10.2. Both run three tests side by side
(``SWEEP_JOBS``). The ``P = 64`` testbench is built once per design and
shared by every run through the build cache, whose key names each source by
its path within its own tree, so a build can also be copied to another
checkout of the same sources.

Every release case starts with the CD unknown, so the scan finds it, and
replays every stage of its record through the model, the scan included.
The timing loop is on in every case. The penalty cases measure the BER over
nine superframes after lock, which carry 141,732 payload symbols of the two
polarizations, the first count past the 131,072 that the requirements name,
and hold it to the closed-form curve at the Es/N0 of the target BER. The
RMS interpolation phase error is taken over the dt_tr words of those runs
from lock on, with the truth of section 8.1. The timestamp cases take the
error of every complete superframe after lock, and the marker latency must
be one value per run, or for the re-acquisitions one value for each pair of
applied CD and tap centroid.

A ``P = 64`` acquisition record holds about four million symbols. The
channel emulator writes records of that length in overlap-save blocks
(Dittany-DSP verification notes, section 3), and the model converts bus
words and keeps records in memory a stage at a time. The measured memory
is given in section 10.3.

10.2 Cases
----------

The release cases of ``dv/tests/test_top_release.py`` are listed in the
following table. Each also needs a passing run, every stage equal to the
model, and the superframes that it names.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - test
     - stimulus
     - pass condition
   * - ``test_requirement_channel[qpsk]``, ``[qam16]``
     - 8,000 ps/nm, 15 ps DGD, 500 krad/s SOP, +1.5 GHz, 200 kHz, +80 ppm,
       Es/N0 of BER 1e-3 (QPSK) or 2e-2 (16QAM)
     - penalty at most 0.5 or 0.8 dB over at least 131,072 symbols, RMS
       interpolation phase error at most 1/50 symbol, DD from before lock
       to the end with the taps adapting, timing lock at the end
   * - ``test_timestamp_across_cd``
     - -10,000, -5,000, 0, +5,000 and +10,000 ps/nm, 15 ps DGD, +0.9 GHz,
       +80 ppm
     - every timestamp within 2/64 symbol, one marker latency
   * - ``test_timestamp_cd_and_offset_edge``
     - +10,000 and -10,000 ps/nm, each at +2.5 and -2.5 GHz
     - as above
   * - ``test_timestamp_dgd_pdl``
     - 6,000 ps/nm, 15 ps DGD, 3 dB PDL on other axes, +80 ppm
     - as above
   * - ``test_timestamp_ten_reacquisitions``
     - 6,400 ps/nm, 15 ps DGD, +1.1 GHz, +80 ppm, ten losses of light and
       datapath resets in turn, each lock with its own scan
     - every timestamp of the eleven locks within 2/64 symbol, one marker
       latency for each applied CD and tap centroid
   * - ``test_coarse_offset_edge``
     - +-2.5 and +-2.45 GHz at 3,000 ps/nm, DP-QPSK at Es/N0 12 dB and
       DP-16QAM at 18 dB
     - BER below 1e-4 (QPSK) or 1e-3 (16QAM), FOE_FREQ within 1 MHz
   * - ``test_pdl_singularity``
     - 9 dB PDL behind a 45 degree SOP at 4,000 ps/nm, CMA step doubled
       and dwell of 16,384 clocks
     - a Y reload before lock, BER of each polarization below 1e-2
   * - ``test_negative_cd_scan_iq_swap``
     - +8,400 ps/nm with both polarizations IQ-swapped
     - scan within 200 ps/nm of -8,400, CONJ set, BER below 1e-4
   * - ``test_loop_at_rail``
     - +-100 ppm with TR_RAIL at 80 ppm, then a step to +-60 ppm
     - as ``test_loop_at_rail_recovers`` (section 8.2) with the phase of
       the ``P = 64`` loop
   * - ``test_timestamp_at_rail``
     - clean DP-QPSK, CD 0 set, +-100 ppm with TR_RAIL at 80 ppm, TR_CFG
       at its synthesizer latency of 16, TIMEOUT4 2,048 and TIMEOUT11 256
     - as the ``P = 16`` test of section 8.2, over eight superframes
   * - ``test_timestamp_after_singular_frame_lock``, three seeds
     - clean DP-QPSK, CD 0 set, static Jones rotation of 2.14 rad at a
       phase of 2.86 rad, Y turned a further 2.262 rad, carrier phase
       0.108 rad, input conjugated, first sample at transmit time 55.056
       symbols, TIMEOUT4 2,048, TIMEOUT11 256, other registers at reset
     - a singular reinitialization in FRAME_LOCK, a stamp on at least three
       of the six superframes after lock, every delivered timestamp within
       2/64 symbol
   * - ``test_qam16_clean_channel[reset]``, ``[sweep]``
     - clean DP-16QAM, CD 0 set, no offset, a static carrier phase, every
       register at reset but CTRL (RUN, MOD16, CD_FIXED, TR_LOOP) and
       CD_SET 0, or the 16QAM settings of the other cases
     - over ten superframes from the third after lock a BER of at most
       7.2e-5 on the LLR signs, CPR_SLIPS zero and lock held, stages match
   * - ``test_requirement_channel_reset_config``, seeds 4621, 4622 and
       4623
     - the channel of ``test_requirement_channel[qam16]`` at Es/N0 13.51 dB
       (theory for 2e-2 plus 0.8 dB), every register at reset but CTRL
       (RUN, MOD16, TR_LOOP), so the CD is scanned and the ADC model takes
       the synthesizer latency of 16 that TR_CFG holds at reset
     - first LLR within 24,000 clocks of reset, with the signal present
       from the first ADC word, penalty at most 0.8 dB over the nine
       superframes after lock, LOCKED with frame lock and no retry
       or abort beat for 18 superframes, stages match
   * - ``test_requirement_channel_reset_phase_error``, the same seeds
     - the runs above
     - RMS interpolation phase error at most 1/50 symbol over the nine
       superframes and over the 18
   * - ``test_protection_switch_to_new_cd``
     - loss of light in mid-superframe at +5,600 ps/nm, return at -7,600
     - as the ``P = 16`` test of section 8.2
   * - ``test_acquisition_requirement_channel``, eight seeds
     - the channel of ``test_requirement_channel[qpsk]`` at the DP-QPSK
       operating point (theory for 1e-3 plus 0.5 dB), signal after a dark
       start as in ``make acq``
     - first LLR within 24,000 clocks of the signal, LOCKED at the end
   * - ``test_acquisition_from_reset_with_lag``, ten seeds
     - the channel of ``test_acquisition_requirement_channel``, signal
       from the first ADC word, every register at reset but CTRL (RUN,
       TR_LOOP), ADC model at the synthesizer latency of 16
     - first LLR within 24,000 clocks of the first ADC word, no FAIL,
       RETRY_COUNT zero
   * - ``test_cd_scan_under_dgd[p8300]``, ``[m6100]``
     - +8,300 and -6,100 ps/nm, 15 ps of static DGD with the principal
       states at 45 degrees to the lanes, Es/N0 12 dB
     - first scan without FAIL and within 200 ps/nm of the fiber, lock
       with RETRY_COUNT zero
   * - ``test_top_cd_sign.py::test_cd_sign_p64``, three cases
     - -4,000 and +4,000 ps/nm, and +4,000 with both polarizations
       IQ-swapped, as ``test_cd_sign_p16`` (section 8.2)
     - as ``test_cd_sign_p16``

The equalizer loop in DD is measured at ``P = 64`` by the unit tests
``test_eq_unit.py::test_dd_loop_latency`` and ``test_loop_latency``, which
run with ``make sweep``. In the penalty cases the taps equal the model's
at every change in DD, and the model's loop has the latency that those
unit tests compare the RTL with.

10.3 Memory of a run
--------------------

The figures below are peak resident memory measured with
``/usr/bin/time -v``. The emulator rows are for the record of one
``P = 64`` acquisition run of ``make acq`` (61,923 clocks, about four
million symbols). Before the blocks, the emulator was run on one eighth and
one quarter of that record only, because the whole record did not fit
beside the other work on the machine. The last two rows are replays of every
stage of ``P = 64`` records of ``make sweep``, run by hand
(``python3 -m dtmodel.check`` with ``--P 64``), which took 38.5 s and
1 minute 55 seconds. The
simulation and the ADC model of a ``P = 64`` run have no figure yet.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - part
     - before
     - after
   * - channel emulator, one eighth of the record
     - 0.91 GB
     - whole record 0.92 GB
   * - channel emulator, one quarter of the record
     - 2.77 GB
     -
   * - model replay of a ``P = 16`` run of 27,000 clocks
     - 0.86 GB
     - 0.34 GB
   * - model replay of the ``P = 64`` record of ``test_timestamp_dgd_pdl``
       (9,479 clocks)
     -
     - 0.51 GB
   * - model replay of the ``P = 64`` record of
       ``test_requirement_channel[qam16]`` (25,435 clocks)
     -
     - 0.96 GB

10.4 Results
------------

The product build of commit ``9d6333a``, whose RTL is that of this
release, took 25 minutes beside other jobs on the shared machine. The
release cases that the changes of this release touch ran on it with
``pytest -m sweep`` in two parts, six and five side by side, in 7 and 21
minutes, with the results in the following table. Every passing run matched
the model at every stage it checks, and the decision-error test at every DD
exit of the reset configuration gave the outcome that the model gives from
the recorded powers.

====================================================== ====== ====================================
test                                                   seeds  result
====================================================== ====== ====================================
``test_timestamp_after_singular_frame_lock``           3      pass, worst 0.25/64 over 18 stamps
``test_timestamp_after_singular_frame_lock_offset``    3      pass, worst 0.23/64 over 18 stamps
``test_acquisition_from_reset_with_lag``               10     10 pass, first LLR 8,091 to 9,327,
                                                              no retry
``test_requirement_channel_reset_config``              16     16 pass, 0.38 to 0.44 dB, first LLR
                                                              10,127 to 11,198, decision-error
                                                              power 476 to 512 against 674
``test_outputs_two_symbols_apart``                     3      3 pass, LOCKED at 3,773 in the first
                                                              attempt
``test_qam16_clean_channel``                           2      2 pass, BER 0
``test_pdl_singularity``                               1      fails (section 12.2)
====================================================== ====== ====================================

The row delay test reloaded the Y row in CMA on seed 4964 of the
acquisition from reset (first LLR 8,091 clocks, 29,338 with one retry on
the build of ``c6b5c64``), on seed 4621 of the reset configuration (lock
at 10,209 with 0.41 dB, no frame lock before) and on seeds 5312 and 5313
(first attempt, where the earlier build needed a retry). The other seeds
gave the same figures as on the build of ``c6b5c64``, and the singular
stamp seeds still fire in FRAME_LOCK. The same cases ran on the build of
commit ``6f86327``, which held the decision-error test without the row
delay test, with the figures of the build of ``c6b5c64`` on every seed.
The paragraphs below record the earlier product builds.

The product build of commit ``c6b5c64`` took 32 minutes beside other jobs on the shared machine. The
release cases that the changes of the previous release touched ran on it with
``pytest -m sweep -n 6`` in 18 minutes, with the results in the following
table. Every passing run matched the model at every stage it checks.

====================================================== ====== ====================================
test                                                   seeds  result
====================================================== ====== ====================================
``test_timestamp_after_singular_frame_lock``           3      pass, worst 0.25/64 over 18 stamps
``test_timestamp_after_singular_frame_lock_offset``    3      pass, worst 0.23/64 over 18 stamps
``test_acquisition_from_reset_with_lag``               10     9 pass, the same clocks as on
                                                              ``ee51ffc``; 4964 expected failure
``test_requirement_channel_reset_config``              16     15 pass, 0.37 to 0.45 dB, first LLR
                                                              10,127 to 11,198; 4621 expected
                                                              failure
``test_outputs_two_symbols_apart``                     3      5311 pass; 5312 and 5313 expected
                                                              failures
====================================================== ====== ====================================

Seed 4625 of the reset configuration, which failed at the PLL timeout on
earlier builds with both outputs on X two symbols apart, now locks at
10,139 clocks with 0.42 dB, after the singularity test at every shift.
On the build of ``06c2cdc`` (the design before the restart of the
curvature filter) the three seeds of the offset case gave stamps up to
-20.08, +2.94 and +8.00/64 symbol, and the extended reset configuration
failed on 4621 and 4625 only. The cases below were not run again on this
release's RTL.

The product build of commit ``ee51ffc`` took 13 minutes. The tests of ``make acq`` and ``make sweep`` ran on it with
``pytest -m sweep`` in two parts, five and six side by side, in 5 and 16
minutes. ``test_timestamp_ten_reacquisitions`` was run again alone,
because in the six-job part it shared its run folder with the ``P = 16``
test of the same name, which a folder per test module now prevents. Every ``make acq`` seed reached the first LLR in
8,056 to 8,243 clocks without a retry, and cd_m6800 failed only its BER
check again (1.11e-4 over 62,992 bits). ``test_acquisition_from_reset_with_lag``
passed on nine of its ten seeds in 8,111 to 9,326 clocks. Seed 4962, whose
Y output CMA leaves a symbol off, now holds FRAME_SRCH for the row move and
takes its coarse estimate on aligned outputs (+1,529 MHz for +1,500), and
the six seeds with both outputs on one polarization a symbol apart were
separated by the singularity test at a shift in CMA. Seed 4964 fails
(section 12.2). ``test_timestamp_after_singular_frame_lock`` passed on its
three seeds. The eleven unit cases of ``test_eq_unit.py`` in the sweep
failed in the six-job part because two workers built one harness at once,
and all 15 sweep cases of that file passed when run again with one job.
The release cases that fail are listed in section 12.3, and the README gives
each figure. The paragraphs below record the earlier product builds.

The product build of commit ``14fac20`` took 11 minutes. ``make acq`` ran its
eight seeds on it, two side by side, in 3 minutes: every seed reached the
first LLR in 8,056 to 8,202 clocks without a retry, and cd_m6800 failed
only its BER check (1.11e-4 over its first 62,992 bits against 1e-4).
``make sweep`` then ran every test with the sweep mark, three side by side,
in 31 minutes: 61 passed, 11 failed, 4 were expected failures and 5
unexpected passes. The README gives each figure. The failures are the
DP-16QAM requirements' channel, DP-16QAM at ±2.45 GHz, the stamps at
-10,000 and 0 ps/nm across CD (2.31 and 2.62/64 symbol), at -10,000 ps/nm
with -2.5 GHz (3.55/64) and over ten re-acquisitions (2.30/64 over 32
stamps), the PDL singularity case, the rail recovery at both signs and the
acquisition seed above. The DP-QPSK penalty on the requirements' channel
is 0.36 dB with an RMS phase error of 9.88/1024 symbol. The later
commits of the unwrap of the equalizer delay, the ``eqa_reload`` rule,
the miss count of dt_ctl (Design Review, section 13) and the valid bit of
the equalizer delay (Design Review, section 15) were not run at
``P = 64``. The paragraphs below record the earlier product build.

The RDE step of 6 was tried on the product build of commit ``7abdb76``
(the reset step of 7) by writing EQ_DD_CFG = 0xFF000606 before CTRL, in
runs outside any make target. The tests themselves were not changed
otherwise, and in the reset-configuration runs that locked every stage
matched the model. The
results for the reset configuration of
``test_requirement_channel_reset_config`` (Es/N0 13.51 dB) are given in
the following table. The seeds 4624 to 4626 are not in the test. Seed 4626
was not run.

====== ============ ======== =========== ================ ==========================
seed   first LLR    penalty  BER         RMS phase error  result
====== ============ ======== =========== ================ ==========================
4621   none         none     none        none             no frame lock, section 12.2
4622   10,329       0.44 dB  1.65e-2     7.82/1024        pass
4623   10,788       0.42 dB  1.63e-2     5.57/1024        pass
4624   10,937       0.44 dB  1.65e-2     25.66/1024       phase error over the limit
4625   none         none     none        none             PLL timeout, section 12.2
====== ============ ======== =========== ================ ==========================

The product build of commit ``97a1ddc``, with the new reset value, took
55 minutes with three compile jobs on the shared machine.
``test_requirement_channel_reset_config`` then ran its three seeds on it,
side by side, in 5 minutes 12 seconds, with CTRL alone written. Seeds 4622
and 4623 gave the figures of the table above to the clock and the
hundredth of a dB, with every stage matching the model, and 4621 failed in
FRAME_LOCK as before. The seeds 4624 and 4625,
``test_requirement_channel`` and ``test_requirement_channel_reset_phase_error``
did not run on this build. The ``P = 16`` tests of DP-16QAM that ran on the
new reset value all passed: ``test_qam16_cd_scan_end_to_end[short]`` with
0.59 dB, ``test_swapped_inputs_dd[qam16_iq]`` with 0.66 dB and
``test_coarse_offset_edge_locks[qam16_p2p50]`` with 0.49 dB, together with
``test_top_apb.py`` and, at ``P = 4``, ``test_top_reset_values.py``.

The product build of commit ``25341c9``, whose RTL, testbench and
checkers are those of this release, took 41 minutes 40 seconds with three
compile jobs on the shared machine. ``make acq`` and the 26 release cases of
``dv/tests/test_top_release.py`` (``make sweep``) then ran on it, three runs
side by side, in 31 minutes. An earlier build of ``6d8a792`` lost its
frontend to the kernel for memory and was stopped before any run.

The cases ``test_cd_sign_p64``, ``test_cd_scan_under_dgd`` and
``test_acquisition_requirement_channel`` were added with the fiber's sign of
the dispersion and the tone-matrix metric of dt_cde, and none of them has
run on a product build of that design. The first two ran on the build of
the design before both changes, where every one of the five cases failed
on the sign: a fiber of -4,000 ps/nm scanned at +4,060 and CD_SET at
-4,000 found no lock in 24,000 clocks, +4,000 scanned at -4,020, the
conjugated +4,000 gave CDE_RESULT.CD +3,960 and CD_CHANNEL -3,960, and the
scans behind 15 ps of DGD found -8,160 for +8,300 and +5,680 for -6,100
without a flat metric.

``make acq`` ran the eight named seeds on the build of ``25341c9``, two
side by side, in 8 minutes 51 seconds, and gave the same clocks, retries
and dwells as on the earlier build of ``b690f19``. The figures are given in the following table, in
clocks from signal present to the first LLR, with the sequencer's
dwell in CD_SCAN, TIMING, CMA, FRAME_SRCH and DD.

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 40 20

   * - seed
     - clocks
     - retries
     - dwell (CD_SCAN, TIMING, CMA, FRAME_SRCH, DD)
     - result
   * - cd_m9600
     - 8,129
     - 0
     - 2,080, 72, 4,098, 340, 514
     - pass
   * - cd_m6800
     - 8,184
     - 0
     - 2,080, 136, 4,098, 332, 512
     - pass
   * - cd_m3400
     - 8,106
     - 0
     - 2,080, 72, 4,098, 316, 514
     - pass
   * - cd_m0600
     - 7,987
     - 1
     - 2,080, 2, 4,096, 270, 512
     - fail
   * - cd_p1800
     - 8,122
     - 0
     - 2,080, 136, 4,098, 268, 514
     - pass
   * - cd_p4400
     - 8,184
     - 0
     - 2,080, 136, 4,098, 330, 514
     - pass
   * - cd_p7200
     - 8,202
     - 1
     - 2,080, 200, 4,098, 286, 514
     - fail
   * - cd_p9800
     - 8,261
     - 0
     - 2,080, 200, 4,098, 344, 512
     - pass

Every seed reached its first LLR within 8,261 clocks, against 24,000. In
cd_m0600 and cd_p7200 the receiver left lock with CAUSE SLIP within one
superframe of the first LLR (STATUS 0x02004842, an abort beat after 144
and 176 beats) and retried, and no marker followed before the end of the
run, so the two seeds fail the test's check of no retry. Their records are
read in the table at the end of this section.

The release cases ran in three chains: the DP-QPSK requirements' channel
alone, four long cases in a row, and the other 21 on two workers. Their
figures are given in the following table. 14 of the 26 pass. The marker
latency was one value in every case that gave stamps, 69 clocks in all
but ``m10000_p2p50``, where it was 70.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - case
     - figures
     - result
   * - ``test_requirement_channel[qpsk]``
     - penalty 0.24 dB (BER 1.32e-3 over 141,732 symbols), RMS phase error
       40.83/1024 symbol over 1,299 words in DD, scans 8,200, 8,000 and
       7,880 ps/nm, lock at clock 11,721
     - fails on the phase error
   * - ``test_requirement_channel[qam16]``
     - no lock by clock 24,011 (STATUS 0x000a0465), scans 7,920 and
       8,020 ps/nm
     - fails
   * - ``test_timestamp_across_cd`` at -10,000, -5,000, +5,000 and
       +10,000 ps/nm
     - worst 1.88, 1.22, 0.66 and 1.66/64 symbol (means -0.30, 0.52,
       -0.47 and -0.46), scans -10,100, -5,000, 4,700 and 10,000 ps/nm
     - pass
   * - ``test_timestamp_across_cd[zero]``
     - lock at 8,633, lost with CAUSE SLIP before a complete superframe
       (STATUS 0x02004802), scan 240 ps/nm
     - fails
   * - ``test_timestamp_cd_and_offset_edge`` at +10,000 ps/nm with
       +2.5 and -2.5 GHz, and -10,000 ps/nm with +2.5 GHz
     - worst 1.25, 1.59 and 0.84/64 symbol
     - pass
   * - ``test_timestamp_cd_and_offset_edge[m10000_m2p50]``
     - stamps 1.28, 2.28, -0.81 and 0.22/64 symbol, scan -9,940 ps/nm
     - fails (2.28 against 2)
   * - ``test_timestamp_dgd_pdl``
     - one stamp of -29.66/64 symbol, then lock lost with CAUSE SLIP,
       scan 5,920 ps/nm
     - fails
   * - ``test_timestamp_ten_reacquisitions``
     - 35 markers, 24 complete superframes and 10 abort beats over the
       run; after three of the losses no marker came within the wait
       (clocks 27,411, 36,757 and 45,588)
     - fails
   * - ``test_coarse_offset_edge``, DP-QPSK at +2.5, -2.5, +2.45 and
       -2.45 GHz
     - FOE_FREQ within 630 of the offset's word, BER 3.2e-5 to 5.3e-5
     - pass
   * - ``test_coarse_offset_edge[qam16_m2p50]``
     - FOE_FREQ -1,638,226 for -1,638,400, BER 2.86e-4
     - passes
   * - ``test_coarse_offset_edge`` DP-16QAM at +2.5, +2.45 and -2.45 GHz
     - no lock (STATUS 0x000704e6), and lock lost with CAUSE SLIP after
       one and two superframes (BER 0.27 and 0.26)
     - fail
   * - ``test_pdl_singularity``
     - one Y reload at 2,763, no lock by 24,011 (STATUS 0x000008ea)
     - fails
   * - ``test_negative_cd_scan_iq_swap``
     - scan -8,400 ps/nm, CONJ 1, BER 1.06e-5
     - passes
   * - ``test_loop_at_rail[plus100]`` and ``[minus100]``
     - lock held over 131 and 124 superframes; after the step to ±60 ppm
       the word misses by 11,480 against 4,295 (+100) and the phase by 386
       against 12/1024 (-100)
     - fail
   * - ``test_protection_switch_to_new_cd``
     - relock in 8,058 clocks at -7,580 ps/nm, latency 69 before and after
     - passes

The curvature term of the timestamp (Design Review, row 65) brought the
stamps of ``p05000`` from a steady -4.41 to -4.66/64 symbol on the earlier
build to -0.41 to -0.66/64, and those at -10,000 and +10,000 ps/nm within
the limit. The stamp of ``test_timestamp_dgd_pdl`` near half a symbol fits
an output that has settled a symbol off the other (section 12.1), which
moves the equalizer delay by half a symbol.

The records of the failing runs of the earlier ``b690f19`` build, whose
failures recur unchanged above, were read afterwards: the
sequencer's STATUS trace, the events and ``ctl_*`` nets, and the mean
power of each dt_mimo output per 1,024 clocks (per 512 clocks for
``test_timestamp_dgd_pdl``). Every failure that loses
lock does so with CAUSE SLIP 864 to 896 clocks after DD entry, and in
each of them the dt_mimo output power climbs from about 14,600 in CMA to
17,500 or more within those clocks. In the runs that hold lock
(``test_requirement_channel[qpsk]``, ``test_timestamp_across_cd[p05000]``)
it stays between 15,100 and 15,830 in DD. The timing loop is off in the
``make acq`` runs, so the loop is not the cause there. The
``test_timestamp_dgd_pdl`` record was replayed through the model
(``python3 -m dtmodel.check`` with ``--P 64``), and all 12 stages match it,
so there the RTL follows the model and the loss comes from the specified
algorithm or its settings. The records of
``test_acquisition_time_p64[cd_m0600]``, ``test_timestamp_across_cd[zero]``,
``test_requirement_channel[qam16]`` and ``test_pdl_singularity`` were
replayed the same way, and every stage
matches the model in each (dt_dmap is not exercised in the last two, which
give no beat). The findings are given in the following table, with
clocks counted from the start of each run.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - where it fails
   * - ``test_acquisition_time_p64[cd_m0600]``
     - DD from clock 7,866, LOCKED at 8,577, lock lost with CAUSE SLIP and
       the abort beat at 8,732. dt_mimo power 14,980 in the last 1,024
       clocks of CMA and carrier, 18,050 from 8,192. Every stage matches
       the model.
   * - ``test_acquisition_time_p64[cd_p7200]``
     - DD from 8,083, LOCKED at 8,793, lost with CAUSE SLIP at 8,979.
       dt_mimo power 14,770, then 17,510.
   * - ``test_timestamp_across_cd[zero]``
     - DD from 8,023, lost with CAUSE SLIP at 8,887 before LOCKED.
       dt_mimo power 14,950, then 18,470 and 24,460 (X output). Every
       stage matches the model.
   * - ``test_timestamp_dgd_pdl``
     - one singular reload in CMA at 4,722 (the two outputs correlate at
       0.97 before it and 0.02 after it), DD from 8,119, LOCKED at 8,695,
       lost with CAUSE SLIP at 9,008. dt_mimo power 14,780, then 19,710
       and 27,270. Every stage matches the model.
   * - ``test_requirement_channel[qam16]``
     - RDE from 6,646, CARRIER from 9,402 to its timeout at 17,594
       (FAIL_STATE CARRIER), then a second scan and CMA, and no lock by
       24,011. dt_mimo power varies between 7,700 and 10,300 in RDE and
       CARRIER. Every stage matches the model. By clock 3,644 of CMA both
       outputs carry the same transmitted polarization one symbol apart
       (output correlation 0.93, then 0.99 from 5,600 on). The tap rows
       correlate at only 0.00 to 0.02 at lag zero (0.87 to 0.92 two taps
       apart), so the singularity test of section 4.7.8 of the Design
       Specification, which compares the rows at lag zero against 3/4,
       never fires. The coarse offset is then taken from one good and one
       misaligned training (1.106 GHz for 1.5), and the pilot loop settles
       0.80 GHz low, one turn between pilots, where its estimates agree.
       A test of the outputs' correlation at lags of -1, 0 and +1 symbol
       fires in the three collapsed records of this section and in none of
       the other nine when evaluated on the records, but it has not run in
       a simulation and is not part of this design.
   * - ``test_pdl_singularity``
     - singular reloads at 2,762 and 7,137 in CMA, FRAME_SRCH from 18,934
       for 2,494 clocks, PLL from 21,574 and still not left at the poll
       limit of 24,011. dt_mimo power 280,000 to 370,000 per output from
       3,072 on, against about 14,600 in the other DP-QPSK runs. dt_eqa
       asks for 17 recentering moves about every 265 clocks, mostly
       alternating in direction, eight from 2,697 to 4,551 and nine from
       20,860 on. dt_tr acknowledges each within 7 clocks, except the
       request of 4,551, which it holds until 20,603. Every stage matches the model (dt_dmap gives no beat).

The records of the rail cases were not read.


11 Layout
=========

11.1 Method
-----------

``make pnr`` lays out every module of ``PNR_MODULES`` with the stock
OpenROAD flow scripts on ASAP7, one at a time (``PNR_JOBS``) with four
threads each (``PNR_CORES``), and then runs ``make gate`` (section 11.4).
``syn/pnr.sh`` takes one job, written ``MODULE:P`` with optional
``NAME=VALUE`` parameters, in its own folder under ``build/pnr``. It runs
the flow's synthesis, the flow to the final report, ``syn/pnr_sta.tcl``,
``syn/pnr_report.py`` and ``dv/gate/reset_check.py``, and a job fails at
the first failing step. Any failed job fails the target. ``syn/config.mk``
holds the settings, which are the same for every module and are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - value
   * - front end and synthesis
     - ``read_slang`` (``SYNTH_HDL_FRONTEND = slang``),
       ``SYNTH_ARGS = -noabc -booth``, no adder map (``ADDER_MAP_FILE``
       empty)
   * - corners
     - WC (slow, 0.63 V, 100 C) for synthesis and repair, WC and BC
       (fast, 0.77 V, 25 C) for timing (``CORNERS = WC BC``)
   * - cells
     - the platform's list of unused cells, less the hold buffers
       ``HB1xp67`` to ``HB4xp67``
   * - macros
     - ``fakeram7_256x32`` through ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``, in the library lists of both corners,
       ``MACRO_PLACE_HALO = 2 2``, ``GDS_ALLOW_EMPTY = fake.*``
   * - floorplan
     - 40% core utilization and a placement density of 0.60, except
       ``dt_ctl_snap``, whose die of 540 x 540 um is set by its 20,562 pins
   * - timing repair
     - hold margin of 20 ps (``HOLD_SLACK_MARGIN``), buffer limit of 100%
       of the instances (``syn/pnr_repair.tcl``, the flow's default is 20%)
   * - size limit
     - 60,000 cells after the flow's synthesis (``PNR_MAX_CELLS``)
   * - constraints
     - ``syn/dt_rx.sdc``, the port delays of the Interface Specification,
       section 2.6, with no timing exception

An input that feeds a register directly meets the 50 ps minimum input
delay behind about 200 ps of clock insertion delay at WC. A module whose
inputs are registered, such as ``dt_eqa_energy`` with 2,560 input bits,
then needs several hold buffers per input. With ``BUFx2`` alone the repair
of that module stopped at the flow's buffer limit, at 20% and again at
100%, with 138 ps of hold still missing. With the hold buffers allowed it
met hold after clock-tree synthesis with 6,213 of them.

A layout takes about 18 GB of memory at 60,000 cells on this machine, and
the detailed routing of ``dt_foe`` at ``P = 4`` (35,300 cells) reached
12.6 GB with four threads. A module whose synthesized netlist is larger
than ``PNR_MAX_CELLS`` therefore fails after synthesis with its cell count,
without layout. The limit can be raised on a larger machine.

After the flow, ``syn/pnr_sta.tcl`` reloads the routed design with the
parasitics extracted by the flow, reports the worst slack and total
negative slack of setup and hold at each corner, and counts the signal
nets with two or more pins and no routed wire. ``syn/pnr_report.py`` reads
that report, the final report of the flow and the router's logs, prints
the figures of section 11.3 and appends them to ``build/pnr/summary.tsv``.
It fails on a missing report or figure, on negative slack at either corner,
on a DRC or antenna violation left by the router and on an unrouted net.
The count was checked on the placed design of ``dt_cdg`` before routing,
where it reported 15,314 unrouted nets.

The snapshot RAM of ``dt_ctl_snap`` (1,024 words of 32 bits) is mapped to
four ``fakeram7_256x32`` macros. For layout the flow reads
``syn/dt_ram_1p_macro.v`` in place of the behavioral wrapper. It enables
only the addressed bank of 256 words and selects the read data by the bank
of the last access. The macro's Liberty model is characterized at the
typical corner only, so its pins are timed with the same figures at WC and
BC.

``dv/gate/reset_check.py`` then simulates the routed netlist
(``6_final.v``) in Icarus Verilog with the PDK's cell models and
``dv/gate/fakeram7_256x32.v``, a model of the macro that reads before it
writes and holds its read data while disabled, as the behavioral wrapper
does. Every flop and every input starts unknown, reset is asserted for four
clocks, and the inputs are set to zero as it is released. The listed control
outputs of the module must be known at the release and one clock after it.
The other outputs are data, and the check lists those still unknown after
64 more clocks without failing on them. A module listed with no control
output is a datapath stage without reset, and every one of its outputs must
then be known after the 64 clocks. A module that is not listed, a listed
name that is not a port of the netlist, and a run in which reset is never
asserted fail the check.

11.2 Modules
------------

The receiver at ``P = 64`` is millions of cells, so ``make pnr`` takes it
unit by unit. Each unit is listed whole, at ``P = 4`` where the product
size is too large (``PNR_UNITS``), and the submodules of the units follow
(``PNR_PARTS``), at ``P = 64`` where their logic grows with ``P`` and at
``P = 4`` otherwise. Only ``dt_cdg``, ``dt_foe`` and ``dt_dmap`` are below
the size limit whole, so the nine other units fail ``make pnr`` at the
limit and are laid out only in parts. The following table gives the cell
counts of the units at ``P = 4`` from ``make synth``, which are close to
those of the flow's synthesis, and the parts listed for each.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - unit
     - cells
     - parts in ``PNR_PARTS``
   * - ``dt_fe``
     - 235,955
     - ``dt_fe_lane:4``, ``dt_fe_loop:4``, ``dt_fe_los:4``
   * - ``dt_cdc``
     - 247,889
     - ``dt_cdc_rot:4`` (forward and ``CONJ=1``), ``dt_cdc_bfly:4``,
       ``dt_cdc_bank:4``
   * - ``dt_cdg``
     - 15,130 at ``P = 64``
     - whole (``dt_cdg:64``)
   * - ``dt_cde``
     - 362,523
     - ``dt_cde_tree:64``, ``dt_cde_tone:4``
   * - ``dt_tr``
     - 202,924
     - ``dt_tr_loop:64``, ``dt_tr_det:4``, ``dt_tr_tone:4``,
       ``dt_tr_farrow:4``
   * - ``dt_mimo``
     - 582,404
     - none, the unit is one module
   * - ``dt_eqa``
     - 1,231,098 with RAM macros
     - ``dt_eqa_energy:64``, ``dt_eqa_tap:4``, ``dt_eqa_cma:4``,
       ``dt_eqa_dd:4``, ``dt_eqa_ctr:4``
   * - ``dt_fsync``
     - 124,066
     - ``dt_fsync_heap:64``, ``dt_fsync_quad:4``, ``dt_fsync_ts:4``
   * - ``dt_foe``
     - 35,300
     - whole (``dt_foe:4``), ``dt_foe_lanes:64``
   * - ``dt_cpr``
     - about 546,000 (96,608 without its two searches)
     - ``dt_cpr_slip:64``, ``dt_cpr_vv:4``, ``dt_cpr_bps_grid:4``,
       ``dt_cpr_bps_phase:4``, ``dt_cpr_bps_min:4``, ``dt_cpr_confirm:64``,
       ``dt_cpr_unwrap:64``, ``dt_cpr_pilot:64``, ``dt_cpr_perr:4``
   * - ``dt_dmap``
     - 51,531
     - whole (``dt_dmap:4``), ``dt_dmap_noise:64``
   * - ``dt_ctl``
     - 105,435
     - ``dt_ctl_snap:64``, ``dt_ctl_regs:4``, ``dt_ctl_seq:4``,
       ``dt_ctl_mon:64``

The parts leave logic out of layout in every unit that is not laid out
whole: the unit's own logic outside its submodules (the bank multiply of
``dt_cdc``, the scan of ``dt_cde``, the glue of ``dt_fe``, ``dt_eqa`` and
``dt_cpr``), ``dt_mimo`` entirely, and the submodules above the size limit
at ``P = 4``, which are ``dt_eqa_upd`` (294,291 cells), ``dt_eqa_sing``
(200,803), ``dt_eqa_cent`` (97,072), ``dt_eqa_det`` (63,827, and 89,178 in
``dt_ctl_dgd``) and ``dt_fsync_srch`` (82,389). These counts are from the
runs of ``make synth``.

11.3 Results
------------

The jobs below were run through ``syn/pnr.sh`` with the settings of
section 11.1, several side by side with two to four threads each, on the
RTL and settings of this release. The list of ``make pnr`` was not run in
one go. The routed modules are given in the following table. Setup and
hold slacks come from ``syn/pnr_sta.tcl`` with the extracted parasitics,
cells exclude the fill and tap cells, and power is the flow's estimate at
WC with its default switching activity.

.. list-table::
   :header-rows: 1
   :widths: 16 6 9 12 12 12 12 9 8

   * - module
     - P
     - cells
     - area (um2), utilization
     - setup WNS at WC, BC (ps)
     - hold WNS at BC, WC (ps)
     - total negative slack
     - power at WC (mW)
     - DRC, antenna, unrouted
   * - ``dt_cdc_bank``
     - 4
     - 4,672
     - 633, 47%
     - 1,226.5, 1,644.5
     - 33.1, 29.9
     - 0
     - 1.56
     - 0, 0, 0
   * - ``dt_cdc_bfly``
     - 4
     - 4,088
     - 602, 50%
     - 1,247.6, 1,663.1
     - 33.1, 32.8
     - 0
     - 0.72
     - 0, 0, 0
   * - ``dt_cdc_rot``
     - 4
     - 20,129
     - 2,363, 43%
     - 397.2, 1,291.6
     - 55.1, 101.1
     - 0
     - 8.50
     - 0, 0, 0
   * - ``dt_cde_tree``
     - 64
     - 10,615
     - 1,445, 46%
     - 571.1, 1,352.8
     - 43.7, 63.0
     - 0
     - 4.90
     - 0, 0, 0
   * - ``dt_cdg``
     - 64
     - 16,922
     - 2,412, 41%
     - 879.6, 1,753.6
     - 27.4, 53.1
     - 0
     - 9.31
     - 0, 0, 0
   * - ``dt_ctl_seq``
     - 4
     - 4,271
     - 492, 46%
     - 289.4, 1,145.5
     - 34.8, 19.4
     - 0
     - 1.26
     - 0, 0, 0
   * - ``dt_eqa_energy``
     - 64
     - 20,397
     - 3,167, 58%
     - 844.8, 1,733.1
     - 53.5, 94.5
     - 0
     - 39.50
     - 0, 0, 0
   * - ``dt_eqa_tap``
     - 4
     - 11,110
     - 1,367, 40%
     - 580.6, 1,363.4
     - 52.2, 106.5
     - 0
     - 3.61
     - 0, 0, 0
   * - ``dt_fe_los``
     - 4
     - 13,750
     - 1,777, 42%
     - 960.9, 1,544.7
     - 28.4, 58.8
     - 0
     - 5.17
     - 0, 0, 0
   * - ``dt_tr_loop``
     - 64
     - 18,287
     - 2,564, 43%
     - 60.6, 832.8
     - 28.0, 67.1
     - 0
     - 3.31
     - 0, 0, 0

Every routed module passed the reset check of section 11.1. Its control outputs were known at the release of reset and one clock after it, and the outputs of the stages listed without control outputs were known after the flush. The bank data of ``dt_cdg``, which loads only on a CD load, was the one data output still unknown after the flush.

The jobs of ``make pnr`` that did not pass are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - job
     - outcome
   * - ``dt_foe:4``
     - placed, clock tree and global routing done, then the detailed routing
       was stopped by the kernel for lack of memory after 18 minutes at a
       peak of 12.6 GB with four threads, while other layouts and
       synthesis runs shared the machine
   * - ``dt_fsync_heap:64``
     - the detailed routing was stopped by the kernel for lack of memory
       while other layouts shared the machine
   * - ``dt_dmap_noise:64``
     - the detailed routing was stopped by the kernel for lack of memory
       after 49 minutes at a peak of 8.3 GB, while other layouts shared the
       machine, in an earlier round with ``BUFx2`` as the only hold buffer
   * - ``dt_cpr_vv:4``
     - stopped in detailed routing at half of its first pass (1,313
       violations, 8.5 GB with four threads), to leave memory to the CI run
   * - ``dt_fe_lane:4``
     - the flow's synthesis stops, because Yosys infers the 64-phase
       constant table of ``dt_fe_taps`` (5,248 bits) as a ROM and the
       flow refuses a memory above 4,096 bits (``SYNTH_MEMORY_MAX_BITS``).
       The table is logic in ``make synth``. Splitting it so that no
       single table passes the limit was not done.
   * - ``dt_fe:4``, ``dt_cdc:4``, ``dt_cde:4``, ``dt_tr:4``, ``dt_mimo:4``,
       ``dt_eqa:4``, ``dt_fsync:4``, ``dt_cpr:4``, ``dt_ctl:4``
     - not run. Their cell counts in ``make synth`` (section 11.2) are above
       the limit of 60,000, so each fails after the flow's synthesis.
   * - the other parts of ``PNR_PARTS`` and ``dt_dmap:4``
     - not run in the time available

11.4 Netlist test
-----------------

``make gate`` (``syn/gate.sh``) synthesizes the receiver at ``P = 4`` with
the short frame of the ``P = 4`` tests to Yosys generic gates, one unit per
run, two runs at a time within 7 GB (``GATE_MEM_KB``), with the Booth
multipliers and prefix trees of ``make synth``. The RAM wrappers are
synthesized to flops, because as black boxes their instances would share
one set of port widths. ``test_top_gate.py::test_qpsk_cd_fixed_gate_p4``
then runs the scenario of ``test_qpsk_cd_fixed_p4`` (seed 111, APB set-up,
lock, framing, every stage but the scan against the model, BER and marker
latency on the AXI output) on the netlist, with only the top's checker
bound, because the unit checkers name nets that synthesis removes. The
test carries the marker ``gate`` and is left out of ``make test`` and
``make test-full``.

The netlist was built in 73 minutes with 5,556,313 cells (231,771 flops)
at a peak of 5.7 GB (the ``dt_cpr`` run). The whole top in one Yosys run
stopped at the 7 GB limit in technology mapping. The Verilator build of
the testbench on the netlist stopped with ``std::bad_alloc`` at 7 GB after
46 s, so the test fails and no synthesized netlist has passed a top-level
test (section 12.3). The same scenario passes on the RTL.

12 Known issues
===============

The open items of sign-off are listed in the following table, each with
its reason. The failing tests, the missed targets and the weaknesses found
by analysis follow in sections 12.2 to 12.4, each with its figure.

12.1 Open items of sign-off
---------------------------

The open items are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - issue
     - reason
   * - ``make coverage`` has not passed on this design (section 4.3). Its
       run on the present tests was interrupted after 1 hour 7 minutes,
       before any ``P = 16`` test, with one failed test.
     - The shared machine had no free memory, and the run could not end
       before the ``P = 64`` product build. The ``P = 64`` coverage build of
       ``test_cpr_unit`` was ended by a SIGTERM of unknown origin. dt_tr is
       at 96.7% of branches on the tests that ran.
   * - Under coverage the data of ``test_cde_unit.py`` is not merged, and
       the report does not notice it.
     - ``build()`` of that file takes its folder as a default argument, so
       the plugin's move of ``BUILD`` does not reach it. Its harness is
       built with the coverage flag in ``build/cde_unit``, outside
       ``build/coverage``, and its runs write ``coverage.dat`` in the
       working folder instead of a file of their own. The report checks
       only the runs that the plugin recognized. Found in the run of
       section 4.3, after the file was added to the list.
   * - At ``P = 4`` ``test_qpsk_timing_loop_p4`` (seed 116) fails its
       acquisition in the pilot PLL state (FAIL_STATE 9, STATUS 0x000904ea
       at clock 24,009) with timing and equalizer lock held. It is marked
       as an expected failure. It passed on the summed clock tone.
     - With a coherence threshold of 3/16 at ``P = 4`` the timing lock of
       the determinant dt_tr fell every few hundred clocks and four ``P = 4``
       runs failed. The coherence test is now off at ``P`` = 4 and 8
       (Design Specification, section 4.5.3), and the other three runs
       pass in ``make test``. The carrier failure of seed 116 was not
       analysed.
   * - ``test_estimate_and_decision_error[64]`` of ``test_cpr_unit``
       failed in the earlier coverage run only.
     - Its ``P = 64`` coverage build did not finish within the 30 minute
       build limit of the test on the loaded machine. On the plain build it
       passes (19 s, run here). The coverage plugin now raises every build
       and run limit four times (section 4.1).
   * - ``test_weak_blocks_hold_phase`` fails under coverage (seed 2703):
       76 blocks in the dark are strong, the first at clock 10,172, where
       none is expected from ``N`` blocks after the loss of light.
     - The coherence threshold of dt_tr was lowered from 7/16 to 4/16 at
       ``P = 16`` in the last revision of the unit, which lets more noise
       blocks pass the test. Whether that is the whole cause was not
       checked. It fails in the same way in ``make test`` (the CI run of
       commit ``8d53825``) and is an expected failure. The dt_tr points it
       aimed at are now reached by the dt_tr unit tests (section 4.4).
   * - ``test_loop_at_rail_recovers[minus100]`` fails under coverage
       (seed 2502). At -100 ppm the phase is held at 191/1024 symbol against
       the 56 predicted (within 12), after the step to -60 ppm it settles at
       356 against 8 at most, and IRQ_STATUS is 0x0a with lock lost. The
       ``plus100`` case passes. On the plain build it fails at the same
       check, with lock lost and IRQ_STATUS 0x0a (run here). It is an
       expected failure.
     - Not analysed.
   * - ``test_training_miss_loses_lock`` fails under coverage (seed 4701).
       The run locks at clock 7,563 and does not lose lock on the turned
       training before the cycle watchdog at clock 17,732. The plain build
       stops at the watchdog at the same clock. It is an expected failure.
     - The stimulus makes no miss under the frame-lock rules of the
       Design Specification. Training symbol 0 is a pilot lane of dt_cpr
       (section 4.10.8), so a quarter turn 8 symbols before it is
       corrected from that symbol on. The search of dt_fsync works on
       symbol differences inside the training (section 4.8.4), so its
       check in FOUND passes, and the quadrant check of section 4.8.6 sees
       an upright training. dt_ctl then has no miss to count. A stimulus
       that moves the training, as in
       ``test_training_misses_drop_frame_p4``, has not been written for
       this test.
   * - ``test_recentering_toward_dgd`` is an expected failure. It runs in
       ``make test-full`` only, because its ``P = 16`` run of about 41,000
       clocks takes well over a minute. Its run
       locks at clock 7,655, recenters once at 10,644 (acknowledged at
       10,651), before the DGD blend starts at 24,512, and makes no request
       while the DGD is held, with the centroid down to -385 at most. No
       bit error in 1,921,256 bits, and the marker latency is 73. The
       plain build makes the same one request at 10,644 (run here).
     - The stimulus was taken from ``test_recentering_each_way_in_lock``,
       whose figures were measured on the earlier dt_tr. Every stage of
       the record but dt_cde matches the model, the move included, so the
       test fails only on where the move falls.
   * - Of the 37 saturation and overflow arms that the earlier run left
       uncovered, 4 are hit by the dt_tr unit tests and 2 are excluded on
       a proof. The other 31 are left uncovered (section 4.4). Six of them
       are unreachable by a bound read from the RTL but not proved, and
       the four saturations of dt_tr are reachable only after over 1.5
       million loop updates.
     - A proof with the range check of ``dt_sat_prop`` was not written for
       those bounds. The others need a value at an input limit, a count
       past 255 or 65,535, or a setting that no test applies.
   * - The saturation proofs hold at ``P = 4`` only, the tap update proof of
       ``dt_eqa_upd`` covers eight of its 120 parts, and the out-of-band leak of
       ``dt_eqa_upd`` and the round accumulators of ``dt_cde`` have no
       proof (section 5.1).
     - The proof time grows quickly with the parts named (30 parts took
       14 minutes 46 seconds). The other parts are the same generate body,
       and ``a_update_no_wrap`` checks all of them in simulation.
   * - ``dt_cpr_sat`` takes 7 minutes 26 seconds, above the aim of a few minutes per
       proof (section 5).
     - Its induction step over the rotation, the errors and the quadrant
       turn together is slow on the shared machine.
   * - ``.ci/run`` is timed on two cores only on this design. On a clean
       clone with an empty HOME, pinned to two cores with ``taskset`` and
       ``DT_TB_BUILD_JOBS=2``, it passed in 56 minutes 42 seconds with
       106 minutes of CPU time (``make test`` 52 minutes 39 seconds, 290
       passed, 22 expected failures, 3 unexpected passes, 17 proofs).
     - Other jobs ran on the other six cores and shared the memory during
       the run, so the figure is an upper bound for an idle two-core
       machine. The eight-core time was not measured on this design; the
       previous design took 28.5 minutes there.
   * - ``make synth`` has not passed its whole list in one run (section
       9.4).
     - In the one run on a clean clone the blind phase search alone timed
       out at 2,700 s in synthesis on the loaded machine, after 978 s on a
       quieter one, and was then moved to the large jobs with 6,000 s,
       where it met timing. The jobs that hold ``dt_cpr_confirm``,
       ``dt_cpr_unwrap`` and ``dt_cpr_pilot`` were run again after their
       reset change with ``syn/run.sh``, not by a new run of the whole
       list, and ``dt_cpr`` whole has no figure on this RTL.
   * - The tone products and the interpolator of ``dt_tr`` are timed only
       at ``P = 4``, so the fanout of the interpolator's weights and
       integer select to 129 outputs per polarization is not timed
       (section 9.3).
     - At ``P = 64`` the tone would have about 1.3 million cells and each
       interpolator about 0.97 million, more than one run can map. The
       tone's sums over the 48 bins and the coherence test are timed at
       ``P = 64``.
   * - No unit is synthesized whole at ``P = 64``.
     - ``dt_fe`` at ``P = 64`` passed a 10 GB limit in technology mapping,
       and the frame search alone did not finish at ``P = 64``
       (section 9.3).
   * - Paths to and from the RAMs are timed only for the ``dt_eqa``
       delay lines at ``P = 4``, against a typical-corner macro model.
     - The RAM wrappers instantiate no PDK macro. The register file
       macro of the PDK has no slow corner, and the snapshot RAM of
       ``dt_ctl`` was not mapped to a macro (section 9.2).
   * - The coverage build depends on module globals of ``dv/tb/tbrun.py``.
     - ``tbrun.py`` takes no extra Verilator flags or sources, so the plugin
       replaces ``VERILATOR_FLAGS``, ``TB_SOURCES``, ``BUILD_DIR`` and
       ``run``. A change of those names breaks ``make coverage``, which then
       fails rather than measuring nothing.
   * - ``make coverage`` leaves out ``test_qpsk_cd_fixed_p64_short``.
     - A second coverage build at ``P = 64`` would double the target's time.
       Coverage at the product size is not measured.
   * - ``test_cd_found_by_scan`` misses one refine step (5 ps/nm at
       ``P = 16``) by +165, -80, -20 and -35 ps/nm at 1,730, -1,365,
       2,420 and -2,180 ps/nm on this design, with every candidate on the
       same blocks and the bias table of the dt_cde section. At 1,730 ps/nm
       the receiver then loses lock with CAUSE TR before a complete
       superframe.
     - The miss is the estimator's spread over the 64 blocks of a scan,
       about 110 ps/nm at ``P = 16`` by the dt_cde section, which
       ``test_cde_accuracy`` shows on dt_cde alone. The test stops at the
       scan check, so its model comparison is not reached.
   * - ``test_qam16_start_values_at_high_esn0`` fails on one level bit in
       the second superframe sent with the start values at 22 dB (none in
       the first, no sign bit, BER 7.9e-6 over 125,984 bits), every stage
       but the scan matching the model.
     - The closed-form BER at 22 dB is 7e-9. Whether the start values or
       the running pilot level that follows them gave the error was not
       examined.
   * - The clock of a mode change was not stated before, and section 4.2
       of the Interface Specification now places it in the clock after the
       write (section 8.6).
     - Read as the write's own clock, the earlier text would fail the
       design there, because a loss of lock in the write's clock is counted
       as a loss of lock. The clock after the write follows the APB timing
       of the dt_ctl section and agrees with the abort beat measured in
       section 8.6.
   * - The clear of the equalizer delay's reload hold by ``ctl_eq_init``
       has no test.
     - The hold test of section 8.6 covers the load and the count only.
   * - The refined CD of ``dt_cde`` misses its aim of one refine step
       (``test_cde_unit.py::test_cde_accuracy``, expected failure, run by
       ``make test``). At ``P = 16`` the eleven errors on this design lie
       between -306 and +205 ps/nm (RMS 174, mean -42) and none is within
       5 ps/nm. At ``P = 64`` an earlier run gave -90 to +80 ps/nm (RMS 57,
       mean -4) with three within 20 ps/nm, and those cases were not rerun
       on this design.
     - Every candidate is now measured on the same 64 blocks and the bias
       table removes the bias toward zero, so the mean error is near zero.
       The spread left comes from the transmitted data of those 64 blocks
       and is about the same at an Es/N0 of 30 dB in the floating-point
       model. More blocks per candidate do not fit the scan budget of the
       acquisition plan at four candidates per round.
   * - The equalizer delay of the timestamp misses the group delay at the
       carrier under residual CD (Design Review, row 65).
     - The fix of row 65 and of rows 71 and 72 (the filter and the valid
       bit of the curvature) is built, modelled and run at ``P = 16`` in
       ``test_timestamp_residual_cd``, which still fails on the spread of
       the stamps (section 12.2). The engine's channel test has no case
       with residual CD and an offset. On adapted taps the model's
       ``eqa_curv`` read 2,949 to 3,144 and -2,854 to -3,330 at the stamps
       of that test, against 3,227 for 300 ps/nm. In the floating-point
       equalizer of ``dv/model`` at ``P = 64`` (Es/N0 10 dB, 48 trainings
       after 64 superframes of DD, run by hand) one training's ``b`` has a
       standard deviation of about 410 and the filtered value about 37, so
       the term's spread at 2.5 GHz is about 1.9/1024 symbol. There ``b``
       read 4,673 for 300 ps/nm (4,236 at 20 dB), because the phase of
       ``det W`` of those taps is steeper than the channel's within a
       quarter of the band, and that cause was not found.
   * - The out-of-band DD leak and the determinant delay have top-level
       figures only from runs compared with a model of the earlier leak and
       of the centroid (sections 7.4 and 8).
     - Their eqa and fsync stages were not compared with a model of the
       new rules, and no top-level DP-16QAM run with PDL in DD was made.
   * - The tests of section 8.7 not run on this design:
       ``test_timing_lock_across_dgd[dgd0]``, the older tests of
       ``test_top_timing.py`` other than ``test_rms_phase_error_loop_80ppm``
       and ``test_timestamp_two_reacquisitions``, and the ten
       re-acquisitions (sweep).
     - dt_tr is being revised, and the timing tests of
       ``test_top_timing.py`` and ``test_top_timing_pmd.py`` were left to
       run on that revision. The sweep needs the ``P = 64`` build.
   * - In ``test_top_dd_steady.py`` the receiver loses lock in
       ``test_pdl_dd_each_output[qpsk]`` and ``[qam16]`` and
       ``test_dgd_monitor_against_channel[dgd10]`` and ``[dgd15]`` with
       CAUSE SLIP after one complete superframe (91 to 118 slip
       corrections, BER 0.27 to 0.29). Behind 6 dB PDL the Y output's gain
       falls to 0.016 (DP-QPSK) and 0.010 (DP-16QAM) of the grid, and the
       DGD reads of 818 to 923/1024 symbol at 10 and 15 ps come from those
       unconverged taps. ``test_dd_penalty_after_lock_and_steady[qpsk]``
       gives 0.28 dB (BER 1.386e-3) over the first nine superframes after
       lock and loses lock with CAUSE TR after 15 (STATUS 0x002001eb), so
       its steady window has no figure.
       ``test_dgd_monitor_against_channel[dgd0]`` holds lock and reads 54,
       46, 33 and 16/1024 symbol without DGD, the first above the floor of
       51.
     - The Y output is not lost but runs a whole symbol behind or ahead
       of X. In the ``dgd10`` record it correlates with the sent Y symbols
       at 88.7 one symbol off and at most 8.1 at other lags, while X gives
       111.5 at lag 0, and the gains above were measured at lag 0. During
       CMA the two rows' tap-energy centroids part (6.2 and 7.85 taps)
       while their mean stays on the centre tap, so no recentering is
       asked for. This fits dt_tr settling at the wrong one of its two
       sampling phases, where the starting spike lies between two symbols
       and each row takes a different neighbour. Y's pilots are then
       decided against the wrong symbols, and dt_cpr corrects a slip at
       nearly every pilot. Every stage of the old record matches the
       model, so the loss comes from the specified algorithm. The taps
       cannot tell the offset from one symbol of DGD along the axes, so
       it has to be found on the data. The design now compares each
       polarization's training one symbol early and late and moves a
       lagged row by two taps (Design Specification, sections 4.7.9 and
       4.8.6). An earlier trial of such a move held lock in all four cases
       (0 to 2 slip corrections, penalties 0.28 to 0.60 dB). The tests of
       ``test_top_dd_steady.py`` and of section 7.5 have not run on a
       build with the check.
   * - The lag check and row move (Design Specification, sections 4.7.9
       and 4.8.6) have run at the top level on this design only in the
       seven ``P = 16`` runs of section 7.5 and the two ``P = 4`` tests of
       ``test_top_small_frame.py`` and
       ``test_top_small.py::test_qpsk_cd_fixed_p4``, and none of them makes
       a move. The seven ``P = 16`` runs match the model in every stage but
       the scan, and on commit ``35e27a1`` the same seven made one move each
       and matched the model across it (section 7.5). The model follows the
       reviewed rules (match at ``2 * M_L >= A^2``, no move while
       ``eqa_reload`` is high, lock cleared by a lag in lock), and
       ``test_row_move_against_model`` passes.
     - The ``P = 64`` cases and ``test_top_dd_steady.py`` were not run on
       a build with the check in the time available.
   * - ``test_top_monitor.py::test_pilot_monitors_and_channel_figures``
       reads SNR 9.43 and 9.50 dB (9.504) at an Es/N0 of 9.0 dB, past the
       margin of 0.5 dB above the channel.
     - NOISE_VAR and PILOT_ERR equal the recorded pilots on every read,
       and SNR equals the Interface Specification's formula on them, so
       the excess is the spread of one superframe's estimate. NOISE_VAR
       is taken against the known pilots, not against decisions, so the
       estimate has no folding bias, and its bias with an exact logarithm
       is +0.017 dB. The sampling spread over 254 pilots and the
       logarithm's error of up to 0.26 dB give 0.33 dB RMS, and about 7%
       of reads lie more than 0.5 dB above the channel (section 12.2).
       The margin cannot hold on every read, and the test is kept as it
       is.
   * - A ``P = 64`` run's own memory is measured only in parts
       (section 10.3).
     - The emulator was measured on the whole acquisition record and the
       model replay on a ``P = 64`` record. The simulation and the ADC
       model were not measured on the runs of the product build, which
       were made in the last hour of the round.
   * - ``make pnr`` fails, and nine units are laid out only in parts
       (sections 11.2 and 11.3).
     - A layout needs about 18 GB at 60,000 cells on this machine, and only
       ``dt_cdg``, ``dt_foe`` and ``dt_dmap`` are below that whole. The
       parts leave out ``dt_mimo``, the own logic of five units and five
       submodules above the limit. Of the parts, nine are routed and pass, three were stopped in detailed routing (as was ``dt_foe`` whole), ``dt_fe_lane`` stops in the flow's synthesis on a constant table above the flow's memory limit, and the rest were not run.
   * - The RMS phase error on the requirements' channel at ``P = 16``
       misses the 1/50 symbol of the requirements (33.30/1024 over 139,536
       symbols), and in the long run the receiver loses lock with CAUSE
       SLIP 575 clocks after the first LLR
       (``test_rms_phase_error_requirement_channel_long``, 44.46/1024 over
       the first 131,072 symbols, section 8.8). A tracking gear of dt_tr
       made the 80 ppm figure worse and was withdrawn.
     - The error above the loop twin lies in a slow wander of the true
       sampling phase, about twice the twin's (section 8.5), whose cause
       was not found. The loss of lock by slips was not looked into.
   * - ``test_pull_in_at_range_edge[minus100]`` fails on the current
       design, its word 1.9 ppm from the offset against 1 ppm (section
       8.8), and is marked as an expected failure.
     - It passed on an earlier revision of the determinant design. The
       cause was not examined.
   * - No synthesized netlist has passed a top-level test (section 11.4).
     - ``make gate`` builds the gate netlist of the receiver at ``P = 4``
       (5,556,313 cells), but the Verilator build of its testbench ran out
       of memory at 7 GB. A hierarchical Verilator build per unit or a
       larger machine was not tried.

12.2 Failing tests
------------------

The tests below fail on this design and are kept in the suite as expected
failures, each with its figure.

* ``test_top_timing.py::test_rms_phase_error_loop_80ppm``
  (``make test``): 21.71/1024 symbol RMS (mean -1.25, worst 58.8) over
  2,579 words after lock at 7,809 against 20.48/1024, every stage matching
  the model. The test gave 18.10/1024 on commit ``a7b5bd8``. The figure
  moved with the emulator's fiber sign and not with the design. With the
  sign corrected, the field of seed 2111 at +1,500 ps/nm is byte for byte
  the field that the earlier emulator gave at -1,500 ps/nm, and CD_SET of
  +1,500 fills the bank that the earlier dt_cdg filled for -1,500. Each
  design below was run outside any make target on both fields with the
  test file of its own commit, the channel's CD and CD_SET negated to give
  the other field. The figures are given in the following table, in
  1/1024 symbol.

  .. list-table::
     :header-rows: 1
     :widths: 30 35 35

     * - design
       - field of ``a7b5bd8``
       - present field
     * - ``a7b5bd8``
       - 18.10 (mean -2.69)
       - 22.12 (mean -1.16)
     * - ``9ed879a``
       - 18.10
       - 21.72
     * - ``62a84e6``
       - 18.10
       - 21.72
     * - ``14fac20``
       - 18.11 (mean -2.70)
       - 21.71 (mean -1.25)

  dt_tr has not changed over these commits, and the designs differ by at
  most 0.41/1024 on one field, while the change of field moves every design
  by 3.6 to 4.0/1024. The two fields carry the same symbols, noise and
  oscillator through opposite dispersion, with the noise added after the
  fiber. After the bank they differ in the realization of that noise and
  in the carrier's shift of the stream, which the truth subtracts. The
  truth uses the corrected sign, because the earlier sign would move the
  error by twice the shift of 0.92 sample, to a mean near -79/1024. The
  spread of the figure over seeds is given in section 12.4. The runs at
  ``9ed879a`` and ``62a84e6`` miss the model in the fe stage by two
  clocks, because their RTL already releases the datapath on the same edge
  as the register file and their model does not, so only their figures
  are used.

* ``test_top_timing.py::test_timestamp_frequency_offset[p1p5]``
  (``make test``): worst timestamp error 5.08/64 symbol against ±2/64 at
  2,000 ps/nm and +1.5 GHz, on the design with the dispersion in the fiber's
  sign and the group-delay term multiplied by -352454. On the present
  design the stamps read +0.62, -3.66 and -0.81/64. Split by hand with
  ``dv/tb/ts_split.py`` on the test's records, outside any make target, the
  age of the equalizer delay gives 2.45/64 RMS over the four stamps that
  the model takes, the wander 0.91/64 and the rest 1.65/64 (section 7.5).
  ``g`` reads -630 or -631 against a true -630.2, but ``q`` reads -9 to
  -15/1024 symbol where the set CD leaves no residual, and that accounts
  for most of the rest's mean of -0.82/64. The other offsets of the test
  have not run on that design.

* ``test_top_pol_align.py::test_dgd_pdl_aligned_p16`` (seed 3001): on
  this design both outputs reach lag 0 without a row move, the quadrant is
  sent at clock 7,581, and lock at 8,083 holds over four superframes
  without a slip with every bit right at lag 0. The stamps read +2.56,
  -4.50, +4.66 and -3.41/64 symbol against ±2/64, so the model comparison
  after the stamp check is not reached. Run by hand on the same records
  (``python3 -m dtmodel.check``), every stage but the scan matches the
  model. The split of section 7.5 puts the error in the age of the
  equalizer delay and the wander within the superframe, not in the row
  move, the group-delay term or the curvature term.

* ``test_top_pol_align.py::test_dgd_pdl_aligned_p16_seeds`` (seeds 3002 to
  3007): the same case locks on every seed without a row move, a slip or a
  bit off lag 0, and five of the six seeds give a stamp beyond ±2/64
  symbol, up to +6.28/64 (section 7.5). Seed 3003 passes, with every stage
  but the scan matching the model.

* ``test_top_stamp_replace.py::test_timestamp_after_init_in_lock``
  (``make test-full``): the pulse falls at clock 8,635, the training at
  9,112 is the only one without a stamp and the stamps resume at 9,624, as
  the Design Specification, section 4.7.11, gives. The stamps read -1.08
  and +0.22/64 symbol before the pulse and -0.64, +0.72, -1.36 and +3.59/64
  after it, so the last misses ±2/64. The channel without the pulse, run
  outside any make target on another noise draw, gave -2.39/64 at its
  sixth stamp, so the miss is the spread of the ``P = 16`` stamps of
  section 7.5 and has not been split into its terms.

* ``test_top_timing.py::test_rms_phase_error_requirement_channel``:
  33.30/1024 symbol RMS from the first LLR over 139,536 symbols (mean -3.58)
  against 20.48/1024, with timing, DD and frame lock held for 17 superframes
  at the coherence threshold of 4/16 (section 8.7).
  ``test_rms_phase_error_requirement_channel_long`` (sweep) gives 44.46/1024
  over the first 131,072 symbols and 38.51/1024 after them, and loses DD
  with CAUSE SLIP 575 clocks after the first LLR (section 8.8). A tracking
  gear of dt_tr made both worse and was withdrawn.

* ``test_top_timing_pmd.py::test_timing_lock_across_dgd[dgd15]`` and
  ``[dgd20]``: timing lock lost with CAUSE TR soon after lock at the
  coherence threshold of 7/16 (section 8.7). They have not run at 4/16.

* ``test_top_timing.py::test_timestamp_offset_step_onto_rail``
  (``make test-full``): the clock offset steps from +-60 to +-100 ppm
  about six superframes after lock. With the integrator rail at 80 ppm the
  stamp of the superframe that holds the step reads -3.78/64 symbol at
  +100 ppm (seed 5201) and +4.03/64 at -100 ppm (seed 5215). With TR_RAIL
  at reset these stamps are the same, and the next ones read +4.72 and
  -3.64/64. Every other stamp is within 1.97/64, lock holds, every bit is
  right and every stage matches the model. In the split of section 8.4 the
  averaging term is -53.7 of the -60.4/1024 of the +100 ppm stamp and
  +52.2 of the +64.4/1024 of the -100 ppm one. The superframe average of
  the timing phase stands for the middle of the superframe while the true
  phase still moves (Design Specification, section 4.8.9), so the rail is
  not the cause. In ``P = 64`` runs outside any make target, steps from
  +-60 and +-79 ppm to +-100 ppm reached 13.16/64 with the rail and the
  same without it, a step from +-40 to +-61 ppm inside the rail 8.19/64,
  and a TR_RAIL write of 80 ppm in lock at +-100 ppm 8.09/64.

* ``test_top_timing.py::test_timestamp_residual_cd``: with the curvature
  term of the Design Specification, section 4.8.7, the stamps are -1.09,
  +2.25, -2.45, -0.94, +2.22 and -0.50/64 symbol at +300 ps/nm of residual
  CD and +1.5 GHz (mean -0.09, standard deviation 1.75) and +0.88, -0.52,
  +2.53, -4.75, +2.75 and -8.00/64 at -300 ps/nm and -2.0 GHz (mean -1.18,
  standard deviation 3.94), against ±2/64. The same seeds on the design
  without the term gave means of -5.42 and -8.69/64 (worst 7.45 and
  15.00/64), where the residual CD moves the arrival at the carrier by
  5.91 and 7.88/64. In the split of section 8.4 the group delay and
  curvature terms together lie between -8.7 and -2.7/1024 symbol and
  between -14.8 and +4.2/1024, and the rest within 8/1024. The
  spread comes from the sum of the timing, centroid and averaging terms,
  -29.6 to +45.8/1024 and -113.8 to +56.6/1024 with the loop on and no
  clock offset. ``eqa_curv`` replayed by
  the model at the stamps was 2,949 to 3,144 and -2,854 to -3,330 against
  3,227 for 300 ps/nm. Both runs had DD throughout, a marker latency of 73
  clocks and six stamps. In a replay of the records after the failed check
  every stage but cde matched the model, seven stamps compared in each
  case. Without the term the fsync stage differed at each of the five
  stamps that the check lists (it lists at most five), by 5 to 6/64 at
  +1.5 GHz and 7 to 8/64 at -2.0 GHz, with the design below the model. The
  figures were measured at ``P = 16`` with ``pytest -n 2`` on the two cases,
  and the test runs in ``make test``.

* ``test_top_timing_pmd.py::test_timestamp_dgd_pdl[pdl6]``: stamps up to
  -2.92/64 symbol against ±2/64 at 15 ps DGD and 6 dB PDL, every stage
  matching the model.

* ``test_top_timing_pmd.py::test_two_recentering_moves_same_way``: the
  one-symbol delay ramp loses timing lock at the band-edge null before any
  recentering request, so two moves the same way are not reached. The loss
  is reported (LOCK_LOST, CAUSE TR), never silent.

* ``test_top_timing.py::test_timestamp_two_reacquisitions`` and
  ``test_top_timing_pmd.py::test_timestamp_offset_change_between_locks``: at
  the coherence threshold of 7/16 each lock was lost within two to four
  superframes, so no stamp figure is meaningful (section 8.7). They have not
  run at 4/16. With the summed tone the two re-acquisitions gave -2.23/64
  worst.

* ``test_top_timing.py::test_weak_blocks_hold_phase``: 76 blocks in the dark
  are judged strong, the first at clock 10,172, where none is expected from
  ``N`` blocks after the loss of light (seed 2703). The dark stretch carries
  noise at the signal's power, and at ``P = 16`` 11.5% of noise-only blocks
  pass the coherence threshold of 4/16 (Design Specification, section
  4.5.3).

* ``test_top_timing.py::test_pull_in_at_range_edge[minus100]``: the word
  settles 1.9 ppm from the offset against 1 ppm (section 8.8). It passed on
  an earlier revision of the determinant design.

* ``test_top_timing.py::test_loop_at_rail_recovers[minus100]`` (seed 2502):
  the phase reads 191/1024 against the 56 predicted, 356 after the step
  against 8 at most, and lock is lost (section 4.3).

* ``test_top_los.py::test_training_miss_loses_lock`` (seed 4701): the run
  locks at clock 7,563 and does not lose lock on the turned training before
  the cycle watchdog at clock 17,732 (section 4.3). The quarter turn 8
  symbols before the training is corrected by dt_cpr at training symbol 0,
  which is a pilot lane, so the training passes both checks of dt_fsync
  and no miss is counted. A run of the same stimulus and seed that reads
  the registers every 106 clocks (outside any make target) shows CPR_SLIPS
  stepping from 0 to 2 between clocks 16,187 and 16,293, one correction
  per polarization at the turn (clock 16,196), while FSYNC_STAT stays
  0x33 (MISS 0) and lock is held up to the watchdog. The receiver follows
  the Design Specification here, and the stimulus must move or corrupt the
  training instead.

* ``test_top_release.py::test_qam16_clean_channel[reset]`` (sweep, seed
  4911): on commit ``a7b5bd8``, with every register at reset but CTRL and
  CD_SET, the LLR signs gave a BER of 1.38e-2 over eight superframes from
  the third after lock (4,504 errors on the level bits and 2,462 on the
  sign bits), CPR_SLIPS read 51 and lock was lost with CAUSE SLIP before
  the tenth superframe. It has not run on this design.

* ``test_top_timing.py::test_timestamp_ten_reacquisitions`` (sweep): worst
  4.80/64 on an earlier design. Its emulator record takes 14 minutes and 5
  GB to write, so it runs outside CI, and it was not run on this design.

* ``test_top_timing.py::test_recentering_each_way_in_lock``: the moves
  themselves cost no bit error and change the stamp by at most 1.1/64, but
  the timestamps next to them reach -5.33 and +8.25/64, because the tap
  centroid follows a change of the channel's delay about 5,000 clocks behind
  the timing loop and the moves fall inside that lag. It was not run on the
  revised gears. With the out-of-band leak and the determinant delay (and
  the earlier dt_tr) the moves again cost no bit error over 3,370,072 bits
  at a latency of 73 clocks, and the stamps reached -8.98 and +8.12/64
  during the blends, so the held delay does not remove the lag (a).

* ``test_top_channel.py::test_cd_found_by_scan``: with every candidate
  measured on the same 64 blocks and the bias table of dt_cde, the scan at
  ``P = 16`` is off by +165, -80, -20 and -35 ps/nm at 1,730, -1,365, 2,420
  and -2,180 ps/nm, against one refine step of 5 ps/nm, and at 1,730 ps/nm
  the receiver then loses lock with CAUSE TR. What is left is the spread of
  one 64-block scan, which ``test_cde_unit.py::test_cde_accuracy`` measures
  on this design as errors of -306 to +205 ps/nm (RMS 174) at ``P = 16``,
  and an earlier run as -90 to +80 ps/nm (RMS 57) at ``P = 64``. The scan
  takes 2,078 clocks at ``P = 16``, as the test's formula gives.

* ``test_top_carrier.py::test_qam16_start_values_at_high_esn0``: one level
  bit fails in the second of the two superframes sent with the start values
  at 22 dB (none in the first, no sign bit), against a closed-form BER of
  7e-9, with every stage but the scan matching the model.

* ``test_top_dd_steady.py`` on this design:
  ``test_pdl_dd_each_output[qpsk]`` and ``[qam16]`` and
  ``test_dgd_monitor_against_channel[dgd10]`` and ``[dgd15]`` lose lock with
  CAUSE SLIP after one complete superframe (91 to 118 slip corrections, BER
  0.27 to 0.29). Behind 6 dB PDL the Y output's gain falls to 0.016
  (DP-QPSK) and 0.010 (DP-16QAM) of the grid, and the DGD reads of 818 to
  923/1024 symbol at 10 and 15 ps come from those unconverged taps. Why the
  Y output is lost was not traced.
  ``test_dd_penalty_after_lock_and_steady[qpsk]`` gives 0.28 dB (BER
  1.386e-3) over the first nine superframes after lock and then loses lock
  with CAUSE TR after 15 superframes, so its steady window has no figure.
  ``test_dgd_monitor_against_channel[dgd0]`` holds lock but reads 54/1024
  symbol once without DGD, against a floor of 51.

* ``test_top_monitor.py::test_pilot_monitors_and_channel_figures``: SNR
  reads 9.50 dB (9.504) at an Es/N0 of 9.0 dB, 0.004 dB past the test's
  margin of 0.5 dB above the channel. NOISE_VAR and PILOT_ERR equal the
  recorded pilots, and DGD reads 250 to 264/1024 symbol for a 262/1024
  channel. The recorded pilots of that read give 9.458 dB with an exact
  logarithm, so the logarithm adds 0.041 dB and the rounding of ``a``
  0.004 dB, and the rest is the noise of those 254 pilots. A simulation of
  the estimate and of the SNR field over 150,000 superframes of 254 QPSK
  pilots at 9.0 dB and the recorded amplitude of 80, with the arithmetic
  of the dt_dmap section and the Interface Specification, gives a bias of
  +0.015 dB, a spread of 0.33 dB RMS and 7.2% of reads above +0.5 dB. It
  was run outside any make target. The margin does not allow for that
  spread, and the estimator has no bias of note to remove.

* ``test_top_timing.py::test_recentering_toward_dgd``: an expected failure,
  run by ``make test-full`` only (section 4.3).

* ``test_tr_unit.py::test_loop_disable_with_centre_moved``: the bound
  assertion ``a_smooth_reach`` of ``dt_tr_chk`` fails in the clock after the
  loop is disabled, with ``s`` 134,981 units (2^-18 symbol) from the new
  centre of 0 against a reach of 133,376. The centre had moved to 36
  (9,216 units) toward a target one sample away, with ``s`` 125,765 units
  above it, inside its half symbol. The disable returns the centre to 0 at
  once, as the dt_tr
  section requires, and the next block takes half a symbol off ``s``, so
  the design follows the specification and the assertion assumes a centre
  that moves one step at a time (section 12.4). The run stops at the
  assertion, so its outputs are not compared with the model.


* ``test_top_release.py::test_requirement_channel[qam16]`` at ``P = 64``:
  on commit ``14fac20``, at the RDE step of 7, carrier lock was lost at
  12,334 (CAUSE CAR) after the output power fell to 0.79 of the grid in RDE.
  With the test's EQ_DD_CFG write carrying the RDE step of 6, run on the
  build of ``7abdb76`` outside any make target, it locked at 10,807 with
  0.53 dB (BER 2.59e-2 over 141,732 symbols) and failed on the RMS phase
  error of 25.21/1024 symbol over 1,298 words, which is mostly the constant
  delay of the 80 ps/nm that the scan leaves. It has not run on the build
  with the new reset value.

* ``test_top_release.py::test_requirement_channel_reset_phase_error``
  (sweep, an expected failure): on the build of ``c6b5c64`` it failed on
  4621, which had no lock, and on 4624 (25.66/1024 symbol over the nine
  superframes). It has not run on the build of this release, on which 4621
  locks (section 10.4).

* ``test_top_release.py::test_requirement_channel_reset_config`` and
  ``test_requirement_channel_reset_phase_error`` (sweep, seeds 4621, 4622
  and 4623) on commit ``7abdb76``: with every register at reset but CTRL,
  seeds 4621 and 4622 have no lock by clock 24,000, and 4623 reaches LOCKED
  at clock 12,443 and loses carrier lock (CAUSE CAR) 4 clocks later. No
  seed delivers an LLR. Seed 4621 times out in FRAME_LOCK, entered at
  13,049, and 4622 in CARRIER, entered at 9,307, and both retry. The
  recorded output power of dt_eqa is 0.93 to 0.95 of the grid's mean
  (``R2 / 1.32`` at the reset EQ_CMA_R2) when RDE starts and 0.77 to 0.80
  when it ends. The stimulus of seed 4623 without the SOP rotation, run
  outside any make target, keeps the power at 0.99 through RDE, reaches
  LOCKED at 10,907 with the first LLR at 10,916, gives 0.36 dB (BER
  1.58e-2 over 141,732 symbols) and an RMS phase error of 6.46/1024
  symbol, and holds lock for 20 superframes. The phase test has no figure
  on this commit, because no lock is held.

* ``test_top_carrier.py::test_qpsk_dgd_pdl_sop_dd[short]`` and
  ``test_top_carrier.py::test_pdl_singularity_reinitialized`` (``P = 16``,
  ``make test-full``): both reach LOCKED and hold it, but the first beat
  comes 1,026 and 1,537 clocks after LOCKED, so the fourth superframe
  marker misses the test's wait of 2,560 clocks. They fail in the same way
  on the ``P = 16`` build of the previous release and on this one, and the
  cause has not been looked into.

* ``test_top_release.py::test_pdl_singularity`` at ``P = 64``: on the
  build of this release (section 10.4) the Y row is reloaded 113 times from
  clock 2,706 on, the smoothed row centroids lie up to 10.8 taps apart
  between reloads, and no lock comes by 24,011. Which of the two tests of
  the detector fires at each reload was not recorded. On commit
  ``14fac20`` it made reloads at clocks 2,687, 3,184, 5,777 and 6,477 and
  no lock by 24,011. The output power reaches 330,000 to 370,000 against about
  14,600, the Y row's centroid sits near -4.7 samples, dt_tr holds the
  recentering request of clock 3,401 until 19,513, and the coarse offset
  reads about -0.75 GHz for +0.5 GHz. Not traced.

12.3 Missed targets and checks
------------------------------

The targets and sign-off checks below are not met.

* On the product build of ``ee51ffc`` one ``make acq`` seed misses its
  BER check and 11 release cases of ``make sweep`` fail (section 10.4).
  DP-16QAM misses the RMS phase error on the requirements' channel (25.21/1024
  symbol) and does not lock at ±2.45 GHz, five sets of stamps reach 2.62 to
  3.55/64 symbol (across CD at 0 and -10,000 ps/nm, at -10,000 ps/nm with
  -2.5 GHz, over ten re-acquisitions and in
  ``test_top_e2e.py::test_qpsk_cd_fixed_p64_short``), the PDL singularity
  case does not lock, and the rail cases miss their word and RMS error after
  the return to ±60 ppm. The re-acquisition test read 2.30/64 on the build
  of ``2517e34``. Its first six locks give the same stamps on both builds,
  and from the seventh the locks differ, because the search lag check moves
  rows at other times, and the worst stamp (3.25/64) is the first of that
  lock. ``test_qpsk_cd_fixed_p64_short`` passed at 2.00/64 on ``2517e34``
  and reads 3.00/64 now, for the same reason on its seed 103. Both lie in
  the spread of the product's stamps across CD and have not been split into
  their terms.

* ``make coverage`` has not passed on this design. Its last complete run,
  on commit ``b690f19``, had dt_tr at 87.6% of branches and 14 failed
  tests. The six ``P = 4`` failures among them now pass under coverage after
  the dt_tr changes, the four ``P = 16`` ones also fail on the plain build
  and are expected failures, and the ``P = 64`` build of ``test_cpr_unit``
  failed under coverage only (section 4.3). The run on the present tests,
  with the dt_tr unit tests that bring dt_tr to 96.7% of branches, was
  interrupted after 1 hour 7 minutes before any ``P = 16`` test, so no
  unit's figure on the whole list exists. Of 37 uncovered saturation arms,
  31 are left uncovered with a reason (section 4.4).

* Synthesis: no unit is synthesized whole at ``P = 64``, and the tone
  products and interpolator of dt_tr are timed only at ``P = 4``
  (section 9.3). ``make synth`` has not passed its whole list in one run,
  because the blind phase search alone timed out on the loaded machine and
  the jobs of dt_cpr were run again after its reset change, and dt_cpr
  whole has no figure on this RTL (section 9.4).
  RAM paths are timed only for the dt_eqa delay lines at ``P = 4``, against
  a typical-corner register-file model.

* Layout: ``make pnr`` fails. Nine units are above the 60,000-cell limit
  of this machine at ``P = 4`` and are laid out only in parts, which leave
  out dt_mimo, the own logic of dt_fe, dt_cdc, dt_cde, dt_eqa and dt_cpr,
  and dt_eqa_upd, dt_eqa_sing, dt_eqa_cent, dt_eqa_det and dt_fsync_srch.
  Of the parts, nine are routed and pass, three were stopped in detailed routing (as was ``dt_foe`` whole), ``dt_fe_lane`` stops in the flow's synthesis on a constant table above the flow's memory limit, and the rest were not run (section 11.3). No synthesized netlist has
  passed a top-level test, because the Verilator build of the gate netlist
  ran out of memory (section 11.4).

* Reset assertion paths are not timed. The synthesis timing turns
  recovery and removal off and sets a false path from ``rst_n`` and
  ``dp_rst_n``, and the layout timing keeps the clear arcs of the stock
  flow disabled. Two sets of paths therefore have no bound: ``rst_n``
  through the clear of the hard reset's synchronizer to ``pready``,
  ``prdata``, ``m_axis_tvalid`` and ``synth_freq``, which the master and the
  sink sample at the next edge, and ``ctl_dp_reset`` through the clear of
  the datapath synchronizer and the ``dp_rst_n`` tree to the registers of
  dt_ctl that read the datapath in the clock in which it is cleared
  (STATUS and its lock flags through ``prdata``, the slip count and the
  monitors). The snapshot capture no longer samples the datapath then
  (Design Specification, section 4.12.4), and the other readers clear or
  read again in the next clock, but the check that would bound both sets
  is missing and no layout is planned for the modules involved.

* ``make regress`` (``make test-full`` with the mutant rows of CI) has not
  run on this design. The expected failures of ``make test-full`` were rerun
  at ``P = 16`` (section 8.9), but the mutant rows were last run on an
  earlier design.

* The run time of ``.ci/run`` on two cores was not measured on this
  design. On eight cores it took 11.6 minutes on commit ``d8b7b02`` with
  nothing else running, 28.3 minutes on commit ``76bc962``, with a
  synthesis run beside it for its first minutes, and 41.5 minutes on
  commit ``3b17fdf`` beside layout and synthesis runs at a load of about
  15.

* The equalizer loop is 24 clocks at ``P = 8`` and 26 at ``P = 4``, against
  24. The window wait of dt_cpr is causal (lane 0 needs the symbol 16 places
  later), and it can only be closed with a window that reaches fewer symbols
  ahead at small sizes, or a shorter equalizer pipeline (Design
  Specification, section 4.10.11).


12.4 Weaknesses
---------------

The weaknesses below were found by analysis or review and are not fixed.

* The row delay test of dt_eqa finds a two-symbol lag of two polarizations
  only while the DGD along the axes that opposes it stays below about 29 ps
  with noise, and less on a noise-free input (2.66 taps at 15 ps against
  the threshold of 2.5). With 30 ps opposing it fired on 21 of 36 noisy
  pairs and 7 of 12 noise-free ones (``make sing-float``), and the lag
  checks of dt_fsync look one symbol either way, so such a pair is left to
  neither check (Design Review, row 122).

* In the CMA transients of the recorded ``P = 64`` runs on the requirements'
  channel the smoothed row centroids of healthy pairs came within 2.02 taps
  of each other, 0.48 tap below the threshold of the row delay test. The
  floating-point loop of ``make sing-float`` starts from converged rows and
  does not measure this transient.

* On a noise-free input the out-of-band part of the start spike holds the
  parallel test of the singularity detector below its threshold for a pair
  on one polarization within one symbol, which is found only after the DD
  leak has removed it (Design Review, row 123). The singular stamp tests of
  ``make sweep`` fire in FRAME_LOCK for this reason.

* EQ_CFG.INIT written in LOCKED on the channel of
  ``test_timestamp_after_init_in_lock`` lost lock with CAUSE CAR about 20
  clocks after the pulse without noise and at Es/N0 20 and 22 dB, and about
  33 clocks after it without noise and without the rotation, in runs made
  outside any make target. The Interface Specification lets the write take
  effect without a re-acquisition but gives no condition under which the
  lock holds, and the cause has not been looked into.

* A singular firing in LOCKED with SING_EN clear after a switch to 20 dB
  PDL behind a 45 degree rotation (the channel of
  ``test_singularity_in_lock_loses_lock``) was followed by a loss of lock
  with CAUSE CAR 64 clocks later, in a run outside any make target, so
  ``test_timestamp_after_singular_in_lock`` switches to 12 dB instead.

* No ``P = 16`` run on this design makes a row move in FRAME_LOCK, so the
  withholding of the stamp after a row move is held only by the dt_eqa
  harness and the model. Besides the seven alignment runs of section 7.5,
  three channels were tried outside any make target, one run each: the
  clean rotated channel of ``test_clean_channel_aligned_p64`` (seed 6301),
  the channel of ``test_timestamp_after_singular_frame_lock`` (seed 6401)
  and the 9 dB PDL channel of ``test_pdl_singularity_reinitialized`` with
  EQ_CFG.INIT written in lock (seed 6201). None made a row move, and the
  second made no firing. The checks of ``test_top_stamp_replace.py`` take a
  row move into account when one is recorded.

* In the floating-point model at ``P = 64`` (``make rde-track``) the RDE
  amplitude at the step of 6 peaks at 1.06 to 1.09 of the grid at Es/N0 of
  22 and 25 dB, with and without the SOP rotation, because the loop rings
  against its delay when every region decision is right. dt_cpr's lock
  range of 0.88 to 1.05 was measured at 12.7 dB, and no DP-16QAM run at
  high SNR has been made at ``P = 64`` (Design Review, row 89).
* A singular reinitialization in FRAME_LOCK after the quadrant has been
  sent that reloads the Y row one symbol off waits for T7 and fails there
  (Design Review, section 15, row 95).

* At ``P = 16`` the RMS phase error of ``test_rms_phase_error_loop_80ppm``
  over its window after lock depends on the noise realization by about as
  much as its margin. On the test's channel seeds 2111 to 2120 gave
  16.44 to 21.71/1024 symbol (mean 18.97, standard deviation 1.80),
  two of them above 20.48, and with CD and CD_SET negated 15.49 to 21.62 (mean
  19.38), three above. Run for twice the words after lock, the same seeds
  gave 16.69 to 21.69/1024 (mean 18.60) over the second 2,579 words, one
  above the limit, and 16.52 to 20.94 (mean 18.79) over all 5,158, three
  above, so the error does not grow past the window. A longer record draws
  another field, so these runs do not repeat the test's window, and seed
  2111 gave 23.17 and 17.91 over its two halves. The window of 2,579
  words holds 41,264 symbols, fewer than the 131,072 of the requirements.
  With TR_CFG at ``KP`` 5 and ``KI`` 9, one step slower each than the
  script's gains, the same ten seeds gave 15.04 to 18.61/1024 (mean 17.24,
  standard deviation 1.12), and ``test_pull_in_at_range_edge`` passed at
  +100 and -100 ppm with the word 0.42 and 0.08 ppm from the offset. These
  runs were made on commit ``14fac20`` outside any make target, and the
  gains were not changed.

* The stamps hold ±2/64 symbol with a constant clock offset of ±100 ppm
  and the integrator at an 80 ppm rail. Outside any make target, 51 runs at
  ``P = 16`` and 33 at ``P = 64`` of 32 superframes after lock (seeds 5001
  to 5330 and 6001 to 6302, 15 ADC start phases, six start symbols, only
  TIMEOUT4, TIMEOUT11, TR_RAIL and CTRL written) gave a worst stamp of 1.69
  and 0.75/64 with the smoothed phase at the rail's 60.3 and 246.4/1024.
  The testbench truth was checked against an arrival rebuilt from the
  recorded synthesizer words and against a closed form at a constant word,
  both within 5e-7 samples. Stamps outside ±2/64 came only with a step of
  the clock offset in lock, with the rail and with TR_RAIL at reset alike
  (``test_timestamp_offset_step_onto_rail``, section 12.2), because the
  superframe average of the timing phase stands for the middle of the
  superframe while the phase still moves.
* ``test_snapshot_across_datapath_reset_p4`` also passes on commit
  ``a7b5bd8``, which sampled the tap in the clock in which
  ``ctl_dp_reset`` rises. In simulation the tap's valid is already low in
  that clock, so the test can show a word lost or stored at the boundary
  but not the untimed clear that the hold removes.

* ``test_top_release.py::test_qam16_clean_channel[sweep]``, with the
  DP-16QAM settings of the other release cases, passed on commit
  ``a7b5bd8`` with no bit error over ten superframes and CPR_SLIPS 0, so
  only ``[reset]`` shows the floor.

* At ``P = 16`` the flat test of the CD scan barely separates a signal from
  noise. On the model with emulator fields, the coarse peak of a clean
  DP-QPSK signal at an Es/N0 of 9 to 12 dB lies at 20.2 to 27.0/16 of the
  mean, with or without 15 ps of DGD, and that of noise alone at 17.4 to
  19.1/16 (16 seeds of Gaussian lanes of 28 LSB). The ``P = 16`` tests scan
  at a ratio of 20/16, so a weak signal can end flat and retry, and noise
  can pass now and then. At ``P = 64`` the eight cases of
  ``test_cde_unit.py::test_cde_scan_under_dgd`` peak at 38.6 to 71.8/16 and
  the four noise seeds at 17.7 to 18.9/16 (``make test``).

* ``test_top_release.py::test_cd_scan_under_dgd`` has two seeds. With the
  summed metric, before the tone matrix, both ended their first scan without
  FAIL on the release build and failed on the sign alone, because that
  metric failed the flat test on about half of the seeds. The fault is shown
  by the unit test, where three of the eight cases ended flat on that
  design.

* The lag check of dt_fsync (Design Specification, section 4.8.6) does not
  cover every clean-channel acquisition. In two ``P = 64`` runs of the
  clean channel of section 7.5 on the design before the check (seeds 5111
  and 5116, first sampling instants 2.0 and 7.0 emulator samples), the
  model's lag sums on the recorded dt_cpr output show a Y output that
  matches at no lag: in 5111 it carries X's training at lag 0 (0.97 of
  ``A``) with 0.49 at most against Y's, and in 5116 it reaches 0.45 of
  ``A`` at lag +1, under the threshold of 0.5. Such an attempt sends no
  quadrant and moves no row, so it fails at TIMEOUT7 and starts again. The
  design before the check locked in both and lost lock with CAUSE SING and
  CAUSE SLIP. The runs were made outside any make target.

* The model follows the lag check and the row move as the dt_fsync and
  dt_eqa sections give them, and the review of those sections asks for a
  delay-valid bit before the first stamp, a rule for a lag found in lock,
  segment-wise lag sums and a firing between a training and its move. None
  of these is in the sections yet, so neither the model nor the tests hold
  them.

* The model counts the row moves of the search check without those of
  the check at dt_cpr's output, where the Design Specification, section
  4.8.5, counts them together. The two differ only when ``ctl_quad_en``
  falls while ``found`` stays 1 after a move at dt_cpr's output, and no
  test makes that sequence.

* No top-level run on this design makes a row move, so none compares the
  model with the design across one. The ``P = 4`` runs and the seven
  ``P = 16`` runs of section 7.5 align without a move, and the ``P = 64``
  cases are not known to make one. The seven ``P = 16`` runs on commit
  ``35e27a1``, each with one move, matched the model, but that comparison
  was made by hand and no test holds it. On this design the row move is
  compared with the model only in the dt_eqa harness
  (``test_eq_unit.py::test_row_move_against_model``).

* The stamps of section 7.5 need an equalizer delay taken much closer to
  the training word. Applied by hand to the records of the seven runs on
  this design, the engine's delay on the training word's own taps with the
  timing phase averaged over the last 128 words would have given 0.54/64
  symbol RMS (worst 0.94/64), and the same with the engine run 40 clocks
  before the training word 0.88/64 (worst 1.93/64). Both are within ±2/64
  but above the standard deviation of 0.33/64 that the budget of the Design
  Specification, section 4.5.9, allows. The 128 words and the 40 clocks
  were chosen on these same runs, and the result on the own taps is ready
  37 clocks after the training word, after the stamp has left. Neither is
  in the specification.

* Three RTL files are just over the house limit of about 600 lines of
  logic: ``dt_eqa_det.v`` with 613 after the curvature path was added,
  ``dt_rx.v`` with 608 and ``dt_ctl_regs.v`` with 616 (lines that are
  neither blank nor comment). The top's hierarchy is named by the testbench
  and the bound checkers, and ``dt_ctl_regs.v`` has no natural seam, so
  they were left whole. The ``W(0)`` path of ``dt_eqa_det.v`` could move to
  a module of its own.

* The determinant clock tone of dt_tr replaced the summed tone and its two
  gears (Design Review, section 10, which closes rows 44 to 49 of section
  8). At ``P = 16`` the determinant of one block is noisy (118.7/1024 symbol
  RMS on the recorded bins of the requirements' channel), so its coherence
  over 64 blocks barely separates signal from noise. The threshold of 7/16
  first set from the float model made half of that channel's blocks weak and
  lost the lock. It is now 4/16, at which 2.6% of the channel's blocks are
  weak but 11.5% of blocks of noise alone pass. The thresholds at ``P`` = 32
  and 64 come from the float model and are not checked on a recorded
  channel. A loss of light shorter than about half the window is not seen as
  weak at all. At ``P`` = 4 and 8 the coherence test is off (``C`` = 0),
  because there signal blocks are less coherent than noise.

* The smoothing update of dt_tr is a 17-bit subtract and a 25-bit add in one
  clock (Design Review, row 62), and the decision to take a held recentering
  request and the coherence comparison are also more than one
  carry-propagate add deep. The determinant dt_tr meets timing at ``P = 4``
  with 381.0 ps and its determinant and coherence test at ``P = 64`` with
  636.8 ps (section 9.4), but its interpolator and tone products are not
  timed at ``P = 64`` (section 12.1).

* The timing harnesses ``syn/dt_cdc_rot_path.v`` and
  ``syn/dt_cdc_bmul_path.v`` repeat logic of ``dt_cdc_rot`` and ``dt_cdc``.
  A change of either source that is not copied leaves the harness timing
  the old logic. ``syn/rot_path_equiv.sh`` checks the twiddle harness at
  ``P = 4`` only, and nothing checks the bank multiply harness.

* The unbuffered jobs of ``make synth`` time nets of high fanout with their
  whole load on one cell and leave slew violations in place, and none of
  them has produced a figure yet (section 9.1).

* The DD tap leak of dt_eqa now takes off only the taps' response beyond the
  signal band (Design Specification, section 4.7.5), which answers the
  review of the earlier leak of every tap (Design Review, section 9). Its
  figures come from the floating-point equalizer model with an ideal carrier
  phase (``python3 -m dtmodel.eqfloat``, run by hand): DP-16QAM penalties
  against the linear receiver of 0.23 dB over the first 131,072 symbols
  after DD entry and 0.08 dB in steady state at ``P = 16`` (0.19 and 0.21 dB
  at ``P = 64``), at a gain of 0.94 of the decision level. At the top level
  the nine-superframe DP-16QAM run gave 0.46 dB and the DP-QPSK DGD, PDL and
  SOP run 0.24 dB, but both ran before the bit-accurate model had the new
  leak and delay, so their eqa and fsync stages did not match the model
  (every other stage did), and no top-level DP-16QAM run with PDL in DD has
  been made. The nine superframes also saw 4 slip corrections, which were
  not examined.

* The timestamp's equalizer term comes from the taps of the training that
  opened the superframe (plus the recentering moves since) for all but the
  first 40 words of the superframe, which take it from the training before,
  and never from the training being stamped, because the engine needs 36
  clocks and the stamp leaves dt_fsync 17 clocks after its training. Of the
  timestamp tests only ``test_timestamp_across_cd[p2450]`` (worst 1.81/64,
  mean 1.08/64, passing), ``test_timestamp_two_reacquisitions`` (worst
  -2.38/64, still failing) and ``test_recentering_each_way_in_lock`` (-8.98
  and +8.12/64 during the blends, still failing) have been run with it.

* The equalizer delay is the slope of det W(f) around the local oscillator,
  so it misses the group delay that the equalizer removes at the carrier
  when it compensates residual CD: about 0.020/64 symbol per ps/nm of
  residual CD at +1.5 GHz and 0.033/64 at +2.5 GHz, past ±2/64 above about
  100 and 60 ps/nm (Design Review, section 11, row 65). The curvature
  term of the Design Specification, sections 4.7.11 and 4.8.7, adds it
  back, and is measured only at ``P = 16`` (section 12.2).

* The filtered curvature of the equalizer takes the ``b`` of taps that are
  collapsing before a singular firing, as the delay takes their ``E``. One
  such ``b`` can move the curvature term by up to 3.1/64 symbol at 2.5 GHz,
  decaying over 32 trainings (Design Review, section 11, row 73). It is not
  handled.

* After a singular reinitialization the Y row's delay starts as the negative
  of the X row's. dt_eqa now takes no training into the delay for 16,384
  symbols after a firing (Design Review, section 11, row 66), and
  ``test_eq_unit.py::test_delay_held_after_singular_reload`` holds it at ``P
  = 8``. The clear of that hold by ``ctl_eq_init`` has no test.

* The recentering edit of dt_mimo is exact only for a move of one whole
  sample. A clamped word, or two requests before one word, is not corrected,
  and dt_eqa never makes the second. The gradient history of dt_eqa is not
  edited at a move, so at ``P = 4`` the acknowledged word and the next adapt
  with 13 and 5 samples one position off. The edit is never exercised at ``P
  = 4``, because no ``P = 4`` run makes a recentering.

* The RDE entry check of the sequencer (Design Review, row 34) is modelled
  and compared in ``test_top_acq.py::test_rde_entry_check_p4`` only, not in
  every record's sequencer stage, because the CMA timeout is not recorded.
  Its effect on acquisition time was not measured.

* The marker latency of ``test_timestamp_frequency_offset[p2p5]`` was 72
  clocks where other locks give 73 on the previous gears. The arrival there
  sits 0.1 sample after an ADC word boundary, and the carrier's delay
  through the CD bank moves the compensated training start into the previous
  word, so the count in clocks drops by one while no stage's latency
  changes.

* The Interface Specification did not say in which clock a mode change takes
  effect. Section 4.2 now places it in the clock after the write, and
  ``test_ctl_unit.py::test_mode_change_meets_loss_of_lock`` holds the design
  to that. Read as the write's own clock, the earlier text would fail the
  design, because a loss of lock in the write's clock is counted as a loss
  of lock (section 8.6).

* dt_cpr costs 0.10 to 0.14 dB of the DP-QPSK penalty, almost all of it the
  33-symbol Viterbi-Viterbi window itself (0.10 to 0.13 dB in the
  floating-point receiver). An amplitude-weighted estimate would recover at
  most about 0.045 dB in synthetic runs, and is not built.

* The mutant proofs run at ``P = 4`` with the short frame and model the
  asynchronous reset as a synchronous one. Their invariants name RTL
  registers, so a rename makes a proof fail, never pass. The proof of M13
  assumes that ``fsync_valid`` is low in the second clock after reset, which
  is proved separately on dt_mimo and dt_fsync, and it relies on those units
  sharing the datapath reset in ``rtl/dt_rx.v``, which is read, not proved.
  ``make mutants-ci`` counts a row as killed without an unmutated run when
  ``make test`` runs the same test in the same CI run, so it must not be run
  alone as a check. ``test_qpsk_coarse_offset_p4``, which kills M33, runs at
  +7 GHz, outside the specified coarse range, because offsets inside it
  never reach the faulty branch.

* At the integrator rail the timing loop holds lock with a constant phase
  offset (56/1024 symbol at +100 ppm with an 80 ppm rail at ``P = 16``)
  instead of reporting loss, and at ``P = 64`` it holds lock only while the
  offset is less than about 42 ppm beyond the rail.

* The MISS loss-of-lock test never sees an open superframe when the gate
  falls, so its abort-beat branch is covered by the SLIP test only.

* The SNR monitor uses a log approximation within 0.26 dB. The DGD monitor
  reads 250 to 264/1024 symbol for a 10 ps (262/1024) channel in
  ``test_pilot_monitors_and_channel_figures`` and 497 to 534 for a 20 ps
  (524/1024) channel in ``test_dgd_monitor_against_channel[dgd20]``, both on
  this design.

* A snapshot armed for a loss of lock waits until a hard reset if none
  comes.

* The frame search scores the candidate 14 symbols after the true start at
  up to 0.8 of the true peak, above the threshold, and the frame state's
  choice of the strongest candidate is what keeps it out.

* At ``P = 4`` and 8 the CD metric is too flat for the scan to work. Those
  builds serve bit-exact and protocol checks, and the dt_cde mutant rows are
  checked against the model only.

* The model does not follow a hard reset after cycle 0 of a record.

* The bound assertion ``a_smooth_reach`` of ``dt_tr_chk`` holds ``s``
  within half a symbol plus one step of ``256 c`` on every clock. A loop
  disable returns the centre ``c`` to 0 at once, while the smoothing takes
  half a symbol off ``s`` only at the next block, so the assertion fails
  for one clock when the centre was more than about 9 away from 0 and
  ``s`` near the edge of its half symbol
  (``test_tr_unit.py::test_loop_disable_with_centre_moved``). In a closed
  loop ``s`` sits near ``256 c``, so any top-level run that disables the
  loop without a datapath reset after the centre has moved past about 520
  would stop on it. The assertion, not the design, is at fault. It is not
  changed here.

* The coverage plugin tells an expected failure from a broken run by the
  exception, by build errors and by wall-clock time-outs. A simulation
  that crashes is not recognized as such, so a test that turns the crash
  into a failed assertion is taken as its expected failure.

* The dt_tr unit tests run at ``P = 4``, where the coherence threshold is
  0, so the comparison against a nonzero threshold is reached only by the
  ``P = 16`` top-level runs. The harness also keeps the loop open, because
  ``synth_freq`` does not move its input, so the tests check every output
  against the model but not the settling of a closed loop.

* The saturation of ``u`` (``dt_tr.v``) and of the predicted error ``ep``
  (``dt_tr_loop.v``) can be reached only with the loop centre above about
  24,000 (section 4.4), that is after more than 1.5 million loop updates
  and at least 47 recentering moves the same way. No proof shows them
  unreachable and no test reaches them.

* ``test_dmap_unit.py`` runs ``dt_dmap`` in Icarus at ``P = 4`` only, and
  ``ctl_mod16`` does not change within a case. In a review on copies of the
  design it missed four of eight planted faults: the LLR scale or the mode
  pipeline taking ``ctl_mod16`` a clock early, a symbol split bounded by
  ``P * P / 2`` (equal to ``2 P`` only at ``P = 4``), and a combinational
  block that read the mode bit only inside a function body. Icarus warns
  of such a block only when its event list is empty, so a hidden read
  shows only where the hidden value changes during a case. The harness
  also leaves the noise, level and pilot error outputs unchecked, and the
  drop counter never reaches its saturation. Whether the Verilator tests
  catch these four faults was not run.
