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

6.2 Running
-----------

``dv/mutants/run.sh [-j JOBS] [ID ...]`` copies the work tree (tracked files
and new files that are not ignored) to ``build/mutants/tree``. It first
elaborates every unit named by the selected rows and runs every named test
on the unmutated copy. A row whose unit does not elaborate or whose test
fails unmutated is reported as not run. The rows are then dealt to one copy
per job, and each row in turn is applied to its job's copy. The drawn line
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
       An expected failure (section 10)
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
     - M07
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
M21, M26, M32 and M33 ran at commit ``776cd0b``. Two rows are waived and
three still survive (section 6.4.2). Every baseline test passed unmutated in
each run, and no row failed to build or lost its line.

The results are listed in the following table, each with the test or proof
the row names now and the make target that runs it. The seconds are the
wall time of a row with its build, with two rows at a time and other runs
beside them on the shared machine (load average 12 to 19 in the first runs
and 15 to 30 in the last). The builds dominate them, and the last runs
found the compiler cache filled.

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
     - ``test_top_small.py::test_cd_scan_flat_p4``
     - waived
     - 410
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
     - ``test_top_small.py::test_cd_scan_flat_p4``
     - survived
     - 439
     - ``mutants``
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
     - ``test_top_small.py::test_qpsk_random_state_p4``
     - waived
     - 440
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
     - ``test_top_small.py::test_qpsk_random_state_p4``
     - survived
     - 457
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
     - ``dt_cpr``
     - data
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - killed
     - 222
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
     - ``dt_dmap_noise``
     - data
     - ``test_top_small_monitor.py::test_noise_var_against_pilots_p4``
     - killed
     - 732
     - ``mutants-ci``
   * - M24
     - ``dt_fsync_ts``
     - data
     - ``test_top_small.py::test_qpsk_cd_fixed_p4``
     - survived
     - 529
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

6.4.2 Waivers and survivors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

M03 and M10 are waived in ``dv/mutants/waivers.tsv``. Both change a valid
bit's reset value into a result path whose first real result overwrites the
value taken, so neither can reach a port or a register. A miter proof would
need an invariant over the scan's flag pipeline (M03) or the quadrant
search's run counters (M10), and none was written. The rows that still
survive are listed in the following table, and ``make mutants`` fails on
them.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - id
     - effect of the fault
     - missing test or proof
   * - M07
     - a scan phase ends on every round result, and also on a phase-end flag
       that enters the flag pipeline while ``cdc_edge_valid`` is low. With a
       gap in the edge words just before the last word of a phase, the
       flatness check or the result is taken before the last round arrives.
       Edge words come on every clock while ADC words arrive, so the fault
       needs an ADC gap at that word.
     - a scan with ``adc_valid`` low just before the last word of a phase,
       against the model. Not written.
   * - M13
     - the NCO frequency register leaves reset at all ones. Only
       ``phase_next`` takes it, for one clock, and ``phase_next`` is used
       only while ``fsync_valid`` is high, which it is not in the first two
       clocks after reset.
     - a sequential proof. A Yosys miter of ``dt_foe`` at ``P = 4`` with both
       copies started from one shared state, checked with SymbiYosys
       (yices) for 5 clocks from reset, did not finish in 10 minutes on the
       NCO and coarse-estimator multipliers.
   * - M24
     - the captured timestamp phase leaves reset at all ones. It is read only
       at ``close``, which follows a capture by the length of ``pend``, so
       the reset value is never used.
     - a sequential proof. The same kind of miter of ``dt_fsync_ts`` with
       the invariant that ``cap_phase`` agrees in both copies or ``pend`` is
       zero did not finish in 10 minutes with yices induction nor in 25
       minutes with ABC PDR, on the multipliers of the group-delay term.

6.5 Rows in CI
--------------

``.ci/run`` starts ``make mutants-ci`` beside ``make ci``, and each writes its
log to ``build``. ``mutants-ci`` runs the 23 rows that section 6.4 lists as
killed by a test, two at a time with two build jobs each, which with the six
pytest jobs of ``make test`` gives one job per core. A killed row that
survives there fails CI. The proved, waived and surviving rows run in
``make mutants`` only. The runner builds through ccache when it is
installed, and each job's copy keeps its testbench build from row to row.
``make test`` starts the ``P = 16`` testbench build at once, beside the unit
and model tests, because every top-level test waits for it.

The first run of all 30 rows (``run.sh -j 2``) took 63 minutes at a load
average of 12 to 23, with other runs beside it. On a clean clone with an
empty HOME, ``.ci/run`` took 33 minutes, of which ``make test`` was 30
minutes (258 tests passed, 14 expected failures), and the 17 rows of
``mutants-ci`` then in the list ran beside it at 28 to 118 s a row, every one
killed. At commit
``900b4f9``, in a work tree whose compiler cache was already filled,
``make mutants-ci`` took 29 minutes (1,753 s) for the 23 rows at a load
average of about 21 with other runs beside it. The unmutated baselines took
506 s of it, one after another, and the rows 22 to 287 s each, every one
killed. It has not been timed beside ``make ci`` on a clean clone.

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
       before, and 8 before a training, in DP-QPSK at 16 dB and DP-16QAM at
       22 dB
     - every symbol error lies between 16 symbols before a jump and the
       first pilot after it, and every stage matches. The two 16QAM
       superframes sent with the start values of the dt_dmap section are
       counted but not charged, because those values place the level
       threshold for the 16QAM target, below the signal at 22 dB, and a
       few level bits fail there without any slip.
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

The equalizer adaptation loses 0.46 dB at the target. The genie SNR at
dt_foe rises only from 11.8 to 12.1 dB over the superframes after lock, so
the loss is mostly not a transient of DD entry. At Es/N0 22 dB
(the 16QAM slip case, seed 2502) the least-squares bound is 21.3 dB and the
recorded taps reach 19.4 dB, a loss of 1.9 dB. A loss that grows with the
SNR in this way is a floor near 23 to 24 dB of SNR relative to the signal,
and not the misadjustment of the LMS step, which scales with the noise. A
float DD-LMS of dt_eqa's structure (15 taps at ``T/2``, the gradient of each
16-symbol block applied 23 blocks later, the step of the dt_eqa section on
unit-power samples, the fixed decision grid) loses 0.07 dB at DD_MU 6 on
the float field without linewidth, 0.11 dB at 5 and 0.06 dB at 7. Behind
the float search on the field with the linewidth it reaches a BER of
2.27e-2 against 2.22e-2 for the filter held at its start, so adaptation
through the search adds about 0.05 dB. The specified step therefore does
not cost the penalty. In the record each decision error meets its own
symbol (``|mimo + e|`` lies within 2 LSB of a 16QAM ring for 96% of the
symbols, against 8% with the error of the word before or after), and the
taps sit at the equilibrium of
that error (its normalized correlation with every filter input is below
0.03). The floor is therefore the equilibrium of the decision-directed
error in the design, which the float DD-LMS does not show. Its cause has
not been found.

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
records of those tests, outside any make target.

Of the 0.90 dB, 0.46 dB is therefore the tap noise floor of dt_eqa, 0.25
dB the 33-symbol search of dt_cpr, and 0.14 dB lies ahead of dt_mimo. The
front end, CD filter, interpolator, filter and NCO arithmetic together cost
0.02 dB, and the LLRs nothing measurable.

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
base. The model of dt_tr walks the smoothing, the lock windows, the gear
and the loop together clock by clock, because the gear reads the lock and
the loop's average count, and the tr stage compares ``tr_lock`` and, at every
acknowledged recentering, the move direction and the seam samples, which the
recorder writes with the acknowledge. A CD scan result may be off by 200 ps/nm, the product's coarse step,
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
   * - ``test_rms_phase_error_requirement_channel``
     - the requirements' penalty channel with its CD scaled to the ``P = 16``
       range (2,000 ps/nm, 15 ps DGD, 500 krad/s SOP, +1.5 GHz, 200 kHz),
       +80 ppm, loop on, Es/N0 10.3 dB
     - DD throughout after lock, timing lock at the end, RMS interpolation
       phase error after lock at most 1/50 symbol, stages match
   * - ``test_loop_at_rail_recovers``
     - +-100 ppm with TR_RAIL at 80 ppm, then a step to +-60 ppm
     - lock held at the rail with the phase of the Design Specification,
       section 4.5.8, word within 1 ppm after the step, phase back to zero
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
     - word mean -432,924 for -429,497 (std 2,763), RMS phase error
       4.38/1024 symbol with the reworked gears. With the earlier gear
       -432,533 (std 3,508) and +432,351 for +429,497 (std 68,252), RMS 6.63
       and 15.1/1024
     - pass
   * - ``test_rms_phase_error_loop_80ppm``
     - RMS phase error 3.79/1024 symbol (limit 20.5), mean -1.48, worst 9.8
       with the reworked gears, every stage matching the model (7.71, -0.27
       and 23.6 with the earlier tracking gear, 17.0, -0.5 and 68.9 before it)
     - pass
   * - ``test_rms_phase_error_requirement_channel``
     - RMS phase error 29.73/1024 symbol (limit 20.5), mean -19.24, worst
       65.9 over 2,581 words in DD with the reworked gears, lock held, every
       stage matching the model. The error is a swing to -54/1024 over some
       3,000 clocks after the change of gear, with a standard deviation of 3
       to 10/1024 within every 256 clocks. With
       the earlier tracking gear 70.07/1024 over 2,504 words, then timing
       lock lost (STATUS 0x00200025)
     - fail (expected)
   * - ``test_loop_at_rail_recovers[plus100]``, ``[minus100]``
     - with the reworked gears, phase at the rail +34.1 and -34.1/1024
       symbol (34.1 given by section 4.5.8), word after the step 8,928 and
       4,086 from the new offset (limit 4,295), phase after -13.6 and +8.5
       (limit 8), every tr and mimo word matching the model. The tracking
       gear rises about 1,100 clocks after the step and starts from an
       integrator average taken while the integrator was still leaving the
       rail. With the earlier gear 1,724 and 755, phase after 0.0 and 0.3
     - fail
   * - ``test_recentering_each_way_in_lock``
     - one request each way (direction 0 at cycle 31,147, 1 at 49,128) with
       the seam path, no bit error over 3,370,072 bits, marker latency 73
       clocks throughout, timestamps -5.33 and -4.22, then +8.16 and
       +8.25/64 symbol either side of the moves and up to 31.2/64 while the
       taps settle, every stage matches the model
     - fail (expected)
   * - ``test_timestamp_across_cd[m2400]``, ``[p2450]``
     - errors +3.53, +3.41, +3.09, +2.41 and -2.09, -1.70, -0.11,
       +1.06/64 symbol with the reworked gears, timing lock held, latency 73
       clocks. With the earlier tracking gear -4.73 and +6.06/64, then timing
       lock lost (STATUS 0x00200065), and +0.25, -3.92, -1.97, +5.38/64
     - fail (expected)
   * - ``test_timestamp_frequency_offset[m2p5]``, ``[zero]``
     - worst errors 1.25 (before the tracking gear) and 0.78/64 symbol (with
       the earlier tracking gear), marker latency 73 clocks
     - pass
   * - ``test_timestamp_frequency_offset[p2p5]``
     - stamps +0.88, +0.97 and +1.31/64 symbol with the reworked gears
       (-0.20, +2.03 and +1.09 with the earlier tracking gear), marker
       latency 72 clocks
     - pass
   * - ``test_timestamp_two_reacquisitions``
     - with the reworked gears errors mean -0.73, std 0.98, worst -2.39/64
       symbol over 7 stamps (-2.39 and -1.78 in the third lock), marker
       latency 73 clocks in all three locks. With the earlier gear mean
       -0.19, std 0.96, worst 1.73
     - fail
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

The P = 64 acquisition figure of ``make acq`` has not been measured. The
other parameter cases (``minus100``, the CD and offset cases not named
above, ``m2p50``, ``p2p45``, ``m2p45``) were not run.

9 Synthesis and timing
======================

9.1 Method
----------

``make synth`` runs ``syn/run.sh`` on the modules listed in ``SYN_MODULES``,
one at a time, each under a 7 GB memory limit and a 45-minute time limit
(``SYN_TIMEOUT``). A run that passes either limit is listed as failed or
timed out and makes the target fail. A job is written ``MODULE:P``, and a
further suffix of module names (for example
``dt_foe:64:dt_foe_coarse``) leaves those submodules out as black boxes,
whose pins are then not timed. Yosys reads the sources
with ``read_slang`` and keeps the hierarchy, so that each lane or instance is
mapped on its own. Generic synthesis (``synth -noabc``) maps carry chains to
Kogge-Stone prefix trees, as the stock OpenROAD flow does. ``dfflibmap`` and
ABC then map to the ASAP7 RVT libraries of the slow corner, without the cells
that the flow does not use. ABC runs a short script (``dc2``, then ``&nf``
with a 2,500 ps target) in place of its default one, which ran for over
20 minutes on the frame search alone. Its slacks are expected to be
pessimistic. Flip-flops are then named after their nets (``autoname``),
so that a timing report names the registers at both ends of a path. OpenROAD then buffers the nets that break the slew, capacitance
or fanout limits (``repair_design -pre_placement``), because Yosys leaves
every enable and select unbuffered, and times the netlist against
``syn/dt_rx.sdc``. This is the one constraint file of the top, and its values
are listed in the following table.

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

9.2 RAM macros
--------------

The RAM wrappers (``dt_ram_1p`` and ``dt_ram_1r1w``) hold a behavioral array
and instantiate no macro, so synthesis maps none of them to the PDK's
fakeram or fakeregfile macros. In the standard runs they are kept as black
boxes and left out of the timed netlist, because OpenROAD needs a LEF master
for every instance. The paths into and out of the four RAMs, listed in the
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
   * - ``dt_eqa_grad``
     - group and block sums of the tap gradients
   * - ``dt_eqa_upd``
     - gradient average and tap update
   * - ``dt_eqa_cent``, ``dt_eqa_sing``
     - tap energy, centroid and singularity sums over the 60 taps
   * - ``dt_eqa`` without its submodules
     - block error energy over the 128 error samples
   * - ``dt_tr_loop``
     - loop filter, whose phase step scales with ``P``
   * - ``dt_foe_coarse``
     - training correlation sum over the 128 symbols of a word
   * - ``dt_foe`` without ``dt_foe_coarse``
     - lane phase offsets of the NCO (up to 63 times the frequency word)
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
``dt_tr``. A run "without" a submodule leaves it out as a black box
(section 9.1), because the unit with it does not fit the memory limit at
``P = 64``.

The frame search (``dt_fsync_srch``) did not finish at ``P = 64`` (its
generic synthesis was still running after 28 minutes) or at ``P = 8`` (the
default ABC script was still running after 25 minutes), and both runs were
stopped. Its correlation and metric stages are per lane, and each level of
its heap is registered, so the run of ``dt_fsync`` at ``P = 4`` times every
stage of the search except the heap's extra levels at ``P = 64``. The FFT
of ``dt_cdc`` grows by stages of the same butterfly, so its longest path is
expected to stay the same, but ``dt_cdc`` has not been synthesized at
``P = 64``.

9.4 Results
-----------

The modules that ran with ``syn/run.sh`` as ``make synth`` calls it are
listed in the following table, with the cell count after synthesis and the
slacks after buffering at the slow corner. The rows at ``P = 4`` of
``dt_cdc``, ``dt_cde``, ``dt_ctl``, ``dt_dmap``, ``dt_fe``, ``dt_foe``,
``dt_fsync``, ``dt_mimo`` and ``dt_tr`` come from the previous run of the
same flow and were not run again. The lower memory limit and the naming of
the flip-flops change neither the logic nor the timing of a netlist. Every
module listed here meets setup and hold. ``dt_cpr`` is timed in parts,
which are described below the table.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 18 18 20

   * - module
     - P
     - cells
     - worst setup slack (ps)
     - total negative slack (ps)
     - worst hold slack (ps)
   * - ``dt_cdc``
     - 4
     - 294,904
     - 391.4
     - 0
     - 42.4
   * - ``dt_cde``
     - 4
     - 156,278
     - 792.6
     - 0
     - 35.9
   * - ``dt_cde_tree``
     - 64
     - 9,294
     - 627.5
     - 0
     - 88.6
   * - ``dt_cdg``
     - 64
     - 14,711
     - 1,123.5
     - 0
     - 64.8
   * - ``dt_cpr`` without ``dt_cpr_bps``
     - 4
     - 101,206
     - 156.9
     - 0
     - 35.3
   * - ``dt_cpr_bps``
     - 4
     - 452,571
     - 45.1
     - 0
     - 35.3
   * - ``dt_cpr_bps`` without ``dt_cpr_bps_phase`` and ``dt_cpr_bps_min``
     - 4
     - 115,447
     - 64.2
     - 0
     - 35.3
   * - ``dt_cpr_bps_min``
     - 4
     - 4,909
     - 355.9
     - 0
     - 271.1
   * - ``dt_cpr_bps_phase``
     - 4
     - 10,154
     - 406.1
     - 0
     - 141.9
   * - ``dt_cpr_bps_phase``
     - 64
     - 63,700
     - 325.6
     - 0
     - 141.9
   * - ``dt_cpr_pilot``
     - 64
     - 449
     - 1,368.5
     - 0
     - 35.9
   * - ``dt_cpr_slip``
     - 4
     - 3,058
     - 103.2
     - 0
     - 35.9
   * - ``dt_cpr_slip``
     - 64
     - 5,761
     - 52.4
     - 0
     - 35.9
   * - ``dt_cpr_unwrap``
     - 64
     - 3,160
     - 877.2
     - 0
     - 63.7
   * - ``dt_ctl``
     - 4
     - 97,776
     - 10.7
     - 0
     - 41.7
   * - ``dt_ctl_dgd``
     - 64
     - 86,863
     - 239.6
     - 0
     - 79.0
   * - ``dt_ctl_mon``
     - 64
     - 3,444
     - 90.2
     - 0
     - 35.3
   * - ``dt_dmap``
     - 4
     - 49,906
     - 958.4
     - 0
     - 35.9
   * - ``dt_dmap_noise``
     - 64
     - 19,869
     - 550.0
     - 0
     - 35.3
   * - ``dt_eqa`` with RAM macros, without ``dt_eqa_grad``
     - 4
     - 515,805
     - 360.9
     - 0
     - 15.1
   * - ``dt_eqa_cent``
     - 64
     - 112,359
     - 507.2
     - 0
     - 71.9
   * - ``dt_eqa_sing``
     - 64
     - 210,701
     - 369.7
     - 0
     - 61.2
   * - ``dt_eqa_upd``
     - 64
     - 115,014
     - 561.6
     - 0
     - 77.4
   * - ``dt_fe``
     - 4
     - 272,150
     - 489.2
     - 0
     - 68.2
   * - ``dt_fe_loop``
     - 64
     - 265,034
     - 480.0
     - 0
     - 35.3
   * - ``dt_fe_los``
     - 64
     - 176,493
     - 1,011.0
     - 0
     - 36.1
   * - ``dt_foe``
     - 4
     - 44,711
     - 630.8
     - 0
     - 35.9
   * - ``dt_foe_coarse``
     - 64
     - 212,384
     - 758.2
     - 0
     - 72.9
   * - ``dt_fsync``
     - 4
     - 70,169
     - 455.4
     - 0
     - 35.3
   * - ``dt_mimo``
     - 4
     - 763,450
     - 560.5
     - 0
     - 37.9
   * - ``dt_tr``
     - 4
     - 191,365
     - 438.3
     - 0
     - 35.3
   * - ``dt_tr_loop``
     - 64
     - 15,155
     - 347.5
     - 0
     - 56.3

The worst path of ``dt_eqa`` at ``P = 4`` is the centroid sum of
``dt_eqa_cent`` (``den_sum`` to ``num_sum``, 51 logic levels). Its worst hold
slack, 15.1 ps, is at the write data of the phasor RAM macro, which the
input ``foe_phasor`` reaches after the 50 ps minimum input delay against the
macro's 50 ps hold time. The worst new setup slacks at ``P = 64`` are those
of ``dt_ctl_mon`` (90.2 ps, from the input ``foe_nco_freq`` into the
frequency monitor, 45 logic levels) and ``dt_ctl_dgd`` (239.6 ps, the
product stage ``m12_re`` into ``num_q``, 53 logic levels). Against the
earlier script, ``dt_cdg`` at ``P = 64`` moved from 561 to 1,123.5 ps and
``dt_fe_loop`` from 451 to 480.0 ps.

The following runs of ``SYN_MODULES`` have no figure in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - outcome
   * - ``dt_eqa:4:ram`` (whole)
     - Synthesis finished with 1,186,147 cells and 13 macros, but the
       kernel stopped the timing run for lack of memory at 4.6 GB, while
       other runs shared the machine. The unit was then timed without
       ``dt_eqa_grad`` (the row above).
   * - ``dt_eqa_grad:4``
     - Synthesis finished, but the timing run was stopped after nine
       minutes for lack of time. Inside the whole run the module maps to
       671,157 cells. The gradient's per-lane products and its sums at
       ``P = 4`` therefore have no slack figure.
   * - ``dt_eqa_grad:64``
     - Not run to the end. Yosys elaborates 15,360 multipliers at that
       size, 16 times as many as at ``P = 4``, where the module maps to
       671,157 cells, so the run is expected to pass the 7 GB limit. Its
       lane-wide sums
       (eight groups of eight products, then the eight group sums) are
       therefore not timed at the product size.
   * - ``dt_eqa`` without its submodules at ``P = 64``
     - Not run in the time available. The block error energy (the sum of
       the 128 squared errors of a word in one clock, in ``dt_eqa``
       itself) is therefore timed only at ``P = 4``, with eight terms.
   * - ``dt_foe`` without ``dt_foe_coarse`` at ``P = 64``
     - Not run in the time available. The lane phase offsets of the NCO
       (the frequency word times the lane index, up to 63) are timed only
       at ``P = 4``.


With ripple carry chains, ``dt_cde`` failed by 42.8 ps (total -140.8 ps)
on four paths of about 54 logic levels. These were the flat-test products
(``best_m_q`` to ``flat_lhs_q`` and ``coarse_sum_q`` to ``flat_rhs_q``) and
the coarse sum (``r2_first`` to ``coarse_sum_q``), all carry chains of 47 to
61 bits. The prefix-tree mapping of section 9.1 closes them without an RTL
change.

``dt_ctl`` failed by 67.7 ps (total -122.5 ps) in the DGD monitor, where
the tap power (``sum_a`` to ``power_q``, 51 logic levels) added eight
squares in one clock. The sum is now split over the product and split steps
of the monitor, which leaves its result and timing unchanged. The worst path
of ``dt_ctl`` is then the input ``foe_nco_freq`` into the frequency monitor,
with 10.7 ps of slack against the 500 ps input delay. The other modules in
the table meet setup and hold.

``dt_cpr`` is timed in parts. The front end gives every instance its own
module, so the unit at ``P = 4`` synthesizes its two blind phase searches
one after the other. One search as a whole, run at ``P = 4`` with the
5 GB limit and the squares still formed by multiplier trees, stopped in
``opt_expr`` after technology mapping with an uncaught exception. The
present search as a whole (``dt_cpr_bps:4``, its row in the table) fits in
the limit with a Yosys peak of 2.7 GB and took 2,031 s. Its worst path is
the first stage, from the coarse symbol register through the products and
grid error into the error register. The unit is run with both searches
as black boxes (``dt_cpr:4:dt_cpr_bps``), because two searches would take
twice as long. The search is also split at its registers into three
modules: ``dt_cpr_bps_grid`` forms the grid errors of one lane from the
input register to the error register, ``dt_cpr_bps_phase`` forms the
squares and window sums of one test phase over all lanes into the sum
register, and ``dt_cpr_bps_min`` selects the smallest sum of one lane
without a register. The run ``dt_cpr_bps:4:dt_cpr_bps_phase,dt_cpr_bps_min``
times the input register, the grid errors and the history, and the other
two modules are timed alone. There the 500 ps input delay stands for the
error and sum registers that drive them, and the 500 ps output delay of
``dt_cpr_bps_min`` for the mode select of ``dt_cpr``, so every path of the
search lies in one of the three runs. The ``dt_cpr`` and ``dt_cpr_bps``
rows of the table were measured with ``SYN_MEM_KB=5000000
SYN_TIMEOUT=4800 syn/run.sh`` and the entries given, which is the flow of
``make synth`` with a 5 GB limit and a 4,800 s time limit in place of
2,700 s. Every window sum and minimum is formed per lane, so ``P = 4``
times every stage of the search, and ``dt_cpr_bps_phase`` was also run at
``P = 64``. ``dt_cpr_bps_min`` has the same logic at every size and gave
the same figures at ``P = 64``. The rest of the search was not run at
``P = 64``, where its grid levels and input valid reach 64 lanes in place
of four.

The first run of ``dt_cpr:4:dt_cpr_bps`` (100,324 cells) failed by
1,202.3 ps (total -9,415.3 ps, hold slack 35.3 ps) in the pilot decision of ``dt_cpr_slip``, where the pilot
products, the joint metrics and their maximum, the relation from ``R`` and
the update of ``R`` ran in one clock. That run used a local copy of
``syn/synth.tcl`` with the same black-box handling, before the option was
merged. The turn with the largest joint metric is now formed for each of
the four relations a clock ahead, in the clock that selects the pilot
lanes, and the decision clock only picks one (Design Specification, section
4.10.11). The table gives ``dt_cpr_slip`` alone after the change. Alone at
``P = 4`` and before it, with the 500 ps input delay in place of its slot
registers, it failed by 1,669.3 ps (1,963 cells, total -15,575.1 ps). Its worst
path at both sizes is the new first stage from its inputs. In ``dt_cpr``
these come from registers through the lane select, a 4-way select at
``P = 4`` and a 64-way select at ``P = 64``, in place of the 500 ps input
delay. After the change, the worst path of ``dt_cpr:4:dt_cpr_bps`` runs
from the pilot lane registers through the lane select into the joint turn
of ``dt_cpr_slip``, with 156.9 ps of slack.

The first run of the whole search ``dt_cpr_bps:4`` failed by 377.9 ps (total -181,023.3 ps,
hold slack 103.9 ps) in its first stage, from the input symbols through the
test-phase products and the grid error into the error register, and a run
of that stage alone outside ``make synth`` still failed by 357.7 ps. Most
of that stage is the carry-save tree of the products, which started from
the 500 ps input delay. The search now registers the coarse symbols and
the grid levels at its input and takes its minimum in one clock instead of
two, by two rounds of all-pair compares (Design Specification, section
4.10.11), so neither the latency nor a result changes. The first stage then
starts from a register and meets timing with 64.2 ps in the run without
``dt_cpr_bps_phase`` and ``dt_cpr_bps_min``, and that stage is the worst
path of the run. In the first run of
``dt_cpr_bps_phase:4`` the window sums missed by 5.7 ps (15,780 cells)
behind the input delay, with the squares formed by multiplier trees. They
are now read from a table of the 64 part values, which gives the figure in
the table.

The longest paths that meet timing are the metric stage of
the frame search (``mean`` to the metric register, 40 logic levels) and the
butterfly-to-twiddle stage of the ``dt_cdc`` IFFT (40 logic levels).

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
   * - Three mutant rows (M07, M13 and M24) survive their tests and are
       neither waived nor proved equivalent (section 6.4), so ``make
       mutants`` fails. CI runs the 23 rows that tests kill (section 6.5).
     - M07 needs an ADC gap just before the last word of a scan phase, which
       no test makes. The miter proofs of M13 and M24 did not finish, because
       of the multipliers of ``dt_foe`` and ``dt_fsync``.
   * - ``.ci/run`` takes more than the aim of 30 minutes (section 6.5).
     - ``make test`` alone takes about 30 minutes with six pytest jobs, most
       of it in the top-level tests at ``P = 16``, and the 23 mutant rows
       run beside it.
   * - The input register, grid errors and history of the blind phase
       search of ``dt_cpr`` are timed only at ``P = 4`` (section 9.4).
     - The search as a whole takes 34 minutes at ``P = 4``, and its parts
       that grow with the lanes were run at ``P = 64`` instead.
   * - ``dt_eqa_grad`` is not timed at either size, and ``dt_eqa`` whole
       at ``P = 4`` has no timing figure (section 9.4).
     - The gradient is expected to pass the 7 GB limit at ``P = 64``, and
       its run at ``P = 4`` did not finish in the time available. Timing
       the whole unit ran out of memory on the shared machine, so it was
       timed without the gradient.
   * - The block error energy of ``dt_eqa`` and the NCO lane offsets of
       ``dt_foe`` are timed only at ``P = 4`` (section 9.4).
     - Their runs at ``P = 64`` without the large submodules did not fit in
       the time available.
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
   * - ``make acq`` and ``make sweep`` have not been run.
     - Their ``P = 64`` testbench build takes over 40 minutes and did not fit
       beside the other work on the shared machine.
