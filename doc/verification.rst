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

Three sign-off measurements sit on top of the tests. Line and branch coverage
shows what the top-level tests exercise, the cover points show that the
events of the plan occur, and planted faults (mutants) show whether the tests
notice a wrong line.

2 Make targets
==============

The targets that run verification are listed in the following table. The
first three and ``mutants-ci`` form the per-landing CI.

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
     - every test in ``dv/tests`` except the release sweep
     - any test fails
   * - ``elab``
     - Yosys elaboration at ``P`` = 16 and 4
     - a latch, a combinational loop, or an undriven or multiply driven net
   * - ``formal``
     - every proof in ``formal/`` with SymbiYosys, into ``build/formal``
     - any result other than PASS, including an undecided proof or one that
       does not elaborate
   * - ``coverage``
     - the top-level tests on a coverage build at ``P = 16``, then the
       coverage report
     - no passing run or no coverage data (a figure below target is
       printed, not failed)
   * - ``mutants``
     - the mutant rows whose unit's own tests pass, each on a copy
     - a survivor that is neither waived nor proved equivalent, a time-out,
       an error, or a row that could not run
   * - ``mutants-ci``
     - the mutant rows whose tests are unit testbenches (section 6.4)
     - as ``mutants``
   * - ``synth``
     - Yosys synthesis, then OpenROAD buffering and timing of each listed
       module at the slow corner (section 9)
     - a failed run, an incomplete report, or negative setup or hold slack
   * - ``sweep``
     - the release sweep at ``P = 64``
     - any test fails
   * - ``acq``
     - the acquisition time on the eight named seeds at ``P = 64``
       (section 8)
     - any seed over 24,000 clocks or not locked

3 Cover points
==============

The cover points of this plan are events that the requirements or the
design review call out. ``make coverage`` reads them from the records of
every passing top-level run (``events.rec``, ``axis.rec`` and ``cfg.rec``).
They are listed in the following table with the last measured result.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - cover point
     - event
     - result
   * - ``bank_swap``
     - CD bank swap requested and acknowledged
     - not measured
   * - ``scan_found``
     - CD scan ends with a result
     - not measured
   * - ``scan_failed``
     - CD scan reports a flat metric
     - not measured
   * - ``coarse_offset``
     - coarse frequency estimate done
     - not measured
   * - ``timestamp``
     - training timestamp reported
     - not measured
   * - ``initial_quadrant``
     - initial quadrant handed to dt_cpr
     - not measured
   * - ``recenter``
     - tap recentering requested and acknowledged
     - not measured
   * - ``pilot_error``
     - pilot decision error reported
     - not measured
   * - ``marker_beat``
     - beat with the start-of-superframe marker
     - not measured
   * - ``last_beat``
     - beat with tlast
     - not measured
   * - ``abort_beat``
     - closing beat with the abort bit
     - not measured
   * - ``dropped_beat``
     - beat offered with tready low
     - not measured
   * - ``dp_reset``
     - datapath soft reset asserted
     - not measured
   * - ``mod16``
     - 16QAM mode selected
     - not measured

4 Line and branch coverage
==========================

4.1 Method
----------

The coverage build is the top-level testbench of ``dv/tb/tbrun.py`` built
with Verilator ``--coverage-line``, which counts every statement block and
every arm of each ``if`` and ``case``. ``tbrun.py`` takes no extra Verilator
flags, so ``dv/coverage/line_coverage.py`` is loaded as a pytest plugin that
adds the flag, moves the build to ``build/coverage`` and keeps each run's
coverage file. Every unit checker of ``dv/checkers`` is bound in this build
as in the plain testbench build, so their concurrent assertions run at the
top level.

Two pytest shards run the top-level tests at ``P = 16`` (the ``P = 64``
test is left out to keep the target near half an hour). Only runs of tests
that pass are merged, with ``verilator_coverage --write``. The report counts
a point as hit when any instance of it is hit, and prints the line and
branch figures per unit against the target of 90%. Annotated sources are
written to ``build/coverage/annotated``.

4.2 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one file or line
range per row with its reason. The only exclusions are the six generated
constant tables (``dt_cde_ramp_rom``, ``dt_cpr_phasor``, ``dt_fe_taps``,
``dt_foe_sincos_rom``, ``dt_tr_atan_rom`` and ``dt_tr_weight_rom``). An entry
of such a table is reached only when a test drives its address, and it holds
a constant rather than logic. The report prints the excluded point count of
each unit.

4.3 Results
-----------

No figure has been measured yet. The first coverage build, at ``-O2``, was
stopped after 88 minutes on a shared machine, when gcc had spent over 25 CPU
minutes on each of its three largest generated files. A second build, at
``-O1`` throughout, was stopped after 32 minutes with its largest run-once
file still compiling after 24 CPU minutes. The committed build compiles the
run-once code at ``-O0``, and it has not been run yet. The 90% target is
therefore unmet until ``make coverage`` reports a figure.

5 Formal proofs
===============

Each proof runs the designer's property wrapper at ``P = 4`` with a short
superframe (256 symbols, 16 training symbols, a pilot every 8 symbols). A
proof by PDR or by k-induction holds for every depth. The induction length is
given for the k-induction proofs, and the search depth for the cover run. The
proofs are listed in the following table with the result of ``make formal``.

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
       cause. LLRs are enabled only in LOCKED.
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
     - the ``dt_cdc`` unit testbench in ``make test``, and ``make coverage``
   * - ``dt_cpr_unwrap``
     - ``dt_cpr_unwrap_chk``: ``a_unwrap_equal``, ``a_carry_equal``
     - ``make coverage`` only
   * - ``dt_ctl_seq_bound``
     - ``dt_ctl_chk``: ``a_acq_bound``, ``a_llr_only_locked``
     - ``make coverage`` only
   * - ``dt_dmap_marker``
     - ``dt_dmap_chk``: ``a_marker_latency``
     - ``make coverage`` only

The plain top-level build of ``dv/tb/tbrun.py`` compiles ``dt_rx_chk`` and
no unit checker, so ``make test`` does not run the last three.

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
seed and skips lines already drawn. A row leaves the table only when it does
not build or its line is gone.

6.2 Running
-----------

``dv/mutants/run.sh [-j JOBS] [ID ...]`` copies the work tree (tracked files
and new files that are not ignored) to ``build/mutants/tree``. It first
elaborates every unit named by the selected rows and runs every named test
on the unmutated copy. A row whose unit does not elaborate or whose test
fails unmutated is reported as not run. Each row then gets its own copy, in
which the drawn line is found by its text (nearest to its drawn number) and
replaced. The result of a row is decided by the rules in the following
table.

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

Waivers and equivalence proofs are listed in ``dv/mutants/waivers.tsv``
with a reason each. At most two rows can be waived.

6.3 Results
-----------

The table was run once, row by row, with ``run.sh -j 1``. The rows of the
unit testbenches ran on the work tree at commit ``6597488`` and the top-level
rows at commit ``3a5813a``, each with a few uncommitted files of other units
in the tree. The baseline results of the tests named in the table are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - test
     - unmutated result
   * - ``test_cdc_unit.py::test_unit_against_model``
     - passes
   * - ``test_eq_unit.py::test_eqa_cma_against_model``
     - passes
   * - ``test_eq_unit.py::test_mimo_fixed_taps``
     - passes
   * - ``test_top_apb.py::test_registers_reset_access_and_errors``
     - fails, because the first register read after reset completes with one
       wait state where the test expects none
   * - ``test_top_e2e.py::test_qpsk_cd_fixed_p16``
     - marked as an expected failure (the penalty is about 7.5 dB against
       0.5 dB)
   * - ``test_top_e2e.py::test_qpsk_cd_scan_p16``
     - marked as an expected failure (frame lock is lost after the first
       marker)

An expected failure cannot tell a mutant from the design, so the 26 rows
whose test is a top-level test were not run. Of the 4 rows that ran, 3 were
killed and one survived. No row failed to build and no line was gone. The
rows and their results are listed in the following table. The full old and
new text of each row is in ``dv/mutants/table.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 6 8 26 18 22 20

   * - id
     - class
     - line
     - fault
     - test
     - result
   * - M01
     - control
     - ``dt_ctl_regs.v:293``
     - ``1'b0`` to ``1'b1``
     - top apb registers
     - not run (test fails unmutated)
   * - M02
     - control
     - ``dt_ctl_seq.v:316``
     - ``==`` to ``!=``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M03
     - control
     - ``dt_cde.v:481``
     - ``1'b0`` to ``1'b1``
     - top e2e CD scan
     - not run (test fails unmutated)
   * - M04
     - control
     - ``dt_cpr_slip.v:225``
     - ``&&`` to ``||``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M05
     - control
     - ``dt_tr_loop.v:113``
     - ``&&`` to ``||``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M06
     - control
     - ``dt_eqa_grad.v:160``
     - ``1'b0`` to ``1'b1``
     - eq unit CMA model
     - survived
   * - M07
     - control
     - ``dt_cde.v:488``
     - ``&&`` to ``||``
     - top e2e CD scan
     - not run (test fails unmutated)
   * - M08
     - control
     - ``dt_foe_coarse.v:283``
     - ``&`` to ``|``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M09
     - control
     - ``dt_ctl_regs.v:258``
     - ``==`` to ``!=``
     - top apb registers
     - not run (test fails unmutated)
   * - M10
     - control
     - ``dt_fsync_quad.v:148``
     - ``1'b0`` to ``1'b1``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M11
     - control
     - ``dt_ctl_regs.v:414``
     - ``1'b0`` to ``1'b1``
     - top apb registers
     - not run (test fails unmutated)
   * - M12
     - control
     - ``dt_ctl_seq.v:295``
     - ``==`` to ``!=``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M13
     - control
     - ``dt_foe.v:198``
     - ``1'b0`` to ``1'b1``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M14
     - control
     - ``dt_tr.v:279``
     - ``&&`` to ``||``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M15
     - control
     - ``dt_cde.v:157``
     - ``1'b1`` to ``1'b0``
     - top e2e CD scan
     - not run (test fails unmutated)
   * - M16
     - data
     - ``dt_cpr.v:673``
     - ``+`` to ``-``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M17
     - data
     - ``dt_cdc_bfly.v:52``
     - ``-`` to ``+``
     - cdc unit model
     - killed
   * - M18
     - data
     - ``dt_fe_los.v:121``
     - ``1'b1`` to ``1'b0``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M19
     - data
     - ``dt_tr_loop.v:37``
     - ``+`` to ``-``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M20
     - data
     - ``dt_cpr_slip.v:255``
     - ``+`` to ``-``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M21
     - data
     - ``dt_tr_loop.v:147``
     - ``1'b0`` to ``1'b1``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M22
     - data
     - ``dt_dmap_noise.v:287``
     - ``1'b0`` to ``1'b1``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M23
     - data
     - ``dt_tr.v:178``
     - ``+`` to ``-``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M24
     - data
     - ``dt_fsync_ts.v:81``
     - ``1'b0`` to ``1'b1``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M25
     - data
     - ``dt_mimo.v:109``
     - ``==`` to ``!=``
     - eq unit fixed taps
     - killed
   * - M26
     - data
     - ``dt_dmap_noise.v:378``
     - ``-`` to ``+``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M27
     - data
     - ``dt_cdc.v:88``
     - ``1'b0`` to ``1'b1``
     - cdc unit model
     - killed
   * - M28
     - data
     - ``dt_cpr_vv.v:160``
     - ``+`` to ``-``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M29
     - data
     - ``dt_dmap.v:222``
     - ``==`` to ``!=``
     - top e2e CD fixed
     - not run (test fails unmutated)
   * - M30
     - data
     - ``dt_fsync.v:310``
     - ``1'b0`` to ``1'b1``
     - top e2e CD fixed
     - not run (test fails unmutated)

Mutant M06 changes ``s5_valid <= 1'b0`` to ``1'b1`` on line 160 of
``dt_eqa_grad``, the valid of the gradient pipeline's fifth stage. It
survived its test and every other test of ``test_eq_unit.py`` (13 tests),
and also a probe that releases ``rst_n`` in mid-traffic without an
``EQ_CFG.INIT`` pulse and compares the taps with the model. It is neither
waived nor proved equivalent, so ``make mutants`` fails on it. The proposed
killing test is a bound assertion in ``dt_eqa_chk`` that ``s5_valid``
follows the gradient input valid by the stage latency on every clock,
including the clocks around a reset. No equivalence run was made.

6.4 Rows in ``make mutants`` and in CI
--------------------------------------

``make mutants`` runs every row whose unit's own tests pass on the
unmutated design. These are all rows except the three of ``dt_cde`` (M03,
M07 and M15), whose test ``test_qpsk_cd_scan_p16`` is still an expected
failure. The runner deals the rows to one fixed copy per job
(``MUTANT_JOBS``) and builds through ccache when it is installed, so that a
copy keeps its testbench build from row to row. A mutated line still
changes most of the generated C++ of the top-level testbench, and the cache
saved about one build in five.

CI runs ``make mutants-ci``, which holds the four rows whose tests are unit
testbenches (M06, M17, M25 and M27). Each top-level row rebuilds the
``P = 16`` testbench, which took 20 to 30 minutes per row on the shared
machine, so the 20 top-level rows would take CI far past its two-hour limit
and run in ``make mutants`` only. M06 is killed by the assertion
``a_gradient_block_real`` of the dt_eqa checker, which holds that every block
at the gradient output entered the sums three clocks earlier, so its
waiver is withdrawn. One run of ``make mutants-ci`` on a clean clone killed
all four rows (M06 in 25 s, M17 in 20 s, M25 in 25 s, M27 in 21 s) in
2 minutes 50 seconds with its baseline.

The lines of M05, M19 and M23 (``dt_tr``), M28 (``dt_cpr_vv``) and M29
(``dt_dmap``) are gone from the current design, so these rows leave the
table at their next run. No new draw has been made to replace them.

Partial runs of ``make mutants`` were made on a loaded machine, each after
its baseline tests passed. Their results are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 54

   * - id
     - result
     - seconds
     - run
   * - M01
     - killed
     - 1,643
     - commit ``8de3be0``, ``-j 2``, 1,800 s limit
   * - M02
     - timeout (no kill)
     - 1,802
     - commit ``8de3be0``, ``-j 2``, 1,800 s limit
   * - M06
     - survived
     - 151
     - commit ``04a43bc``, before the checker assertion
   * - M06
     - killed
     - 25
     - ``make mutants-ci`` on a clean clone, with ``a_gradient_block_real``
   * - M17
     - killed
     - 101
     - commit ``04a43bc``, ``-j 2``, 3,000 s limit
   * - M25
     - killed
     - 115
     - commit ``04a43bc``, ``-j 2``, 3,000 s limit
   * - M27
     - killed
     - 82
     - commit ``04a43bc``, ``-j 2``, 3,000 s limit
   * - M09
     - killed
     - 535
     - commit ``04a43bc``, ``-j 1``, 3,000 s limit

The other top-level rows (M04, M08, M10 to M14, M16, M18, M20 to M22, M24,
M26 and M30) have not run.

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
with the QPSK level 91 (the reset value of EQ_DD_CFG.DD_LEVEL), and 16,170
with the 16QAM level 35. The BER is held to the closed-form
curve at the run's Es/N0, and where the channel has PDL, to the curve at
each polarization's SNR behind a zero-forcing inverse of the PMD and PDL.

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
       +1.5 GHz, 200 kHz, Es/N0 for a BER of 1e-3 behind the inverse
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
       before, and 8 before a training, in DP-QPSK at 16 dB and DP-16QAM at
       22 dB
     - every symbol error lies between 16 symbols before a jump and the
       first pilot after it, and every stage matches
   * - ``test_qpsk_penalty_split``
     - the DP-QPSK case of section 7.2 (release sweep)
     - every float twin runs and the sliced dt_cpr output agrees with the
       LLR signs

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
     - No frame lock within 24,000 clocks. The sequencer stays in PLL from
       cycle 10,102 until the attempt fails at 18,807, while the coarse
       estimate of each training walks down by 1 to 2.4 MHz. cpr_test_phase
       differs from the model at sporadic words from cycle 9,578 on.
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
the LLR signs. A BER is turned into a loss through the Es/N0 at which the
closed-form curve gives it.

The split was measured with ``python3 -m pytest
dv/tests/test_top_carrier.py -k penalty_split -s``, first on the RTL of
commit ``660e766``, which holds the taps in mode 3, and then on the merged
design of section 7.1 (commit ``5ccc254``), which adapts in DD and gives a
zero LLR the sign of its term. On the merged design the run failed on the
dt_dmap checker of section 7.1, so the split was computed from its records
with the same functions. The run is seed 1304, DP-QPSK at Es/N0 10 dB,
2,300 ps/nm set by register, -0.3 GHz and 100 kHz, the stimulus of
``test_cd_set_by_register[p2300]``, over 94,488 payload bits of three
superframes. The results are given in the following table, in dB.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - stage
     - measure
     - ``660e766``
     - ``5ccc254``
   * - front end (dt_fe)
     - twin SNR 37.4 dB, loop state fitted per 64 words
     - 0.008
     - 0.008
   * - CD filter (dt_cdc)
     - twin SNR 51.8 dB
     - 0.000
     - 0.000
   * - interpolator (dt_tr)
     - twin SNR 51.9 dB
     - 0.000
     - 0.000
   * - equalizer filter (dt_mimo)
     - twin SNR 49.4 and 49.5 dB
     - 0.001
     - 0.000
   * - equalizer adaptation (dt_eqa)
     - least-squares bound against the recorded taps, X (9.82 against
       9.68 dB, then 9.78 against 9.70 dB)
     - 0.11
     - 0.08
   * - rest ahead of dt_mimo
     - Es/N0 less the least-squares bound, less the three twins above
     - 0.18
     - 0.22
   * - NCO (dt_foe)
     - twin SNR 47.9 and 48.0 dB
     - 0.001
     - 0.001
   * - carrier recovery (dt_cpr)
     - slicer BER with the genie phase against dt_cpr's output (1.22e-3
       against 1.42e-3, then 1.27e-3 against 1.47e-3), twin SNR 34.4 and
       34.8 dB
     - 0.13
     - 0.13
   * - LLR (dt_dmap)
     - slicer BER of dt_cpr's output against the LLR signs (1.42e-3
       against 1.62e-3, then 1.47e-3 against 1.43e-3)
     - 0.12
     - -0.03
   * - total
     - BER against the closed-form curve (1.62e-3, then 1.43e-3)
     - 0.62
     - 0.51

The rows up to dt_foe come from the data-aided SNR, and those from dt_cpr on
from the BER. Ahead of dt_cpr the two measures give 0.41 and 0.36 dB on the
first design and 0.27 and 0.39 dB on the second, so the rows do not add up
exactly to the total. Quantization is below 0.02 dB in every stage. On the
first design the largest shares were the adaptation noise of CMA, left in
the taps because mode 3 held them, the phase errors of the 33-symbol
Viterbi-Viterbi window (CPR_SLIPS stayed 0), and the LLR rounding: the LLR
was 0 for ``-8192 <= v*K < 8192``, which a hard decision reads as a zero
bit, and 53 of the 153 bit errors were such zero LLRs on sent one bits.
DD and the revised LLR rounding remove most of the first and all of the
third. The rest ahead of dt_mimo (0.18 to 0.22 dB) is not split further.
It holds the genie's own averaging noise, about 0.03 dB for 129 symbols,
the ADC's 8-bit quantization and clipping, and the residual that a 15-tap
filter leaves.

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
base. A CD scan result may be off by 200 ps/nm, the product's coarse step,
which the Design Specification, section 4.4.9, gives as a residual that the
equalizer takes up.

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
   * - ``test_loop_at_rail_recovers``
     - +-100 ppm with TR_RAIL at 80 ppm, then a step to +-60 ppm
     - lock held at the rail with the phase of the Design Specification,
       section 4.5.8, word within 1 ppm after the step, phase back to zero
   * - ``test_recentering_each_way_in_lock``
     - 28 ps DGD blended in and out over eight superframes each behind 2 dB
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
   * - ``test_timestamp_two_reacquisitions``, ``..._ten_...`` (sweep)
     - losses of light and datapath resets in turn, +80 ppm, 15 ps DGD
     - timestamps within 2/64 symbol and one marker latency over all locks
   * - ``test_acquisition_sequence_p16``
     - two of the eight seeds, CD unknown, signal after a dark start
     - states in order without FAIL, first LLR within the sequencer's bound
   * - ``test_acquisition_time_p64`` (``make acq``)
     - the eight seeds at P = 64
     - first LLR within 24,000 clocks of the signal
   * - ``test_protection_switch_to_new_cd``
     - loss of light in mid-superframe, return at -1,900 ps/nm from 1,400
     - abort beat, new scan within 200 ps/nm, LOS cause, no bit error
       after relock, one marker latency before and one after
   * - ``test_negative_cd_scan_iq_swap``
     - +2,100 ps/nm with both polarizations IQ-swapped, CD scanned
     - scan within 200 ps/nm of -2,100, CONJ set, lock
   * - ``test_coarse_offset_edge_locks``
     - +-2.5 and +-2.45 GHz
     - lock, FOE_FREQ within 1 MHz, stages match
   * - ``test_unmodulated_input_declares_no_frame``
     - a constant point, and a dotting pattern with a clock tone
     - no state past FRAME_SRCH, no quadrant, FSYNC_STAT.FOUND clear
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
   * - ``test_pilot_monitors_and_channel_figures``
     - Es/N0 9 dB, -1,700 ps/nm scanned, 10 ps DGD, +1.2 GHz
     - NOISE_VAR, SNR and PILOT_ERR equal the model on the recorded pilots,
       CD_CHANNEL and FREQ_OFFSET near the channel
   * - ``test_snapshot_capture_and_read``
     - a tr capture in lock, a read and a START during it
     - every entry equals the tr record, the read is refused

8.3 Results
-----------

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
     - word mean -432,533 for -429,497 (std 3,508) and +432,351 for
       +429,497 (std 68,252), RMS phase error 6.63 and 15.1/1024 symbol
     - pass
   * - ``test_rms_phase_error_loop_80ppm``
     - RMS phase error 7.71/1024 symbol (limit 20.5), mean -0.27, worst 23.6
       with the tracking gear (17.0, -0.5 and 68.9 before it)
     - pass
   * - ``test_loop_at_rail_recovers[plus100]``, ``[minus100]``
     - phase at the rail +34.1 and -34.1/1024 symbol (34.1 given by section
       4.5.8), word after the step within 1,724 and 755 of the new offset,
       settled in 2,275 and 2,357 clocks, phase after 0.0 and 0.3
     - pass
   * - ``test_recentering_each_way_in_lock``
     - one request each way (direction 0 at cycle 34,776, 1 at 58,553), marker
       latency 73 clocks throughout, 5 and 2 bit errors in the superframes of
       the moves, timestamps -4.25 and -4.36, then +8.22 and +7.19/64 symbol
       either side of the moves and up to 25.9/64 while the taps settle,
       every stage matches the model
     - fail (expected)
   * - ``test_timestamp_across_cd[m2400]``, ``[p2450]``
     - errors -4.73 and +6.06/64 symbol, then timing lock lost on the swing
       back to the acquisition gear (STATUS 0x00200065), and +0.25, -3.92,
       -1.97, +5.38/64 symbol
     - fail (expected)
   * - ``test_timestamp_frequency_offset[m2p5]``, ``[p2p5]``
     - worst errors 1.25 and 1.09/64 symbol
     - pass
   * - ``test_timestamp_two_reacquisitions``
     - errors mean -0.19, std 0.96, worst 1.73/64 symbol over 7 stamps,
       marker latency 73 clocks in all three locks
     - pass
   * - ``test_timestamp_ten_reacquisitions`` (sweep)
     - errors mean -0.63, std 1.92, worst 4.80/64 symbol over 27 stamps in
       eleven locks, marker latency 73 clocks in every lock, 88 s of
       simulation for 109,600 clocks
     - fail (expected)
   * - ``test_acquisition_sequence_p16[cd_m6800]``, ``[cd_p4400]``
     - 10,273 and 10,270 clocks from signal to the first LLR (FLUSH 220,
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

The P = 64 acquisition figure of ``make acq`` has not been measured. The
other parameter cases (``minus100``, the CD and offset cases not named
above, ``m2p50``, ``p2p45``, ``m2p45``) were not run.

9 Synthesis and timing
======================

9.1 Method
----------

``make synth`` runs ``syn/run.sh`` on the modules listed in ``SYN_MODULES``,
one at a time. Yosys reads the sources with ``read_slang`` and keeps the
hierarchy, so that each lane or instance is mapped on its own and a run
stays within about 10 GB. The RAM wrappers are kept as black boxes because
they become PDK macros. Generic synthesis (``synth -noabc``) is followed by
``dfflibmap`` and ``abc -D 2500`` on the ASAP7 RVT libraries of the slow
corner, without the cells that the OpenROAD flow does not use. OpenROAD
then buffers the nets that break the slew, capacitance or fanout limits
(``repair_design -pre_placement``), because Yosys leaves every enable and
select unbuffered, and times the netlist against ``syn/dt_rx.sdc``. This is the one
constraint file of the top, and its values are listed in the following
table.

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
data pins are timed. The paths into and out of the RAM macros are not timed,
because the black boxes carry no timing model.

9.2 Sizes
---------

The front end does not fit one run at ``P = 64``, because it stopped at
the 10 GB limit in technology mapping. The other datapath units were not
tried at ``P = 64``. Such a unit is synthesized whole at a reduced size, where every
per-lane path is the same as at the product size. The submodules that hold
its lane-wide logic (sum trees, the prefix unwrap, the gradient sums and the
loop updates) are synthesized alone at ``P = 64``, so that every path that
grows with ``P`` is timed at the product size. The reduced sizes in
``SYN_MODULES`` were chosen for the run time on a shared machine, not by
memory. The FFT of ``dt_cdc`` grows by stages of the same butterfly, so its
longest path is expected to stay the same, but ``dt_cdc_fft`` has not been
synthesized at ``P = 64``.

9.3 Results
-----------

The modules that ran with ``make synth`` are listed in the following table,
with the cell count after synthesis and the slacks after buffering at the
slow corner. The other modules of ``SYN_MODULES`` did not reach their turn
in the time available and have no figure.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 18 18 20

   * - module
     - P
     - cells
     - worst setup slack (ps)
     - total negative slack (ps)
     - worst hold slack (ps)
   * - ``dt_cdg``
     - 64
     - 12,818
     - 561.2
     - 0
     - 63.1

10 Known issues
===============

The open items of sign-off are listed in the following table, each with
its reason. The failing tests and the missed targets are listed in the
README's known issues, each with its figure.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - issue
     - reason
   * - Line and branch coverage and the cover points are not measured.
     - The coverage build did not finish in the time available (section 4.3).
   * - Only the four unit-testbench mutant rows run in CI, and 15 top-level
       rows have never run.
     - Each top-level row rebuilds the ``P = 16`` testbench for 20 to 30
       minutes (section 6.4). M02 reached the runner's time limit, which is
       not a kill.
   * - Five mutant rows have lost their lines and no new draw replaces them.
     - The lines of M05, M19, M23, M28 and M29 were rewritten by later design
       changes (section 6.4).
   * - Most units are not synthesized and timed (section 9.3).
     - Synthesis of ``dt_fe`` at ``P = 16`` took 83 minutes on the shared
       machine, so only ``dt_cdg`` and the lane-wide ``dt_fe_loop`` have a
       buffered slow-corner figure.
   * - No unit is synthesized whole at ``P = 64``.
     - ``dt_fe`` at ``P = 64`` passed the 10 GB limit in technology mapping.
       The other datapath units are of the same order.
   * - Paths to and from the RAM macros are not timed.
     - The RAM wrappers are black boxes without a timing model in
       ``make synth``.
   * - The coverage build depends on module globals of ``dv/tb/tbrun.py``.
     - ``tbrun.py`` takes no extra Verilator flags or sources, so the plugin
       replaces ``VERILATOR_FLAGS``, ``TB_SOURCES``, ``BUILD_DIR`` and
       ``run``. A change of those names breaks ``make coverage``, which then
       fails rather than measuring nothing.
   * - ``make coverage`` leaves out ``test_qpsk_cd_fixed_p64_short``.
     - A second coverage build at ``P = 64`` would double the target's time.
       Coverage at the product size is not measured.
   * - ``make acq`` and ``make sweep`` have not been run.
     - Their ``P = 64`` testbench build takes over 40 minutes and did not fit
       beside the other work on the shared machine.
