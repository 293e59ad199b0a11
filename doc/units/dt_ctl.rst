4.12 dt_ctl
-----------

4.12.1 Design
~~~~~~~~~~~~~

dt_ctl holds the APB4 register file, the acquisition sequencer, the
datapath soft-reset handshake, the time base, the monitors and the snapshot
memory. It runs on the hard reset only. Its ``dp_rst_n`` input tells it when
the rest of the receiver is in the datapath reset, so that status reads
return reset values then. The register map and the APB behavior seen at the
ports are those of the Interface Specification, sections 2.5 and 4. This
section adds what the interface leaves to the design.

The unit is built from six parts: ``dt_ctl_regs`` (APB decode, registers,
interrupt and the values kept for datapath units), ``dt_ctl_seq``
(sequencer and loss-of-lock counts), ``dt_ctl_mon`` (SNR, channel CD and
frequency-offset monitors), ``dt_ctl_dgd`` (DGD monitor), ``dt_ctl_snap`` (snapshot capture and its
memory) and the top ``dt_ctl``, which holds the time base and the
soft-reset handshake.

4.12.2 Time base
~~~~~~~~~~~~~~~~

``ctl_symtime`` is a 42-bit counter. The hard reset clears it, and it adds
``P`` at every clock after the reset is released, wrapping at 2^42. The
datapath reset does not touch it.

4.12.3 Acquisition sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer moves through the states of the register include file in a
fixed order, and the states from TIMING to LOCKED are numbered in that
order. Each state has a timer that is zero in its first clock and counts
every clock. In FLUSH it counts only clocks with ``fe_los`` low and restarts
from zero while ``fe_los`` is high. ``Tn`` is the value of TIMEOUTn. A
condition is tested at every clock in the state, and the transition takes
effect at the next clock. The states are listed in the following table.

========== ================================================= ==================================== =====================
state      outputs asserted                                  leaves when                          next state
========== ================================================= ==================================== =====================
IDLE       none                                              RUN set, no datapath reset           FLUSH
FLUSH      ``ctl_eq_init`` in the first clock                timer reaches T0                     CD_SCAN or CD_LOAD
CD_SCAN    ``ctl_cde_start`` in the first clock              ``cde_done`` without ``cde_fail``    CD_LOAD
CD_LOAD    ``ctl_cd_load`` in the first clock                acknowledge accepted                 TIMING
TIMING     ``ctl_tr_loop_en``                                ``tr_lock``                          CMA
CMA        as TIMING, eq mode CMA                            timer reaches T4                     RDE, FRAME_SRCH, FAIL
RDE        as TIMING, eq mode RDE                            timer reaches T8                     FRAME_SRCH
FRAME_SRCH as TIMING, eq mode CMA or RDE, ``ctl_fsync_en``   ``fsync_found``, no ``fsync_lagged`` COARSE
COARSE     as FRAME_SRCH, ``ctl_foe_en``, ``ctl_cpr_en``     ``foe_coarse_done``                  PLL
PLL        as COARSE, ``ctl_foe_pll_en``                     ``foe_lock``                         CARRIER
CARRIER    as PLL                                            ``cpr_lock``                         DD
DD         as PLL, eq mode DD                                timer reaches T11                    FRAME_LOCK, FAIL
FRAME_LOCK as DD, ``ctl_quad_en``                            stamp with ``fsync_lock``            LOCKED
LOCKED     as FRAME_LOCK, ``ctl_llr_en``                     loss of lock                         FLUSH
FAIL       none                                              after one clock                      FLUSH
========== ================================================= ==================================== =====================

FLUSH goes to CD_LOAD when CTRL.CD_FIXED is set and to CD_SCAN otherwise.
CMA goes to RDE when CTRL.MOD16 is set and to FRAME_SRCH otherwise, so a
DP-QPSK attempt never enters RDE. ``ctl_cd_value`` is a register. It loads
CD_SET on the transition from FLUSH to CD_LOAD, and ``cde_cd_value`` at the
``cde_done`` that ends CD_SCAN. ``cde_done`` in the first clock of CD_SCAN
is ignored, because it can only belong to an earlier attempt.

In CD_LOAD an acknowledge is accepted when ``cdc_swap_ack`` is high after
the first clock of the state and ``cdg_busy`` is low in the clock after it.
An acknowledge followed by ``cdg_busy`` high belongs to a fill of an earlier
attempt that was replaced by this one, and it is ignored. The state ends in
the clock after the accepted ``cdc_swap_ack``, and ``ctl_cd_applied`` loads
``ctl_cd_value`` at that transition, so CD_APPLIED changes two clocks after
the first clock in which the new bank is active.

With CTRL.MOD16 set, CMA goes to RDE at its timeout only if the output
power of dt_eqa (``eqa_out_power``, section 4.7.5) is within 0.85 to 1.15
of the mean 16QAM power at the level that CMA and DD hold, which is ``R2 /
1.32`` with ``R2 = ctl_eq_cma_r2``. The test is exact and registered, so it
takes ``eqa_out_power`` and ``R2`` from the clock before the clock of the
timeout:

.. code-block:: none

   85 * R2  <=  132 * eqa_out_power  <=  115 * R2

Outside the band the attempt goes to FAIL, with CMA as the failed state.
RDE has further stable gains at 0.52 and 0.70 of the grid at high SNR and
keeps a gain below about 0.75 that it starts from, which is a power below
0.56 of the mean. With ideal equalization and Gaussian noise, CMA settles
where the power is 0.93 of the mean at Es/N0 = 10.5 dB and 0.99 at 20 dB.
The failure is preferred to a longer dwell in CMA, so that the bound on an
attempt stays as stated below.

With CTRL.MOD16 set, DD goes to FRAME_LOCK at its timeout only if the
decision-error power of each polarization (``cpr_err_power_x`` and
``cpr_err_power_y``, dt_cpr section 4.10.6) is within 141/256 of the square
of the grid level ``L = ctl_eq_dd_level``. The test is exact and registered
like the power test, so it takes both powers and ``L`` from the clock
before the clock of the timeout:

.. code-block:: none

   256 * cpr_err_power_x  <=  141 * L^2
   256 * cpr_err_power_y  <=  141 * L^2

Otherwise the attempt goes to FAIL, with DD as the failed state. The limit
is the mean decision-error power of 16QAM on its grid with Gaussian noise at
Es/N0 = 11.71 dB, 1 dB below the point at which 16QAM reaches the BER of
2e-2 of the requirements, which is 0.5537 L^2. The requirements' operating
point of 13.51 dB lies 0.8 dB above that point. The mean power of an
output with an implementation penalty of 1.8 dB there would sit on the
limit, so about half its windows would fail. In the model every window of
a clean output passes down to 12.0 dB, a penalty of 1.5 dB (see the
following table).

The figures of the bit-accurate model at ``P = 64``, with the output at 0.95
of the grid and 200 kHz linewidth, are given in the following table as the
mean of the X output and its range over about 70 windows.

================================ ======== ========== ===============
X output                         Es/N0    mean       windows
================================ ======== ========== ===============
own polarization                 13.51 dB 0.385 L^2  0.368-0.402 L^2
own polarization                 12.71 dB 0.436 L^2  0.416-0.453 L^2
own polarization                 12.00 dB 0.481 L^2  0.462-0.503 L^2
a tenth of the power from Y      13.51 dB 0.665 L^2  0.638-0.694 L^2
a fifth of the power from Y      13.51 dB 0.731 L^2  0.696-0.762 L^2
================================ ======== ========== ===============

dt_cpr locks on each of these outputs and the training check of dt_fsync at
dt_cpr's output (section 4.8.6) matches every one at lag 0, because the
blind phase search and the training sums follow the stronger polarization.
Without the test a mixed output can therefore reach LOCKED and deliver a
BER far above the requirement. The limit is computed in
``test_model_theory.py::test_dd_error_limit_constant`` and the table in
``test_model_carrier.py::test_error_power_refuses_mixed_output``, both in
``make test``. The failure starts a new attempt at once instead of holding
FRAME_LOCK to its timeout. A DP-QPSK attempt leaves DD at its timeout
without the test.

The windows of dt_cpr run free and are not restarted at DD entry. The
value tested belongs to a window whose last word left dt_cpr at most
``2048 / P + 3`` clocks before the test, and the window holds ``2048 / P``
words, so it is filtered wholly with taps that DD has adapted only when
T11 is at least ``4096 / P + 40`` clocks (the 40 clocks cover the loop of
dt_eqa and dt_cpr's output latency). The reset value of 512 clocks meets
this for ``P >= 16``. With a shorter dwell, and at ``P = 8`` and ``P = 4``
with the reset value, the test judges words of the carrier states in RDE
mode as well. The windows are not restarted by a change of
``ctl_eq_dd_level`` either, so a write of EQ_DD_CFG.DD_LEVEL that reaches
the level in the last ``2048 / P + 3`` clocks of DD judges a window of the
old grid against the new one. DD_LEVEL should be written before CTRL.RUN.

``ctl_tr_loop_en`` is CTRL.TR_LOOP in the states from TIMING to LOCKED and
0 elsewhere. ``ctl_eq_mode`` uses the encoding of the dt_eqa section (0
hold, 1 CMA, 2 RDE, 3 DD). It is 0 up to TIMING, 1 in CMA, 2 in RDE, 2 with
CTRL.MOD16 set or 1 with it clear from FRAME_SRCH to CARRIER, and 3 from DD
to LOCKED. Every enable is low in IDLE, FLUSH and FAIL.

The carrier is acquired in four steps. FRAME_SRCH waits until the training
is found and the last lag check of dt_fsync has found no polarization a
symbol off the other (``fsync_found`` high and ``fsync_lagged`` low,
dt_fsync, section 4.8.5), so that dt_foe estimates on a training that each
polarization carries on its own symbols. A polarization that CMA leaves a
symbol off is moved by the check of the training after the one that sets
``fsync_found``, and FRAME_SRCH then lasts two superframes longer. A pair
that no row move can align (an output that matches its training at no lag)
does not hold FRAME_SRCH, and with a training shorter than 64 symbols
``fsync_lagged`` stays 0 (dt_fsync, section 4.8.5). COARSE turns the
estimator, the rotator and phase recovery on and waits for the first coarse
estimate.
PLL closes the pilot loop in the clock after that estimate and waits until
dt_foe judges two successive estimates to agree (``foe_lock``), which takes
at least one more superframe. CARRIER waits for phase recovery to lock. DD
then switches the equalizer to decision-directed adaptation for a dwell of
T11 before the quadrant is fixed. The switch comes after carrier lock
rather than before it, because the decision error is taken on the
phase-corrected symbols of dt_cpr. The swap and conjugation found in
FRAME_SRCH already hold then, and frame lock changes only the quadrant, on
which the decision error does not depend. ``ctl_quad_en`` is asserted only after
``cpr_lock``, because dt_fsync picks the quadrant at the first training it
sees with the enable high.

FRAME_LOCK leaves for LOCKED in a clock in which ``fsync_ts_valid`` and
``fsync_lock`` are both high. dt_fsync stamps only the trainings that enter
it in frame lock, so the first stamp belongs to the superframe after the one
whose training set the quadrant. dt_dmap scales each superframe from the
pilots of the one before it, and the superframe that set the quadrant is
scaled from pilots that were still in the old quadrant, possibly with a
scale of zero, so LLRs are never enabled for it. The superframe of the stamp
is the first that is sent. Its scale comes from pilots that were corrected,
except for those that left dt_cpr before the correction took effect.

Before it sends the quadrant, dt_fsync checks again in FRAME_LOCK that both
polarizations carry the training where the frame puts it (dt_fsync,
section 4.8.6). This check finds a polarization a symbol off only when the
lag appeared after ``ctl_quad_en`` rose or when the search check could not
move it (``eqa_reload`` high, or both moves spent). dt_eqa then moves that filter row by one symbol, and
the check repeats at the next training. FRAME_LOCK then
takes up to one superframe until the first training with ``ctl_quad_en``,
one for each of at most two moves, one until the quadrant is sent and one
until the stamp, which is less than five superframes. A row move does not
lengthen this. It clears ``eqa_delay_valid`` of dt_eqa (section 4.7.11),
and the engine measures the moved taps on the training at which the
quadrant is sent, so the bit is high again at the training of the stamp.

A singular reinitialization in FRAME_LOCK delays a move by up to the
reload hold of dt_eqa (16,384 symbols, two superframes) plus one
superframe, because the move is decided only at the first training after
the hold, at which the engine starts again (dt_eqa, section 4.7.11). It
also withholds every stamp from 4 clocks after the firing up to that
training (dt_fsync, section 4.8.7). A firing just before the training of
the stamp therefore moves the stamp by up to the hold plus one superframe
as well. One firing cannot delay both, because no move and no stamp is
made between the firing and the start, and from the start on the moves,
the quadrant and the stamp follow one superframe apart as they do without
a firing. With ``N = FRAME_LEN / P`` clocks per superframe, the longest
FRAME_LOCK with one firing is therefore at most ``5N + 16384 / P + 17``
clocks. This is 7 superframes and 17 clocks with the product's frame and
69 superframes and 17 clocks at ``P = 4`` with the 256-symbol frame. T7
must cover it at every frame size in use (the reset value covers 16
superframes at ``P = 16`` and 64 at the product size).

A firing after the quadrant has been sent that reloads the Y row one
symbol off is not recovered in FRAME_LOCK. Its trainings are withheld, the
first check that sees the lag clears ``fsync_lock``, and no later training
is marked, because the quadrant has been sent since ``found`` rose. The
attempt then fails at T7 and starts again from FLUSH. After two moves an
attempt that still shows a polarization off lag 0 does not lock and fails
at T7, with FRAME_LOCK as the failed state. In LOCKED a training that shows
a polarization one symbol off clears ``fsync_lock``, so the loss of lock
has CAUSE FRAME. No state or transition of the sequencer changes for this,
so the bound below holds as it stands.

With the 64-symbol training dt_fsync keeps checking the lag at every
training from COARSE to DD and moves a row that a singular
reinitialization reloads a symbol off. The move waits for the first
training after dt_eqa's reload hold (section 4.7.11), so up to three
trainings after the firing carry one polarization a symbol off. dt_foe
discards the estimates of these trainings (dt_foe, section 4.9.4), so
COARSE or PLL waits a superframe longer for each, within T9 or T10. The
sequencer does not test ``fsync_lagged`` after FRAME_SRCH, so such a lag
adds no state.

**Timeouts.** A timed state that has not met its exit condition when its
timer reaches its timeout goes to FAIL. A dwell state leaves at its timeout
with no failure, except CMA with a failed power test and DD with a failed
decision-error test. The timeouts are listed in the following table.

============ ========= ========= =======================================
state        timeout   register  result at the timeout
============ ========= ========= =======================================
FLUSH        T0        0x080     settle complete, no failure
CD_SCAN      T1        0x084     FAIL
CD_LOAD      T2        0x088     FAIL
TIMING       T3        0x08C     FAIL
CMA          T4        0x090     dwell complete, FAIL if the power test fails
FRAME_SRCH   T5        0x094     FAIL
CARRIER      T6        0x098     FAIL
FRAME_LOCK   T7        0x09C     FAIL
RDE          T8        0x0E0     dwell complete, no failure
COARSE       T9        0x0E4     FAIL
PLL          T10       0x0E8     FAIL
DD           T11       0x0EC     dwell complete, FAIL if the decision-error test fails
============ ========= ========= =======================================

``cde_done`` with ``cde_fail`` set also goes to FAIL. The transition to
FAIL loads the state that failed into STATUS.FAIL_STATE. In FAIL the
sequencer sets IRQ_STATUS.ACQ_FAIL and STATUS.ACQ_FAIL and adds one to
RETRY_COUNT (saturating at 0xFFFF). STATUS.ACQ_FAIL clears when LOCKED is
reached or RUN rises. RETRY_COUNT, STATUS.FAIL_STATE and STATUS.CAUSE
clear when RUN rises.

A timeout of zero ends its state in the first clock unless the exit
condition holds in that clock. CD_SCAN ignores ``cde_done`` in its first
clock, so TIMEOUT1 = 0 fails every scan in its first clock, and a timeout
of zero in a dwell state gives a dwell of one clock.

The status flags that the sequencer keeps are CD_DONE, set when CD_LOAD
ends, and EQ_LOCK, set when CMA ends. CD_DONE reads 1 from the first clock
of TIMING and EQ_LOCK from the first clock of RDE or FRAME_SRCH, and both
read 0 from the second clock of IDLE or FLUSH.
STATUS.CAR_LOCK is ``cpr_lock``, and the other lock flags of STATUS are the
unit outputs of the same name.

**Loss of lock.** In LOCKED, a loss of lock is any of the causes listed in
the following table. The bit numbers are those of STATUS.CAUSE.

===== ======== =============================================================
bit   cause    condition in LOCKED
===== ======== =============================================================
0     LOS      ``fe_los`` high
1     TR       ``tr_lock`` low
2     CAR      ``cpr_lock`` low
3     FRAME    ``fsync_lock`` low
4     MISS     the miss count has reached LOL_CFG.MISS_LIMIT
5     SLIP     the slip count has reached LOL_CFG.SLIP_LIMIT
6     SING     ``eqa_singular`` high with LOL_CFG.SING_EN set
===== ======== =============================================================

A loss of lock drops ``ctl_llr_en`` in the same clock, sets
IRQ_STATUS.LOCK_LOST, adds one to RETRY_COUNT (saturating), loads every
cause present in that clock into STATUS.CAUSE and returns to FLUSH, from
which a new attempt scans the CD again (or loads CD_SET with CD_FIXED set).
Entering LOCKED sets IRQ_STATUS.FRAME_LOCK. In the states from CD_SCAN to
FRAME_LOCK, ``fe_los`` high returns to FLUSH with no failure, no retry and
no interrupt.

The miss count adds every increase of ``fsync_miss_count`` in LOCKED and
in the clocks of FRAME_LOCK with ``fsync_lock`` high, saturates at 255 and
is zero in every other clock. dt_fsync adds one for each training that
fails in lock, whichever of its checks fail, a polarization found off lag 0
included (dt_fsync, section 4.8.5), so MISS_LIMIT counts trainings. The
count opens in FRAME_LOCK because the training whose stamp enters LOCKED
makes its search check ``D + 4 + log2(P)`` clocks after its training word
and its stamp 17 clocks after it (dt_fsync, section 4.8.8), and a miss of that
training would otherwise never be counted. ``fsync_miss_count`` is zero
when ``fsync_lock`` first rises in an attempt, so the two counts agree and
a MISS_LIMIT of 255 can be reached. The slip count is zero in the first
clock of LOCKED and counts from its second clock. It adds every increase
of ``cpr_slip_count`` and saturates at 255. Its window is
``2^SLIP_WIN`` clocks, the first starting in the second clock of LOCKED,
and the increase seen in the last clock of a window is the first count of
the next one. A count is registered, so its cause is raised in the clock
after the increase that brings it to the limit. A limit of zero turns the
cause off, and a decrease of either unit count (the unit was reset) adds
nothing.

Three events override the tables from any state. They are listed in order
of priority.

1. CTRL.RUN low, CTRL.DP_RESET set or ``dp_rst_n`` low moves to IDLE.
2. A mode change (a write that changes CTRL.MOD16 or CTRL.CD_FIXED while
   RUN stays set) moves to FLUSH without LOCK_LOST. It acts in the clock
   after the write, in which CTRL first holds the new value.
3. The state's own transition.

In the states from CD_SCAN to FRAME_LOCK, ``fe_los`` high returns to FLUSH
before the state's own transition or its timeout, so a loss of signal in
the clock in which a timer reaches its timeout ends no attempt in FAIL.

``ctl_llr_en`` is high only in LOCKED and only in a clock without a loss of
lock, a mode change or either override, so it falls in the same clock as
the cause.

**Return at a different CD.** A protection switch shows as a loss of signal
in LOCKED, possibly in the middle of a superframe. ``ctl_llr_en`` falls in
the clock in which ``fe_los`` rises, and dt_dmap closes the open superframe
with its abort beat in the next clock (Interface Specification, section
2.4). The sequencer waits in FLUSH until the signal has been present for T0
clocks, then scans again and loads the bank of the new CD. CD_APPLIED and
CD_CHANNEL change when the new bank is active, and the attempt then runs as
the first one did. The first superframe sent after the new lock carries its
own timestamp and LLRs scaled as in the dt_dmap section, and from it on the
ADC-to-marker latency is the constant of the dt_dmap section for the new CD
and tap centroid.

**Bound.** Every state from CD_SCAN to FRAME_LOCK lasts at most ``Tn + 1``
clocks, and the order only moves forward. An attempt therefore leaves the
states from CD_SCAN to FRAME_LOCK (for LOCKED, FAIL, FLUSH or IDLE) within
``(T1 + 1) + (T2 + 1) + ... + (T11 + 1)`` clocks, provided the TIMEOUT
registers do not change during the attempt. The sum includes T8, although a
DP-QPSK attempt skips RDE. The timer compares with "greater than or equal",
so a state also ends in time after a timeout is lowered. The proof
``formal/dt_ctl_seq_bound.sby`` proves this bound by k-induction (depth 8)
on the sequencer alone with 2-bit timeouts held constant and every input
free, ``fsync_lagged`` included. Two further assertions make the induction short: a timed state lasts
at most its timeout plus one clock, and an attempt has spent no more clocks
than the states before its current one allow. It also proves that an attempt ends only in LOCKED, in FAIL, in FLUSH
after ``fe_los`` or a mode change, or in IDLE after an override, and that
COARSE is entered only from FRAME_SRCH with ``fsync_found`` high and
``fsync_lagged`` low in the clock before, and that FRAME_LOCK is entered
only from DD and, with CTRL.MOD16 set, only when the decision-error powers
were within the limit in the clock before the timeout. The bound
checker asserts the same bound in simulation while the TIMEOUT registers
are unchanged.

4.12.4 Datapath soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

When software sets CTRL.DP_RESET, the sequencer goes to IDLE in the next
clock, which drops ``ctl_llr_en``. The handshake then waits at least four
clocks, so that dt_dmap has seen the gate low, and then until
``dmap_sf_open`` is low, for at most 16 clocks in all. It then asserts
``ctl_dp_reset``, which stays high until software clears CTRL.DP_RESET. A
clear during the wait cancels the reset. The 16-clock limit keeps the reset
from hanging when dt_dmap is stuck with a superframe open.

While ``dp_rst_n`` is low, STATUS.DP_RESET reads 1, and every value that
dt_ctl keeps for a datapath unit (CDE_RESULT, CD_APPLIED and
``ctl_cd_applied``, TS_LO, TS_HI, DROP_COUNT, CPR_SLIPS, SNR, CD_CHANNEL,
FREQ_OFFSET, DGD) is held at zero from the clock after ``dp_rst_n`` falls.
The loss-of-lock counts are zero, because the sequencer is in IDLE.
RETRY_COUNT, STATUS.FAIL_STATE, STATUS.CAUSE, the snapshot and the
configuration registers keep their values.

The snapshot takes no word and loads no entry register in a clock with
``ctl_dp_reset`` high. The datapath registers clear through their
asynchronous reset in the clock in which ``ctl_dp_reset`` rises, a path
that is not timed, so a capture register that sampled them then could store
a partly cleared word in the memory that the soft reset keeps.

4.12.5 Registers and monitors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following choices complete the register map.

- TIMEOUT0 to TIMEOUT11 implement bits [23:0].
- The monitors SNR, CD_CHANNEL and FREQ_OFFSET are computed in
  ``dt_ctl_mon`` as the Interface Specification, section 4.9, gives them,
  from ``dmap_amp_x/y``, ``dmap_noise_var_x/y``, ``ctl_cd_applied``,
  ``fsync_conj`` and ``foe_nco_freq``. DGD is computed in ``dt_ctl_dgd``
  from ``eqa_taps`` by dt_eqa's delay and DGD engine (section 4.7.11),
  built with its DGD stage and started at clock 0 of every block of 128
  clocks. The register loads the engine's result at its done pulse, 82
  clocks after the start, and shows it from clock 83. While ``dp_rst_n``
  is low the engine is held idle (a run in progress is aborted) and the
  block count is held at 0, so the first start after the release is
  taken.
- CDE_RESULT loads ``cde_cd_value``, ``cde_fail`` and VALID = 1 at every
  ``cde_done``.
- TS_LO loads ``fsync_ts[31:0]`` at every ``fsync_ts_valid``. A read of
  TS_LO loads TS_HI with bits [47:32] of the timestamp it returns, and
  TS_HI is 0 before the first such read.
- DROP_COUNT is counted in dt_ctl from ``dmap_drop_evt``. A write clears it
  and pulses ``ctl_drop_clear`` for one clock. A drop event in the clock of
  the write leaves the count at 1.
- CPR_SLIPS adds the increase of ``cpr_slip_count`` at every clock,
  saturating at 0xFFFF. A decrease (the unit was reset) adds nothing. A
  write clears it, and an increase in the clock of the write is counted
  after the clear.
- EQ_CFG.INIT is an ordinary RW bit. A write that changes it from 0 to 1
  pulses ``ctl_eq_init`` in the next clock, so a second reload needs a
  write of 0 first.
- RC and W1C side effects need no byte strobe. A W1C bit is cleared only
  if its byte strobe is set.
- ``ctl_eq_dd_level`` is registered from EQ_DD_CFG.DD_LEVEL, or from
  ``DT_CTL_LEVEL_QPSK`` (91) or ``DT_CTL_LEVEL_16QAM`` (35) by CTRL.MOD16
  when that field is 0, so it follows either field one clock later. Reset
  sets it to 91.
- The other outputs follow their fields directly, as listed in the
  following table.

================== ============================================
output             source
================== ============================================
ctl_mod16          CTRL.MOD16
ctl_fe_skew        FE_SKEW01 and FE_SKEW23, lane l at [9l +: 9]
ctl_fe_loop_en     FE_CFG[30:28]
ctl_fe_loop_shift  FE_CFG[27:16]
ctl_fe_gain_target FE_CFG[9:0]
ctl_fe_los_thresh  FE_LOS[15:0]
ctl_cde_blocks     CDE_CFG[3:0]
ctl_cde_flat_ratio CDE_CFG[15:8]
ctl_synth_base     SYNTH_BASE[23:0]
ctl_tr_kp          TR_CFG[3:0]
ctl_tr_ki          TR_CFG[7:4]
ctl_tr_synth_lat   TR_CFG[13:8]
ctl_tr_rail        TR_RAIL[22:0]
ctl_eq_mu          EQ_CFG[3:0]
ctl_eq_avg         EQ_CFG[6:4]
ctl_eq_cma_r2      EQ_CMA_R2[15:0]
ctl_eq_rde_mu      EQ_DD_CFG[3:0]
ctl_eq_rde_avg     EQ_DD_CFG[6:4]
ctl_eq_dd_mu       EQ_DD_CFG[11:8]
ctl_eq_dd_avg      EQ_DD_CFG[14:12]
ctl_eq_dd_limit    EQ_DD_CFG[31:24]
ctl_foe_kp         FOE_CFG[3:0]
ctl_foe_ki         FOE_CFG[7:4]
================== ============================================

4.12.6 APB timing
~~~~~~~~~~~~~~~~~

A transfer completes in the clock with ``psel``, ``penable`` and ``pready``
high, and a write takes effect at the end of that clock. ``pready`` is low
while the hard reset is applied and high in the first clock after it. A
read of the snapshot window holds ``pready`` low in its first access clock,
in which the memory is read, and completes in the second. A read error in
the snapshot window also takes the wait state. A write to the snapshot
window completes at once with ``pslverr``.

4.12.7 Snapshot
~~~~~~~~~~~~~~~

A write to SNAP_CTRL with bit 0 set and its byte strobe set starts a capture
with the TAP, LANE and DECIM values of the same write, clears DONE and sets
BUSY from the next clock. Any write to SNAP_CTRL during a capture is
ignored. The element taken is ``LANE mod 2P`` for the fe, cdc and tr
streams and ``LANE mod P`` for the mimo and cpr streams. A START with a TAP value
above 4 is ignored.

Valid words presented on the tap stream in clocks with BUSY high and
``ctl_dp_reset`` low (section 4.12.4) are numbered from 0. Word ``m`` is stored when
``m mod 2^DECIM = 0``, and the ``n``-th stored word goes to entry
``n mod 1024``. A word presented at clock
``t`` is written to the memory at the end of clock ``t + 1``. With TRIG = 0,
after entry 1,023 is written, BUSY clears and DONE and IRQ_STATUS.SNAP_DONE
are set in the same clock. With TRIG = 1, TRIGGERED is set in the clock
after the first ``seq_evt_lost`` (the clock that sets IRQ_STATUS.LOCK_LOST)
with BUSY high, entries stored from then on are counted, and the capture
ends in the clock that writes the 512th of them, loading FIRST with the
entry index after it. Words still in the pipeline then are dropped.

4.12.8 Reset
~~~~~~~~~~~~

The hard reset sets every register to its interface reset value, the
sequencer to IDLE, the soft-reset handshake to idle and the time base to
zero. It also clears BUSY, DONE, TRIGGERED, FIRST and the snapshot entry
counter, the loss-of-lock counts and the monitor schedules. The snapshot
memory itself is not reset.
