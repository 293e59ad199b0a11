4.7 dt_eqa
----------

4.7.1 Design
~~~~~~~~~~~~

dt_eqa adapts the 60 complex taps of dt_mimo. It computes an error per output
symbol, multiplies it by the conjugate of the input samples that produced the
symbol, sums the products over the block of ``P`` symbols, averages over 1 to
8 blocks and then updates the taps once. The taps are held inside at 22 bits
and leave on ``eqa_taps`` rounded to the 12-bit format of section 4.6.2. The
unit also reports the tap-energy centroid and the mean error power, detects
singularity and reinitializes the Y filters, and recenters the taps together
with dt_tr's sampling phase.

The error is chosen by ``ctl_eq_mode``, which the sequencer sets (section
4.12). CMA opens the eye from any start, RDE follows it for 16QAM, and DD
takes over once dt_foe has removed the coarse offset and dt_cpr is enabled,
because the decision error exists only for words with ``cpr_eq_valid``. In
DD mode the taps keep adapting for as long as the mode stays 3, in lock as
well. The modes are listed in the following table.

==== ====== ============================================ ==============================
mode name   error                                        step and average
==== ====== ============================================ ==============================
0    hold   none, the taps hold                          none
1    CMA    constant modulus, section 4.7.2              ``ctl_eq_mu``, ``ctl_eq_avg``
2    RDE    radius directed, section 4.7.2               ``ctl_eq_rde_mu``, ``ctl_eq_rde_avg``
3    DD     dt_cpr's decision error, section 4.7.3       ``ctl_eq_dd_mu``, ``ctl_eq_dd_avg``
==== ====== ============================================ ==============================

The ports are listed in the following table.

================ ===== ================= ======================================
port             dir   width             function
================ ===== ================= ======================================
clk              in    1                 clock
rst_n            in    1                 asynchronous reset, active low
tr_valid         in    1                 dt_tr output word valid
tr_x, tr_y       in    DT_SMP_BUS_W      dt_tr output samples
mimo_valid       in    1                 dt_mimo output word valid
mimo_x, mimo_y   in    DT_SYM_BUS_W      dt_mimo output symbols
fsync_valid      in    1                 dt_fsync output word valid
fsync_tag        in    DT_TAG_W          frame tag, marks the training word (section 4.7.11)
fsync_swap       in    1                 X and Y exchanged in dt_fsync's output word
fsync_conj       in    1                 dt_fsync's output word conjugated
fsync_move       in    1                 row move request, one clock, section 4.7.9
fsync_move_row   in    1                 row to move, 0 X, 1 Y
fsync_move_dir   in    1                 1 taps down two positions, 0 up
foe_phasor       in    DT_PHASOR_BUS_W   NCO phasor per lane of dt_foe's output word
cpr_eq_valid     in    1                 ``cpr_test_phase`` and ``cpr_dec_err`` valid
cpr_test_phase   in    DT_TPI_BUS_W      phase of each decision, section 4.7.3
cpr_dec_err      in    DT_DERR_BUS_W     decision error per symbol, section 4.7.3
tr_shift_ack     in    1                 dt_tr's first word with the new phase
ctl_eq_mode      in    2                 0 hold, 1 CMA, 2 RDE, 3 DD
ctl_eq_mu        in    4                 step exponent, CMA
ctl_eq_avg       in    3                 blocks per average minus one, CMA
ctl_eq_rde_mu    in    4                 step exponent, RDE
ctl_eq_rde_avg   in    3                 blocks per average minus one, RDE
ctl_eq_dd_mu     in    4                 step exponent, DD
ctl_eq_dd_avg    in    3                 blocks per average minus one, DD
ctl_eq_dd_limit  in    8                 limit of each part of the decision error
ctl_eq_cma_r2    in    16                CMA radius squared, symbol LSB squared
ctl_eq_init      in    1                 pulse, reload the center spike
eqa_taps         out   DT_TAPS_BUS_W     taps to dt_mimo
eqa_shift_req    out   1                 recentering request, one clock
eqa_shift_dir    out   1                 request direction, section 4.7.9
eqa_centroid     out   DT_CENT_W         tap-energy centroid, 1/1024 symbol
eqa_delay        out   DT_CENT_W         equalizer delay, 1/1024 symbol, section 4.7.11
eqa_curv         out   16                filtered curvature of det W, 1/65536 turn, section 4.7.11
eqa_curv_valid   out   1                 ``eqa_curv`` holds a result on the taps in use
eqa_delay_valid  out   1                 ``eqa_delay`` is a result on the taps in use, section 4.7.11
eqa_reload       out   1                 taps reloaded, engine not started since, section 4.7.11
eqa_singular     out   1                 pulse, Y filters reinitialized
eqa_err_power    out   16                mean error power, symbol LSB squared
eqa_out_power    out   16                mean output power, symbol LSB squared
================ ===== ================= ======================================

The ``ctl_eq_*`` step, average and limit inputs come from the registers
EQ_CFG and EQ_DD_CFG (Dittany-DSP Receiver Interface, section 4).

4.7.2 CMA and RDE error
~~~~~~~~~~~~~~~~~~~~~~~

For every symbol ``y`` of ``mimo_x`` and ``mimo_y`` (integer parts ``yI``,
``yQ`` in the symbol LSB) the blind error is

.. code-block:: none

   p = yI^2 + yQ^2                          u20
   d = T - p                                s21
   f = y * d  (both parts)                  s30
   e = sat10((f + 2^13) >>> 14)             s10 per part

In every mode other than RDE the target ``T`` is ``R2 = ctl_eq_cma_r2``
(u16). ``R2`` is in units of the symbol LSB squared, so a constellation
whose ``E|y|^4 / E|y|^2`` is 16,384 (radius 128 LSB) needs ``ctl_eq_cma_r2 =
16384``. The shift by 14 scales the error so that it is in the symbol LSB
when ``|y|^2`` is near ``2^14``. ``ctl_eq_cma_r2`` and ``ctl_eq_mode`` are
sampled in the clock that forms ``d`` (C2 of section 4.7.6). The blind error
is computed for every valid word, whatever the mode, and is used by the
blocks that adapt in mode 1 or 2.

In RDE mode (``ctl_eq_mode = 2`` in C2) the target is chosen by the
region of the 16QAM power in which ``p`` falls. RDE follows CMA for 16QAM,
once CMA has opened the eye enough for the region decision to be mostly
right. The thresholds lie at 0.6 and 1.4 times the mean symbol power, which
is ``R2 / 1.32`` for 16QAM, halfway between the noiseless rings at 0.2, 1.0
and 1.8 times that power.

The targets are not the noiseless rings. Noise adds its power to ``p`` in
every region, so an error toward the rings holds the gain near 0.88 of the
grid at Es/N0 = 12.7 dB and has almost no restoring force from 0.75 to 0.88,
and any further loss of SNR lets the output amplitude fall out of dt_cpr's
lock range. Each target is therefore ``E[p^2] / E[p]`` of the noisy 16QAM
power over its region, taken at the MMSE gain ``SNR / (1 + SNR) = 0.949``
for Es/N0 = 12.7 dB. This makes the mean of ``p * d``, which drives the
gain, zero at that gain. The constants are given in the following table as
``K = round(65536 * r)`` for the fraction ``r`` of ``R2``. The unit
testbench script ``rde_targets.py`` computes them.

============ ======= ======= =====================================
quantity     r       K       use
============ ======= ======= =====================================
target 1     0.27791 18213   ``T`` when ``p < thr12``
target 2     0.78162 51224   ``T`` when ``thr12 <= p < thr23``
target 3     1.39807 91624   ``T`` when ``p >= thr23``
thr12        15/33   29789   threshold between regions 1 and 2
thr23        35/33   69508   threshold between regions 2 and 3
============ ======= ======= =====================================

Each value is ``(ctl_eq_cma_r2 * K) >> 16`` (u17), registered from
``ctl_eq_cma_r2`` one clock before the clock that forms ``d``.

The RDE step ``ctl_eq_rde_mu`` is in use from the first clock of RDE to the
last clock of CARRIER (section 4.12.3), about 3,600 clocks at ``P = 64``
with the reset timeouts. Over that time the taps must follow the SOP
rotation of the requirements (500 krad/s) with no help from the carrier
loops. RDE turns a rotated row back more slowly than CMA at the same step,
because near the target SNR many of its region decisions are wrong. On the
static channel at Es/N0 = 12.7 dB the crosstalk of rows turned by 0.3 rad
falls to 1/e in about 20,000 symbols at a step of 7, 11,500 at 6, 6,400 at
5 and 2,800 at 4, against 5,600 for CMA at 7 (``python3 -m dtmodel.eqfloat
--study rde``, ``P = 64``, two seeds). At a step of 7 the rows fall behind
the rotation, each output takes up the other polarization and the output
amplitude falls to 0.77 of the grid, below the range in which dt_cpr locks.

The loop delay bounds the step from the other side. At high SNR the region
decisions are right and RDE pulls the gain back several times harder, so at
``P = 64`` a step of 5 or less rings against the loop delay of 1,472
symbols. The amplitude then swings between 0.68 and 1.13 of the grid, and
its low end comes near the stable gain at 0.70 that the power test of
section 4.12.3 keeps RDE from starting at. The reset value of
``ctl_eq_rde_mu`` is therefore 6 at every ``P``. ``ctl_eq_rde_avg`` stays
0, because an average of ``N`` blocks keeps the adaptation per symbol and
only adds delay.

The settings were measured with the floating-point model of section 4.7.5
at ``P = 64`` (``make rde-track``). It runs CMA at a step of 7 for 4,096
blocks, RDE for 4,096 blocks and DD with the out-of-band leak for 524,288
symbols, on 15 ps of DGD and the 500 krad/s rotation, on six seeds. RDE is
a dwell state that always runs to T8 (2,048 clocks at reset), and FRAME_SRCH
to CARRIER follow in RDE mode, so with the dwells of the product runs
CARRIER falls between about blocks 2,650 and 3,600 of the model's RDE
stretch. The amplitude is the RMS output over windows of 2,048 symbols in
the second half of that stretch, as a fraction of the grid. A setting is
taken to lock when every window lies within dt_cpr's lock range of 0.88 to
1.05 of the grid (section 4.7.12). The model takes the carrier phase from
the sent symbols, so its penalties assume lock and are given only for
settings that meet the rule. The penalty against the linear MMSE receiver
is taken at Es/N0 = 13.51 dB, the requirement's operating point 0.8 dB
above that receiver at BER 2e-2, over 131,072 symbols from DD entry and
from 65,536 symbols after entry, which is where LOCKED begins at
``P = 64``. The results are given in the following table, with the lowest
and highest amplitude over the seeds at 12.71 dB, at 13.51 dB and at 16,
20, 22 and 25 dB (four seeds each, with and without the rotation).

======= ======= ========== ========== =========== ============ ============
RDE mu, DD mu,  amplitude, amplitude, amplitude,  penalty from penalty from
avg     avg     12.71 dB   13.51 dB   16 to 25 dB DD entry     lock
======= ======= ========== ========== =========== ============ ============
7, 0    6, 0    0.77-0.92  0.77-0.93  0.77-1.03   no lock      no lock
6, 0    6, 0    0.90-0.97  0.93-0.99  0.92-1.09   0.53-0.58 dB 0.32-0.35 dB
5, 0    6, 0    0.91-1.01  0.91-1.02  0.68-1.13   0.36-0.40 dB 0.31-0.35 dB
4, 0    6, 0    0.66-1.06  0.62-1.07  0.26-1.19   no lock      no lock
6, 1    6, 0    0.90-0.97  0.93-0.99  not run     0.53-0.57 dB 0.32-0.35 dB
6, 0    5, 0    0.90-0.97  0.93-0.99  not run     0.40-0.42 dB 0.25-0.29 dB
6, 0    7, 0    0.90-0.97  0.93-0.99  not run     1.15-1.22 dB 0.82-0.84 dB
6, 0    6, 1    0.90-0.97  0.93-0.99  not run     0.56-0.60 dB 0.33-0.37 dB
======= ======= ========== ========== =========== ============ ============

A step of 6 meets the lock rule at 12.71 and 13.51 dB and from 16 to 20 dB
(0.97 to 1.04), and at 22 and 25 dB its amplitude rises to 1.06 to 1.09 of
the grid in the highest window, above the range in which dt_cpr was
measured to lock at 12.7 dB. A step of 7 follows the rotation from 22 dB
up, falls behind at 20 dB (the gain on each output's own polarization drops
to 0.80 to 0.87), and at 16 dB the outputs lose their polarization as they
do at 13.51 dB. At 12.71 dB a step of 6 gives 0.69 to 0.76 dB from DD entry
and 0.39 to 0.42 dB from lock, and a step of 5 gives 0.45 to 0.47 and 0.38
to 0.41 dB. On the static channel the steps of 7, 6 and 5 give the same
penalty (0.19 to 0.22 dB from lock). On the rotating channel at 13.51 dB a
DD step of 5 takes a further 0.13 to 0.16 dB off the penalty from DD entry
and 0.04 to 0.07 dB off the penalty from lock. It is not used, because DD
serves DP-QPSK with the same step and its time constant is shorter than
twice the loop delay at ``P = 64`` (section 4.7.5).

4.7.3 Decision-directed error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In DD mode the error of a symbol is the decision error that dt_cpr forms
after its own phase estimate, carried back to the frame of dt_mimo's output.
Between dt_mimo and dt_cpr the word was exchanged and conjugated by dt_fsync
and turned by dt_foe's NCO, and dt_cpr turned each symbol by its test phase
before the decision. dt_eqa undoes these steps in reverse order, each with
the value that was applied to the same word. Each error therefore meets the
filter row and the input samples that produced its symbol, and a change of
the flags, the NCO phase or the test phase takes effect on the error exactly
at the word where it took effect on the data.

The values that belong to a word presented on ``tr_x`` at clock ``t`` are
on the ports at the clocks given in the following table, for ``P >= 16``
(section 4.7.6 gives the smaller sizes).

============ ========= ===========================================================
clock        port      content for lane ``i`` of polarization ``pol``
============ ========= ===========================================================
t+5          fsync     ``fsync_swap`` (``sw``) and ``fsync_conj`` (``cj``) applied to the word
t+7          foe       element ``i`` of ``foe_phasor``, ``{nQ, nI}``, the same for both polarizations
t+14         cpr       ``cpr_eq_valid``, element ``pol*P + i`` of ``cpr_test_phase`` and ``cpr_dec_err``
============ ========= ===========================================================

dt_cpr (section 4.10) sends, for lane ``i`` of its polarization ``pol``:

- ``tp``, element ``pol*P + i`` of ``cpr_test_phase``, 5 bits two's
  complement in [-16, 15]. The symbol ``y'`` that was decided is the symbol
  on ``foe_x`` turned by ``-tp/128`` of a turn with the phasor ``(c_tp,
  s_tp)`` of the 32-entry table of section 4.10.5, ``c_tp = round(511 *
  cos(2 pi tp / 128))`` and ``s_tp = round(511 * sin(2 pi tp / 128))``.
  ``tp`` is the winning test phase of the blind phase search (16QAM) or the
  Viterbi-Viterbi estimate (QPSK), modulo a quarter turn and before dt_cpr's
  unwrap and slip stages. Both constellations are symmetric under a quarter
  turn, so the decision error does not depend on the quadrant, except for a
  part of ``y'`` that is exactly 0, which dt_cpr decides as positive. That
  case has a probability of about 10^-4 per symbol at the target SNR and is
  left as it is.
- ``eps = {epsQ, epsI}``, element ``pol*P + i`` of ``cpr_dec_err``, each part
  10 bits two's complement in the symbol LSB, ``eps = y' - dec(y')``. The
  decision grid is fixed by the level ``L = ctl_eq_dd_level`` (section
  4.10.6), so that the equalizer gain is held to the grid. The grid and the
  CMA radius must agree, with ``ctl_eq_cma_r2 = 2 * L^2`` for QPSK and
  ``13.2 * L^2`` for 16QAM, rounded, so that CMA and RDE leave the output at
  the level that DD holds. ``L = 91`` pairs with 16,562 for QPSK and ``L =
  35`` with 16,170 for 16QAM.

For row ``r`` (0 X, 1 Y) and lane ``i``, the error on the filter side is
computed from the source polarization ``src = r xor sw``, the sign ``sg =
-1`` if ``cj`` is 1 and ``+1`` otherwise, and the limit ``U =
ctl_eq_dd_limit`` (u8):

.. code-block:: none

   (epsI, epsQ) = element src*P + i of cpr_dec_err           s10
   tp           = element src*P + i of cpr_test_phase        s5
   lim(v)       = min(U, max(-U, v))
   aI = -lim(epsI)                                           s9
   aQ = -sg * lim(epsQ)                                      s9
   (c, s) = (c_tp, s_tp)                                     s10
   bI = sat10((aI * c - sg * aQ * s + 256) >>> 9)
   bQ = sat10((aQ * c + sg * aI * s + 256) >>> 9)
   (nI, nQ) = element i of foe_phasor                        s10
   eI = sat10((bI * nI + sg * bQ * nQ + 256) >>> 9)
   eQ = sat10((bQ * nI - sg * bI * nQ + 256) >>> 9)

With ``cj = 0`` this is ``e = -lim(eps) * (c + js) * conj(n)``. The first
factor makes the error point from the symbol to the decision, the second
undoes dt_cpr's turn by ``-tp/128`` and the third undoes the NCO, which
multiplied the word by ``n``. With ``cj = 1`` it is the conjugate of the
same product, formed by conjugating every factor, which undoes dt_fsync's
conjugation. The exchange is undone by ``src``. ``U`` is at most 255, so
``a`` is exact in 9 bits and the negations never saturate. Every product and
sum is exact, and each rounding is half up. Each part of ``b`` and ``e``
stays below 370 in magnitude, so the saturations are never reached. The two
turns have a gain of ``(511/512)^2``.

``ctl_eq_dd_limit`` is sampled in S1 with the mode. A limit keeps a wrong
decision from pulling the taps hard during the first superframes of DD. The
reset value 255 leaves every error of a locked receiver unchanged.

4.7.4 Gradient
~~~~~~~~~~~~~~

The error ``e`` of a block is the blind error of section 4.7.2 when the
block adapts in mode 1 or 2, and the decision-directed error of section
4.7.3 when it adapts in mode 3. The input samples of a word are those that
dt_tr delivered with it, delayed in a 1R1W RAM (``dt_ram_1r1w``) of 32 words
of ``2 * 2P * 20`` bits. A history register after the RAM read port holds the
last 13 samples of each polarization, which provide the samples with
negative index as in dt_mimo. It is cleared by reset and advances with each
valid word read. It is not edited at a recentering move (section 4.6.5),
because the blocks filtered across a move do not adapt (section 4.7.9).

For tap ``m`` of each filter the block gradient is

.. code-block:: none

   G_xx[m] = sum_{n=0}^{P-1} e_X[n] * conj(x[2n+1-m])
   G_xy[m] = sum_{n=0}^{P-1} e_X[n] * conj(y[2n+1-m])
   G_yx[m] = sum_{n=0}^{P-1} e_Y[n] * conj(x[2n+1-m])
   G_yy[m] = sum_{n=0}^{P-1} e_Y[n] * conj(y[2n+1-m])

with ``e * conj(s) = (eI*sI + eQ*sQ) + j (eQ*sI - eI*sQ)``. Each part of a
product is exact in 21 bits, and ``G`` is exact in ``21 + log2(P)`` bits
(27 at ``P = 64``). The ``P`` products of a tap are summed in a carry-save
tree over two clocks with one carry-propagate add per clock.

4.7.5 Averaging, update and error power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block adapts if it is valid, its S1 clock is not in the window after an
initialization, a singular reinitialization, a recentering move or a row
move (sections 4.7.8 to 4.7.10), and the mode ``M`` sampled in its S1 clock is 1 or 2, or
is 3 with ``cpr_eq_valid`` high in that clock. The block carries ``M`` to
the average stage. Words with ``mimo_valid`` low are not blocks and change
nothing. A valid block that does not adapt discards any partial average, so
the next adapting block starts a new one.

An average spans ``N`` blocks of one mode. An adapting block opens a new
average when no average is open or when its mode differs from the mode of
the open one, and the partial average is then discarded without an update.
The opening block samples ``N`` and ``mu`` from the inputs of its mode (the
table of section 4.7.1), as ``N = avg + 1``, in the clock it reaches the
average stage, and they hold for the rest of that average. The block
gradients are summed without division. The sum ``S`` starts from the
rounding constant ``2^(mu-1)`` (0 when ``mu = 0``), so that the final shift
rounds half up, and holds ``24 + log2(P)`` bits (30 at ``P = 64``).

.. code-block:: none

   S           = 2^(mu-1) + sum of the N block gradients
   h_int      <- sat22(h_int + (S >>> mu))                              M = 1 or 2
   h_int      <- sat22(h_int + (S >>> mu) - L)                          M = 3

The internal tap ``h_int`` is s22.20 per part, so 1.0 is ``2^20``. With the
symbols and samples near 128 LSB (unit power), the step on the normalized
gradient summed over a block is ``2^-(mu + 6)`` per block sum. The step is
not divided by ``N``, so the effective step on the mean gradient is ``N``
times larger, and ``mu`` should be raised by about ``log2(N)`` when ``N``
grows. Every filter, tap and part updates at the same clock.

In DD mode each update also takes off ``L``, a small part of the taps'
response beyond the signal band. With the roll-off of 0.2 the signal fills
``|f| < 0.6`` of the symbol rate, and the T/2 filter passes ``|f| < 1.0``. In
the band beyond 0.6 the input holds noise alone, so the decision error
restores the taps there far more slowly than in the band, and the response
that CMA and RDE leave there (the center spike's flat response at the
start) costs SNR long after DD entry. The leak pulls only that part toward
zero, which is also where the MMSE filter has it, so it costs almost no
in-band gain. For every filter ``f`` and part (I and Q separately)

.. code-block:: none

   L_f[m] = (sum_{k=-4..4} K[k] * h_f[m+k] + 2^(B-1)) >>> B          s22
   K      = 1, -8, 28, -56, 70, -56, 28, -8, 1      for k = -4 .. 4
   B      = DT_EQA_OOB_SHIFT + 8
   DT_EQA_OOB_SHIFT = DT_EQA_OOB_RATE - log2(P),  DT_EQA_OOB_RATE = 14

where ``h_f[m+k]`` is 0 outside taps 0 to 14. ``K / 256`` is the high-pass
``((1 - cos w) / 2)^4`` at the T/2 spacing, whose gain is 0 at DC, 0.06 at
half the symbol rate, 0.18 at the band edge (0.6) and 1 at the symbol rate.
The leak is therefore ``2^-14`` per symbol at the top of the band at every
``P`` (``DT_EQA_OOB_SHIFT`` is 12 at ``P = 4``, 10 at ``P = 16`` and 8 at
``P = 64``). The sum is exact in 31 bits and rounds half up, and ``L`` fits
in 22 bits.

``L`` is formed off the loop path from the internal taps held in the clock
before the update clock. It is registered every clock from ``h_int``, and
the update in S8 subtracts the registered value, so the S8 stage keeps its
single three-input add. When updates fall in consecutive clocks, as in DD
with one block per average, the leak of an update is taken from the taps
before the previous update. A leak this slow does not notice the one update.

The rate was chosen with the floating-point equalizer model (``python3 -m
dtmodel.eqfloat`` with ``dv`` and ``dv/model`` on the Python path), which
runs a 2x2 T/2 equalizer with
block updates and a 22-block loop delay through CMA (4,096 blocks at ``mu``
7), RDE (2,560 blocks at ``mu`` 7, 16QAM) and DD (``mu`` 6) on the emulator's
pulse and PMD model, with the carrier phase taken from the sent symbols and
the DD decisions on the fixed grid. The candidates are given in the
following table for DP-16QAM at ``P = 64``, 15 ps DGD and the Es/N0 at
which the linear MMSE receiver reaches BER 2e-2 (12.71 dB), with the
penalty against that receiver in the first 131,072 symbols after DD entry
and in steady state (symbols 786,432 to 1,048,576, more than ten
out-of-band time constants of every candidate but the step gear, for which
it is 9.6).

=================================== ========= =========== ======== ==========
candidate                           penalty,  penalty,    signal   out-of-band
                                    first     steady      gain     time
                                    131,072   state       of L     constant
=================================== ========= =========== ======== ==========
no leak                             0.18 dB   0.20 dB     0.940    32,768
leak of every tap, 2^-16            0.51 dB   0.53 dB     0.900    24,576
step gear, mu 5 for 65,536 symbols  0.21 dB   0.19 dB     0.940    81,920
out-of-band leak, 2^-13             0.21 dB   0.24 dB     0.937    8,192
out-of-band leak, 2^-14 (chosen)    0.19 dB   0.21 dB     0.938    16,384
=================================== ========= =========== ======== ==========

The same candidates at ``P = 16``, where the register dwells of CMA and RDE
hold four times fewer symbols and leave 25 times the out-of-band power at
DD entry, are given in the following table.

=================================== ========= =========== ======== ==========
candidate                           penalty,  penalty,    signal   out-of-band
                                    first     steady      gain     time
                                    131,072   state       of L     constant
=================================== ========= =========== ======== ==========
no leak                             0.53 dB   0.07 dB     0.941    49,152
leak of every tap, 2^-16            0.64 dB   0.40 dB     0.901    24,576
step gear, mu 4 for 32,768 symbols  0.23 dB   0.07 dB     0.941    65,536
out-of-band leak, 2^-13             0.20 dB   0.10 dB     0.938    8,192
out-of-band leak, 2^-14 (chosen)    0.23 dB   0.08 dB     0.940    16,384
=================================== ========= =========== ======== ==========

DP-QPSK at Es/N0 9.80 dB keeps its penalty at or below 0 dB against the
linear receiver in both windows and at both sizes with the chosen leak
(-0.02 and -0.02 dB at ``P = 64``, -0.07 and -0.14 dB at ``P = 16``,
within the statistical scatter of 262,144 symbols), against -0.04 and
-0.14 dB without a leak. Under 6 dB PDL (15 ps DGD, Es/N0 13.52 dB) the weak
polarization's output keeps its gain, as the following table gives for
``P = 16``.

=================================== ============== ================ ==============
candidate                           gain, weak and BER, weak and    penalty,
                                    strong output  strong output    first, steady
=================================== ============== ================ ==============
no leak                             0.923, 0.960   3.35e-2, 9.0e-3  0.75, 0.13 dB
leak of every tap, 2^-16            0.861, 0.914   4.55e-2, 1.23e-2 1.10, 0.83 dB
out-of-band leak, 2^-14 (chosen)    0.921, 0.957   3.41e-2, 9.2e-3  0.36, 0.17 dB
=================================== ============== ================ ==============

The gains and BERs are those of the steady-state window.

The leak of every tap of the previous design held the gain at 0.90 of the
level in both windows, against 0.94 without a leak, a permanent cost of the
kind that the review found (it estimated 0.885 of the level).
The out-of-band leak at ``2^-14`` keeps the gain within 0.3% of DD alone and
removes the start error at ``P = 16``, where the shorter CMA and RDE dwells
in symbols leave the most of it. A step gear shortens the transient as
well, but a gear of ``mu`` 4 lost one DP-QPSK output in the same model, and
it does nothing for an out-of-band error that arrives later. A
band-rejecting bank in dt_cdc was not taken, because it would have to fit
the overlap at the edge of the CD range.

The following rules decide when the leak applies.

* The mode of the equation is the mode ``M`` that the blocks of the average
  carried from their S1 clocks, not ``ctl_eq_mode`` in the update clock. A
  DD average that completes after a switch out of DD still leaks, and a CMA
  or RDE average that completes after a switch into DD does not.
* The leak is taken once per update, whatever ``N`` is, so with
  ``ctl_eq_dd_avg`` above 0 it is ``2^-14 / N`` per symbol.
* It applies to all 120 parts of the four filters in the same clock, each
  with its own ``L``.
* It is part of the update and is never applied alone. Blocks that do not
  adapt leak nothing. An update discarded by an initialization, a singular
  reinitialization, a recentering move or a row move in its S8 clock
  (sections 4.7.8 to 4.7.10) leaks nothing either, and the taps loaded in
  that clock (the spike, the orthogonal Y pair with the X row held, the
  moved taps, or the moved row with the other row held) are taken as they
  are, without a leak.
* The order is step, then leak, then one saturation of the sum, as the
  equation gives.

The tap bus follows the internal taps one clock later, in every clock and
not only after an update, as

.. code-block:: none

   eqa_taps part = sat12((h_int + 2^9) >>> 10)

For each adapting block the error energy ``B`` is the sum of ``eI^2 + eQ^2``
over the ``2P`` errors of both rows, and ``A`` is the sum of ``B`` over the
blocks of the average. The error is taken as it leaves S1, which is the
blind error ``e`` in modes 1 and 2 and the limited decision error ``a`` of
section 4.7.3 in mode 3, before its two turns. When the average completes,

.. code-block:: none

   eqa_err_power = min(65535, (A * RECIP[N-1]) >> (17 + log2(P)))

where ``RECIP[k] = round(65536 / (k + 1))`` for ``k = 0 .. 7``, which gives
65536, 32768, 21845, 16384, 13107, 10923, 9362 and 8192. The result is the
mean ``|e|^2`` per symbol in units of the symbol LSB squared, truncated and
saturated. In DD mode it is the mean power of the limited decision error. It
changes at the same clock as the taps of that update and
holds in between. Reset sets it to 0.

The output power ``eqa_out_power`` is the mean of ``p`` (section 4.7.2)
over windows of 2,048 symbols of both polarizations, which are ``1024 / P``
valid words. For each word with ``mimo_valid`` high the sum of ``p`` over
its ``2P`` symbols is added to the window sum (31 bits, exact), and at the
last word of a window

.. code-block:: none

   eqa_out_power = min(65535, window sum >> 11)

after which the next window starts from zero. For a last word on
``mimo_x`` at clock ``k``, ``p`` is formed in ``k + 1``, the word sum in
``k + 2``, and the new value is on ``eqa_out_power`` from ``k + 3``. It
holds in between. The windows run in every mode, and only reset clears the
window sum, the word count and ``eqa_out_power``. The sequencer uses it to
check the gain before RDE (section 4.12.3).

In DD mode the step sets how closely the taps follow the channel in lock.
At unit signal power the taps approach a changed channel with a time
constant of about ``2^(mu + 6)`` symbols, whatever ``P`` is. A polarization
rotation of ``w`` rad/s in Stokes space turns the Jones matrix at ``w/2``,
so the taps lag behind it by about ``w * 2^(mu + 5) / R`` rad, where ``R``
is the symbol rate. Each polarization then leaks into the other row with the
square of the lag as its power ratio. The step is bounded from the other
side by the loop delay of 23 clocks, which is 1,472 symbols at ``P = 64``.
A delayed loop whose time constant is shorter than about twice its delay
rings and can diverge. The figures for a rotation of 500 krad/s at
25.6 GBd are given in the following table.

======== ============== ========= ======== ==================================
DD mu    time constant  lag       leakage  against the loop delay at P = 64
======== ============== ========= ======== ==================================
5        2,048 symbols  0.020 rad -34 dB   shorter than twice the delay
6        4,096 symbols  0.040 rad -28 dB   above twice the delay
7        8,192 symbols  0.080 rad -22 dB   above twice the delay
8        16,384 symbols 0.160 rad -16 dB   above twice the delay
======== ============== ========= ======== ==================================

``ctl_eq_dd_mu = 6`` is therefore the setting for lock at every size. An
average of ``N`` blocks adds about ``(N - 1) / 2`` clocks to the delay and
nothing to the tracking, so ``ctl_eq_dd_avg`` is 0 in lock.

A mode switch can fall at any clock, mid-superframe included, and dt_eqa
does not wait for a frame boundary. Each block adapts in the mode of its own
S1 clock. Blocks already past S1 finish in the mode they sampled, and an
average that they leave open is discarded by the first block of the new
mode. The blind error of a block takes its target from the mode in C2, nine
clocks before S1 for ``P >= 16``, so in a switch from CMA to RDE up to nine
blocks adapt in RDE with the CMA form of the error, and in a switch from RDE
to CMA the reverse. A switch into or out of DD changes the error source in S1 itself.
A switch to hold stops adaptation from the first block whose S1 clock sees
mode 0.

4.7.6 Pipeline and loop latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every mode uses the same stages from S1 on, so the loop has one latency.
The blind error is computed early and waits in a RAM of 16 words, the NCO
phasors wait in a RAM of 16 words of ``P * 20`` bits, and dt_fsync's two
flags pass a shift register of 9 clocks. The stages of word ``w`` are listed
in the following table, with ``t`` the clock at which ``w`` is on ``tr_x``
with ``tr_valid``. Every stage fits in 2.5 ns at the slow ASAP7 corner as
one multiply with its tree or one carry-save tree and one carry-propagate
add, with the logic given in the last column.

======= ====== ================================================ =================================
clock   stage  action                                           logic
======= ====== ================================================ =================================
t       W      ``tr_x``, ``tr_y`` written to the sample RAM     RAM write
t+4     C1     ``p`` from ``mimo_x``, ``mimo_y``                two squares in one tree
t+5     C2     ``d``, target by mode, flags of ``w`` delayed     compare, select, one add
t+6     C3     ``f``                                            one 10 x 21 multiply
t+7     C4     blind ``e``, phasors of ``w`` to the phasor RAM  round add, saturation
t+8            blind ``e`` written to the error RAM             RAM write
t+13           error RAM read                                   RAM read
t+14    S1     mode sampled, DD: rows by ``sw``, limit, sign,   compare, select, 9-bit negate,
               ``(c_tp, s_tp)`` looked up                       32-entry table
t+15    S2     DD: turn by ``(c, s)``, phasor RAM read,         one complex multiply, round add
               ``eI^2 + eQ^2`` of the S1 error
t+16    S3     DD: turn by ``n``, blind errors pass unchanged,  one complex multiply, round add,
               ``B``                                            beside it the ``B`` tree
t+17    S4     ``e * conj(s)`` with the sample RAM read data    one multiply with its tree
t+18    S5     block sums in groups of up to 8 symbols          carry-save tree, one add
t+19    S6     block sum, total ``G``                           carry-save tree, one add
t+20    S7     average, ``S`` and ``A``, ``N`` and ``mu``       one add
t+21    S8     ``h_int`` update and DD leak, ``A * RECIP``      shifts, 3-input add, saturation
t+22    S9     tap bus rounding, ``eqa_err_power``              one add, saturation
t+23           updated taps on ``eqa_taps``                     in dt_mimo's multiply
======= ====== ================================================ =================================

The loop latency, from the clock a block is at dt_mimo's input to the first
clock its update is on ``eqa_taps`` and in use by dt_mimo's multiply, is
``DT_EQA_LOOP = 23`` clocks in every mode with averaging over one block,
within ``DT_EQ_LOOP_MAX = 24``. In words without gaps, the update from word
``w`` is first used for word ``w + 22``. With ``N`` blocks the update follows
the last block of the average by the same 23 clocks.

The limit is counted from the last block of an average. The requirement
asks both for averaged block gradients and for the update latency, and the
first block of an average of ``N`` blocks is ``N - 1`` words older than the
last whatever the pipeline does, so the latency of the update path is taken
from the newest gradient that the update contains. The first block of an
average is in use ``22 + N`` clocks after it entered dt_mimo, 30 clocks at
``N = 8``.

The budget of the loop is shared among the units as given in the following
table.

=========== ======= =======================================================
unit        clocks  from, to
=========== ======= =======================================================
dt_mimo     4       ``tr_x`` at t, ``mimo_x`` at t+4
dt_fsync    1       ``fsync_x`` at t+5
dt_foe      2       ``foe_x`` and ``foe_phasor`` at t+7
dt_cpr      7       ``cpr_dec_err`` and ``cpr_test_phase`` at t+14
dt_eqa      9       S1 at t+14 to S9 at t+22, taps in use at t+23
total       23      limit ``DT_EQ_LOOP_MAX = 24``
=========== ======= =======================================================

The decision error of word ``w`` is taken in S1 directly from the ports and
meets the blind error of ``w`` there, so a change of source at a mode switch
neither skips nor repeats a word.

The table holds for ``P >= 16``. dt_cpr's window needs the 16 symbols after
each symbol, so its decision error takes ``CPR_LAT_EQ = 6 + ceil(16/P)``
clocks (section 4.10.11), and S1 is at ``t + 7 + CPR_LAT_EQ``. Every stage
from S1 on moves with it, together with the reads of the error RAM (at S1
minus one), the phasor RAM (at S2) and the sample RAM (at S3), and the flag
delay, which is ``CPR_LAT_EQ + 2`` clocks. The loop is therefore
``DT_EQA_LOOP = 16 + CPR_LAT_EQ``, which is 23 clocks for ``P >= 16``, 24
at ``P = 8`` and 26 at ``P = 4``. The reduced build at ``P = 4`` exceeds the
24-clock limit by 2 clocks, which is 104 symbols against 1,472 symbols at
the product size.

4.7.7 Centroid
~~~~~~~~~~~~~~

The tap-energy centroid is computed every clock from ``eqa_taps`` in a
pipeline of 17 stages, with a restoring shift-subtract divider of 12 stages.
With ``E_f[m] = hI^2 + hQ^2`` of the 12-bit bus taps:

.. code-block:: none

   den = sum_{f,m} E_f[m]                            u29
   num = sum_{f,m} m * E_f[m]                        u32
   a   = num - 7 * den                               s33
   q   = floor((1024 * |a| + den) / (2 * den))       u12
   eqa_centroid = 0 if den = 0, else sign(a) * q     s16

The result is the centroid less the center tap 7 in samples, in 1/1024
symbol (512 per sample), rounded half away from zero. ``|q|`` is at most
3584. ``eqa_centroid`` at clock ``k`` belongs to the tap set that was on
``eqa_taps`` at clock ``k - 17``, which filtered the word at dt_mimo's output
at clock ``k - 14``. Between tap changes it holds, and it changes 17 clocks
after each change of ``eqa_taps``. Reset clears the pipeline, so
``eqa_centroid`` is 0 after reset.

4.7.8 Singularity
~~~~~~~~~~~~~~~~~

The rows ``h_X = (h_xx, h_xy)`` and ``h_Y = (h_yx, h_yy)`` become parallel
when both outputs lock to the same polarization. CMA can also leave both
outputs on one polarization ``d`` symbols apart, and the rows are then the
same filter moved by ``2d`` taps, or leave the two polarizations on outputs
whose delays differ by two symbols or more. The detector judges a copy of
the 12-bit bus taps by two tests. The parallel test compares the rows at
every even shift, and the row delay test compares where the two smoothed
rows hold their energy. Either test reloads the Y row in the same way.

**Parallel test.** The rows are compared at every even shift ``s`` from
-14 to +14 taps, which is every distance within the 15-tap span:

.. code-block:: none

   e_X[m]   = |h_xx[m]|^2 + |h_xy[m]|^2
   E_X      = sum_m e_X[m]                                      u28
   E_Y      = sum_m |h_yx[m]|^2 + |h_yy[m]|^2                   u28
   C_s      = sum_m h_xx[m + s] * conj(h_yx[m])
                  + h_xy[m + s] * conj(h_yy[m])                 s29 per part
   ex       = E_X >> 12,  ey = E_Y >> 12                        u16
   cr_s     = Re(C_s) >>> 12,  ci_s = Im(C_s) >>> 12            s17
   hit_s    = 4 * (cr_s^2 + ci_s^2) > 3 * ex * ey
   parallel = (hit_s for any s) and ex >= 16 and ey >= 16

``m`` runs over the taps where both ``m`` and ``m + s`` lie in 0 to 14, so
``C_s`` has ``15 - |s|`` terms. The energies are those of the whole rows,
so each ``hit_s`` is a squared normalized correlation above 3/4, compared
without division. A shift with a small overlap cannot score more than the
product of the two rows' energy fractions inside the overlap, so the
threshold needs no change with the shift, and a small overlap makes a
healthy pair less likely to fire, not more. The same bound limits the
detection of distant pairs. A pair is found only while the overlap of
``15 - |s|`` taps holds most of the energy of both rows. In the
measurements below every pair up to four symbols apart fired and 35 of 36
pairs five symbols apart. Pairs six and seven symbols apart, with an
overlap of three taps or one, are found in part or not at all.

``hit_s`` with ``s > 0`` is high when the X row is the Y row moved ``s``
taps up, which is the X output ``s / 2`` symbols later than the Y output.
The sums cannot wrap, because ``|C_s|`` is at most ``sqrt(E_X * E_Y)`` and
15 terms of magnitude at most ``2^24`` fit the 29 bits. ``cr_s^2 + ci_s^2``
is held in 34 bits and ``ex * ey`` in 32, and the comparison is made at 36
bits. The energy floor of 16 (a row energy of 1/16 of the center spike)
blocks a firing on a weak row, where the floored shift of a small negative
part would otherwise read as a correlation.

**Row delay test.** Two polarizations whose delays differ by two symbols
or more give rows that no shift makes parallel. A pair on one polarization
can also stay below the parallel test's threshold when much of its energy
lies where the rows do not overlap. The delay test therefore compares the
energy centroids of the two rows. Each part of every filter of the copy is
first smoothed by (1, 2, 1) / 4 along the filter, with the taps outside 0
to 14 taken as 0 and the result rounded half up:

.. code-block:: none

   g_f[m]   = (h_f[m - 1] + 2 * h_f[m] + h_f[m + 1] + 2) >>> 2   s12 per part
   e'_X[m]  = |g_xx[m]|^2 + |g_xy[m]|^2                          u25
   E'_X     = sum_m e'_X[m]                                      u28
   N'_X     = sum_m m * e'_X[m]                                  u31
   ex'      = E'_X >> 8,  nx' = N'_X >> 8                        u20, u23
   delay    = 2 * |nx' * ey' - ny' * ex'| > 5 * ex' * ey'
              and ex' >= 256 and ey' >= 256

``E'_Y``, ``N'_Y``, ``ey'`` and ``ny'`` are formed in the same way from
``g_yx`` and ``g_yy``. The real and imaginary parts are smoothed
separately, and the result stays within the 12-bit range of the bus taps.
``delay`` is high when the row centroids ``nx' / ex'`` and ``ny' / ey'``
lie more than 2.5 taps (1.25 symbols) apart, compared without division.
``nx' * ey'`` and ``ny' * ex'`` are held in 43 bits and ``ex' * ey'`` in
40, and the comparison is made at 46 bits. Dropping 8 bits from each sum
moves a centroid by less than ``15 / ex'`` tap, so the compared distance
is off by less than 0.06 tap at the floor. The floor of 256 is a smoothed
row energy of ``2^16``, the level of the parallel test's floor, and keeps
a weak row from firing on the centroid of a few small taps.

The smoothing is needed on a noise-free input. The input then has nothing
outside the signal band to adapt on, so CMA never removes the out-of-band
part of the start spike, which stays in ``h_xx`` and ``h_yy`` centred on
tap 7 and pulls both raw centroids toward tap 7. The energy centroid of a
row is the mean of its group delay weighted by its power response. The
smoothing has no delay of its own and multiplies that weight by
``cos^4(pi f)`` at ``f`` cycles per sample, which falls to 0 at the
Nyquist frequency, where the out-of-band part lies, so the smoothed
centroids follow the signal band.

The threshold lies between the lag of one symbol (2 taps) that the lag
checks of dt_fsync correct (section 4.8.5) and the lags of two symbols or
more that they cannot see. DGD parts the row centroids by about the DGD
when the principal states lie along the axes, which is 1.5 taps at 30 ps,
and by less at other angles. A healthy pair in steady state therefore fires
only beyond about 49 ps along the axes. DGD along the axes adds to a lag or
opposes it. A two-symbol lag is found while the DGD that opposes it stays
below about 1.5 taps (29 ps) on an input with noise, and a larger DGD
leaves it to neither check (section 4.8.9). On a noise-free input the
residue of the spike draws the two centroids together, so the limit is
lower. A one-symbol lag can fire when more than about 0.5 tap (10
ps) of DGD adds to it. Such a firing does no harm, because the reload
aligns the pair as the row move of dt_fsync would. A pair on one
polarization ``d`` symbols apart has its centroids about ``2d`` taps apart,
so the delay test also fires on such pairs from two symbols on, the pairs
six and seven symbols apart that the parallel test misses among them, which
has not been measured.

The parallel test works on the raw copy. On a noise-free input the residue
of the spike adds to both row energies and to no correlation, so it can
hold the scores of a one-signal pair below 3/4. Such a pair within one
symbol is found only after the DD leak (section 4.7.5) has removed the
residue, and the delay test finds it from two symbols on. An input with
noise outside the signal band does not keep the residue.

**Reload centre.** The Y row is reloaded about the energy centroid of the
smoothed X row, rounded to half a tap, whichever test fired. Its double
``r`` is found without division:

.. code-block:: none

   r = count of j in 0 to 27 with 4 * nx' > (2 * j + 1) * ex'   0 to 28

The raw X row is not used, because the out-of-band part of the spike
pulls its centroid toward tap 7, while the delay of the output is that of
the signal band.

**Cycle.** The shifts share one set of multipliers and are taken one per
clock from a copy of the taps, because the taps move slowly against the
clock. A cycle lasts 16 clocks. In its first clock (phase 0) the copy is
loaded from ``eqa_taps``, and in phases 1 to 15 the X row of the copy,
moved by ``s = 2i - 14`` for ``i = phase - 1``, is loaded into an operand
register with zeros where ``m + s`` lies outside 0 to 14. The shifts are
therefore taken in the order -14, -12, ..., +14. In the same phases the
delay test takes tap ``m = 15 - phase`` of the four smoothed filters, tap
14 first, and sums the energies over the cycle. ``N'`` needs no multiply.
Before the energy of each tap is added to the running sum ``E'``, the
running sum is added to ``N'``, so after tap 0 ``N'`` holds ``sum_m m *
e'[m]``. Every result of a cycle is taken from the copy, which holds for
the whole cycle, so every shift, the delay test and ``r`` are judged on
one tap set. The verdict of the cycle is ``singular = parallel or delay``.
The stages are listed below. Each holds one multiply with its
partial-product array, a carry-save tree with one carry-propagate add, or
a selection and one narrow add:

.. code-block:: none

   stage 0  the X row of the copy moved by s into the operand register,
            and tap 15 - phase of every part of the four filters selected
            from the copy and smoothed by a 3:2 compressor and one 14-bit
            add
   stage 1  per-tap products of C_s, per-tap energies of the copy, and
            e'_X[m] and e'_Y[m] of the smoothed tap, each sum of products
            as one partial-product array
   stage 2  E_X, E_Y and C_s, and for each row N' + E' into N' and
            E' + e' into E' (E' loaded and N' cleared at tap 14)
   stage 3  ex * ey, cr_s^2 + ci_s^2 as one partial-product array with a
            single carry-propagate add, and after tap 0 the products
            nx' * ey', ny' * ex' and ex' * ey', one multiplier each, the
            floor of the delay test and the 28 comparisons of r
   stage 4  the comparison of hit_s, 3 * ex * ey formed by a 3:2
            compressor into the subtract, OR into the verdict of the
            cycle, and after tap 0 the comparisons of
            2 * (nx' * ey' - ny' * ex') and 2 * (ny' * ex' - nx' * ey')
            against 5 * ex' * ey', each a 4:2 compressor into one
            carry-propagate comparison, and the count of r

For a copy loaded at clock ``c``, shift ``i`` is compared in clock ``c + 5
+ i``. Tap ``15 - p`` of the delay test is smoothed in clock ``c + p`` and
summed in ``c + p + 2``, so tap 0 is summed in ``c + 17`` and its products
are formed in ``c + 18``. The verdict and ``r`` are registered at the end
of ``c + 19``. They form the flag and ``r`` from ``c + 20`` to ``c + 35``,
until the verdict of the next copy, loaded at ``c + 16``, replaces them.
The sums of the next copy start with its tap 14 in ``c + 19``, after tap
0 of the copy has been taken into the products. Taps that become singular
on ``eqa_taps`` at clock ``t`` and stay so therefore raise the flag at a
clock from ``t + 20`` to ``t + 35``. This latency is small against the CMA
state, which lasts TIMEOUT4 clocks (2,048 in the tests) before the frame
search takes any estimate from the training, and against the hold-off
below.

The registers and multipliers of the detector are listed in the following
table, a row for each test in each stage. The valid and phase flags of the
pipeline are left out. The delay test adds 11 multipliers and 419
flip-flops. The correlations of all 15 shifts side by side would take 904
multipliers against the 120 of ``C_s`` in stage 1.

======= ========= =============================== ============== ==========
stage   test      registers                       multipliers    flip-flops
======= ========= =============================== ============== ==========
copy    both      copy of the bus taps            none           1,440
0       parallel  operand register                none           720
0       delay     smoothed tap                    none           96
1       parallel  per-tap products and energies   240 of 12x12   1,530
1       delay     energies of the smoothed tap    8 of 12x12     50
2       parallel  E_X, E_Y and C_s                none           114
2       delay     E' and N' of both rows          none           118
3       parallel  ex * ey, cr_s^2 + ci_s^2, floor 2 of 17x17,    67
                                                  1 of 16x16
3       delay     products, floor, comparisons    2 of 23x20,    155
                  of r                            1 of 20x20
4       both      flag, r, hold-off, output       none           14
======= ========= =============================== ============== ==========

The flag fires at clock ``k`` when ``ctl_eq_mode`` is 1, 2 or 3,
``ctl_eq_init`` is low and the hold-off count is 0. It does not fire in the
clock of a recentering move or a row move (section 4.7.9). A
``ctl_eq_init`` or a move at clock ``e`` clears the flag, the verdict and
the pipeline, and restarts the cycle with a copy loaded at ``e + 1``, so
the first flag after either is taken on the initialized or moved taps and
is available at ``e + 21``. A move within a cycle thus discards that cycle,
and ``r`` never describes a row from before a move. Tap updates between the
copy and the firing are not seen by ``r``, which describes the X row of the
copy. Reset clears the flag and the pipeline and starts the cycle with a
copy loaded in the first clock after reset.

When it fires at clock ``k``, the internal Y taps are loaded at the end of
``k`` from the internal X taps as their conjugate orthogonal pair,
time-reversed about ``r / 2``:

.. code-block:: none

   h_yx[m] <- -conj(h_xy[r - m])
   h_yy[m] <-  conj(h_xx[r - m])

An index outside 0 to 14 loads 0. A negation saturates, so ``-2^21``
becomes ``2^21 - 1``. The X taps keep their values. Because the smoothing
is symmetric, the smoothed new Y row is the reversal of the smoothed X row
away from the ends of the span. The new Y row therefore takes the smoothed
X row's centroid within about half a tap, whichever test fired, so the new
pair normally does not fire the delay test, and the Y output then normally
carries the other polarization. The Y row of a healthy pair lies about the
DGD along the axes from the X row, so under DGD the reloaded Y output
starts up to about half a symbol off the X output, and CMA can settle it a
symbol off. Such a lag is left to the lag check of dt_fsync (section
4.8.5). The recentering holds the centroid of the pair near tap 7, so for a
pair ``d`` symbols apart the X row lies about ``d`` samples from tap 7 and
``r`` is near ``14 + 2d``. After the reload the recentering moves the pair
toward tap 7, one sample per settle count (section 4.7.9). The taps whose
source lies outside 0 to 14 lie more than ``7 - |r / 2 - 7|`` taps from the
X row's centroid, which is 2.5 symbols for a pair two symbols apart.
Because ``r`` is taken from ``ex'`` and ``nx'``, which drop 8 bits, the
double centroid that it rounds is off by less than ``30 / ex'``, 0.12 at
the floor of the delay test. The parallel test can fire on an X row whose
smoothed energy lies below that floor, and ``r`` is then less exact. With
``ex' = 0`` it is 0 or 28.

The first delay that the engine measures after a firing is read modulo two
symbols (section 4.7.11), so it is right only when the pair lies within one
symbol (two samples) of the centre tap by then. A pair ``d`` symbols apart
needs ``d - 1`` recentering moves for that. Successive moves are at least
258 clocks apart (the settle count, the request and the acknowledge), and
the engine starts at the first training after the reload hold of
``16384 / P`` clocks. The first delay after a firing can therefore be two
symbols off for a pair three or more symbols apart at ``P = 64``, four or
more at ``P = 32`` and six or more at ``P = 16``, and for a pair two
symbols apart when the settle count of an earlier move is still running at
the firing. Under PDL the rows carry unequal energy, and the recentering
holds their common centroid near tap 7, so the weaker row lies further out,
about ``2d * E_Y / (E_X + E_Y)`` samples for an X row of energy ``E_X`` and
rows of equal shape. When the X row is the weaker, the reloaded pair lies
there. With 6 dB PDL (row energies 1 to 4) the pair two symbols apart then
lies about 3.2 samples out and needs two moves. The first can come at
``k + 21``, once the reloaded taps have reached ``eqa_centroid``, and the
second at ``k + 279`` or later, while the engine can start at the first
training after ``k + 256`` at ``P = 64``. A pair three symbols apart needs
three moves or more under 3 dB PDL, the third at ``k + 537`` or later. A
recentering request still pending at the firing in the old direction adds
one move. The hold is not extended for these cases.

The firing discards the partial average and the blocks in S1 to S8,
exactly as ``ctl_eq_init`` does (section 4.7.10), so no update is applied at
``k``. ``eqa_singular`` is high for the one clock ``k + 1``, and the new Y
taps are on ``eqa_taps`` from ``k + 2``. A hold-off count is loaded with 63
at ``k`` and counts down by one every clock, and the detector cannot fire
again until it is 0. The cycle is not restarted by a firing. The flag at
``k + 64`` and later comes from a copy loaded at ``k + 29`` or later, so
the next firing is always decided on the reloaded Y row. Reset and
``ctl_eq_init`` clear the count.

The detector runs in DD mode as well, because PDL can pull both rows onto
one polarization after lock. The new Y row then carries the other
polarization with a carrier phase of its own. The decision error does not
depend on the quadrant (section 4.7.3), so the Y row adapts on the other
polarization from the first block that it filtered, while dt_cpr and
dt_fsync take up the new phase and frame relation at their pilots and
trainings. The blocks in between were filtered with the collapsed Y row and
do not adapt (section 4.7.10).

A healthy pair must fire neither test. Without PDL the rows of the inverse
channel are orthogonal at every frequency, so every ``C_s`` is near 0
whatever the DGD. PDL makes the rows correlate, and the DGD spreads that
correlation over the shifts near 0. At 30 ps DGD the correlation at ±2 is
as large as at 0, and beyond ±2 it is small.

The margins were measured on the floating-point equalizer loop (``make
sing-float``) with DP-QPSK at 10.30 dB, CMA at ``mu`` 7 and ``P = 64`` over
6,144 blocks, three seeds per case, with the parallel test on the rounded
bus taps after every block. The largest squared normalized correlations
over the second half of each run are listed in the following table.

================================ ======== ======== ============ ==========
case                             shift 0  ±2       ±4 to ±14    firings
================================ ======== ======== ============ ==========
15 ps DGD                        0.000    0.000    0.001        none
15 ps DGD, 3 dB PDL              0.049    0.008    0.002        none
15 ps DGD, 6 dB PDL              0.157    0.026    0.006        none
15 ps DGD, 6 dB PDL at 0.3 rad   0.093    0.011    0.002        none
30 ps DGD, 6 dB PDL              0.081    0.076    0.005        none
30 ps, 6 dB PDL along the axes   0.018    0.167    0.007        none
9 dB PDL behind 45 degrees       0.002    0.002    0.002        5 of 6 at 0
================================ ======== ======== ============ ==========

The row for 9 dB PDL behind a 45 degree SOP, at 0 and 15 ps DGD, is the
corner case where PDL drives both outputs onto one polarization. Five of
its six runs fired once at shift 0 and none fired again, and its scores are
those after the reload.

Pairs on one polarization were built from converged X rows with the Y row
at 0.8 of the X row moved by ``s``, centred on the span and one tap to
either side, with six seeds and sampling phases. CMA then ran 512 blocks
without the detector, and the parallel test was applied to the taps at
the end. The
following table gives, for each distance, the smallest score at the pair's
own shift over those blocks, the count that fired at that shift, and where
the output of the reloaded Y row lay 2,048 blocks after the reload. The
reload was applied to every pair, including those that did not fire.

=========== ====== ========= ============ ============== ==============
distance    pairs  own shift fired at     Y on the other Y at the
                             own shift    polarization   symbol of X
=========== ====== ========= ============ ============== ==============
1 symbol    36     0.974     36           36             28
2 symbols   36     0.961     36           36             27
3 symbols   36     0.941     36           36             32
4 symbols   36     0.857     36           36             31
5 symbols   36     0.673     35           36             33
6 symbols   36     0.520     15           36             31
7 symbols   36     0.007     0            35             27
=========== ====== ========= ============ ============== ==============

The other reloaded Y outputs lay one symbol off the X output. Such a lag is
left to the lag check of dt_fsync (section 4.8.6).

The delay test was measured by the same target (``make sing-float``) with
both tests on the rounded bus taps after every block and the reload about
the detector's ``r``. The gap of a pair is the distance in taps between the
energy centroids of its two smoothed rows, computed in floating point. The
following table gives the largest gap of healthy pairs over 6,144 blocks
from the spike, three seeds per case, at 10.30 dB unless the input is
noise-free. In every case the largest gap over the whole run equals that
over the second half.

==================================== ============ ===============
case                                 largest gap  delay firings
==================================== ============ ===============
15 ps DGD                            0.55         none
15 ps DGD, 3 dB PDL                  0.53         none
15 ps DGD, 6 dB PDL                  0.51         none
15 ps DGD, 6 dB PDL at 0.3 rad       0.53         none
30 ps DGD, 6 dB PDL                  0.99         none
15 ps DGD along the axes             0.77         none
30 ps DGD along the axes             1.53         none
30 ps DGD, 6 dB PDL along the axes   1.52         none
9 dB PDL behind 45 degrees           0.05         none
15 ps DGD, 9 dB PDL behind 45 deg.   0.63         none
15 ps DGD, noise-free                0.33         none
15 ps DGD along the axes, noise-free 0.47         none
30 ps DGD along the axes, noise-free 0.86         none
==================================== ============ ===============

The parallel firings of the two 9 dB cases are those of the first table.
The floating-point loop shows no CMA transient above the steady state, so
it does not measure how close the transients of the fixed-point loop come
to the threshold.

Lagged pairs were built from six converged healthy pairs per case (three
seeds, six sampling phases). The lag of the base pair was taken off, and
every row was moved by whole symbols, with the pair centred and one symbol
to either side and both signs of the lag. CMA then ran 512 blocks without
the detector. The Y row of every pair, fired or not, was then reloaded
about ``r`` and CMA ran 2,048 blocks more. On the noise-free input (80 dB)
the part of each filter in the tap directions where the input holds less
than 1 % of its largest power was kept, which is 0.42 of the spike
energy. The following table gives the smallest gap at the end of the 512
blocks, the count that fired the delay test, and where the reloaded Y
output lay. The 15 ps cases hold the principal states at 0.4 rad and along
the axes, and the 30 ps cases lie along the axes.

========== ================= ====== ========= ===== ======== ====== ========== ==========
input      pair              DGD    distance  pairs smallest fired  Y on the   Y at the
                                    (symbols)       gap      by     other      symbol
                                                    (taps)   delay  pol.       of X
========== ================= ====== ========= ===== ======== ====== ========== ==========
noisy      two polarizations 15 ps  1         72    1.19     36     72         56
noisy      two polarizations 15 ps  2         72    3.15     72     72         58
noisy      two polarizations 15 ps  3 and 4   144   5.14     144    144        123
noisy      two polarizations 30 ps  1         37    0.44     19     37         0
noisy      two polarizations 30 ps  2         36    2.40     21     36         0
noisy      two polarizations 30 ps  3 and 4   71    4.39     71     71         3
noise-free two polarizations 15 ps  1         24    0.68     6      24         19
noise-free two polarizations 15 ps  2         24    2.66     24     24         19
noise-free two polarizations 15 ps  3 and 4   48    4.73     48     48         37
noise-free two polarizations 30 ps  1         12    0.23     6      12         0
noise-free two polarizations 30 ps  2         12    2.23     7      12         1
noise-free two polarizations 30 ps  3 and 4   24    4.23     24     24         4
noise-free one signal        15 ps  0 and 1   36    0.00     0      36         28
noise-free one signal        15 ps  2 and 3   48    3.78     48     48         38
noise-free one signal        30 ps  0 and 1   18    0.00     0      18         0
noise-free one signal        30 ps  2 and 3   24    3.80     24     24         2
========== ================= ====== ========= ===== ======== ====== ========== ==========

The parallel test fired on none of the noisy pairs. Neither test fired
on the noise-free one-signal pairs within one symbol, whose parallel
scores at 15 ps and 0.4 rad reached only 0.343.
The residue lowers the margin of a two-symbol lag against DGD along the
axes, to 2.66 taps at 15 ps against 3.15 on a noisy input. At 30 ps along
the axes about half of the two-symbol pairs fired on either input. The
reloaded Y output seldom lay at the symbol of the X output there, and the
healthy CMA pair itself settled a symbol apart in 5 of its 6 bases.

4.7.9 Recentering and row moves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the centroid leaves ±0.75 sample, dt_eqa asks dt_tr to move its
sampling by one sample and moves every tap by one position at the clock
that dt_tr's first moved word meets the taps in dt_mimo's multiply.

A request is decided at clock ``q`` when ``ctl_eq_mode`` is 1, 2 or 3,
``ctl_eq_init`` and ``eqa_shift_req`` are low, no request is pending, the
settle count is 0, and ``eqa_centroid`` is above 384 (direction 1) or below
-384 (direction 0). ``eqa_shift_req`` is then high for the one clock ``q +
1`` with ``eqa_shift_dir``, and the request is pending from ``q + 2`` until
``tr_shift_ack``. In direction 1 dt_tr takes every sample from one input
sample earlier, which moves the filter's energy to one tap lower, so the
taps move down:

.. code-block:: none

   direction 1:  h'[m] = h[m + 1] for m < 14,  h'[14] = 0
   direction 0:  h'[m] = h[m - 1] for m > 0,   h'[0] = 0

``tr_shift_ack`` at clock ``a`` while a request is pending applies the move
at the end of ``a`` to the internal taps of the four filters. ``eqa_taps``
at ``a + 1`` is the rounding of the moved internal taps, which is the set
that the acknowledged word meets (``DT_LAT_TR_MIMO = 1``). It therefore
holds an update written into the internal taps at the end of ``a - 1``,
which ``eqa_taps`` at ``a`` does not show yet. The move discards the partial average and the blocks in S1 to S8 as
``ctl_eq_init`` does (section 4.7.10), and the blocks whose S1 clock is
``a + 1`` to ``a + 16`` do not adapt, because they were filtered or sampled
across the move. The request is no longer pending, and the settle count is
loaded with 255 and counts down by one every clock. The move changes the
centroid by 512 toward 0, so the next request, if any, comes at least 255
clocks later and the two loops do not push against each other. A
``tr_shift_ack`` without a pending request is ignored. Reset and
``ctl_eq_init`` clear the pending request and the settle count. When
``ctl_eq_init`` and an acknowledge of a pending request fall on the same
clock, the initialization wins: the taps take the center spike and are not
moved, and the pending request and the settle count are cleared. dt_tr has
moved its target either way, and the spike leaves the centroid at 0. A move
and a singular reinitialization never share a clock, because the move
suppresses the detector at that clock.

dt_tr, dt_mimo and dt_eqa take the same datapath reset (section 4.12.4), so
a pending request, dt_tr's target and the moved taps are always cleared
together, and a reset never loses an acknowledge. A harness that resets
dt_tr alone must pulse ``ctl_eq_init`` with it, because the request would
otherwise stay pending and the taps would stay moved against a target of 0.

dt_mimo filters the acknowledged word with the moved taps against a
history that it re-indexes to dt_tr's new target, with the seam sample that
dt_tr hands over in direction 0 (section 4.6.5). The moved taps therefore
meet a continuous stream from the acknowledged word on, and the move itself
adds no error to the symbols, apart from the energy of the one tap position
that it clears. The gradient's own sample history is not edited. At
``P`` of 8 and above the acknowledged word is among the blocks that do not
adapt. At ``P = 4`` its S1 clock is ``a + 17``, so it and the word after it
adapt with 13 and 5 samples of that history one position off, which
perturbs two updates slightly.

**Row move.** CMA can converge the two rows onto neighbouring symbols, so
that one output runs a whole symbol ahead of or behind the other. The taps
cannot tell this from one symbol of DGD along the axes, and dt_fsync finds
it on the training (section 4.8.6). It then asks for the row of that output
to be moved by two taps, one symbol at the T/2 spacing, with a one-clock
pulse on ``fsync_move`` and the row and direction on ``fsync_move_row``
(0 for ``h_xx`` and ``h_xy``, 1 for ``h_yx`` and ``h_yy``) and
``fsync_move_dir``.

A request at clock ``k`` is applied at the end of ``k``, or at the end of
``k + 1`` when a recentering move is applied at ``k``. A recentering move
cannot follow in ``k + 1``, because its request is no longer pending. A
``ctl_eq_init`` in the clock in which the request would be applied cancels
it, and so does ``eqa_reload`` high in that clock (section 4.7.11), because
the lag was then measured on taps that a firing or a ``ctl_eq_init`` has
replaced. Reset
clears a request held for one clock. The move is applied to
the internal taps of both filters of the row:

.. code-block:: none

   direction 1:  h'[m] = h[m + 2] for m < 13,  h'[13] = h'[14] = 0
   direction 0:  h'[m] = h[m - 2] for m > 1,   h'[0] = h'[1] = 0

Direction 1 makes the row's output one symbol earlier (output symbol ``n``
becomes the former symbol ``n + 1``) and direction 0 one symbol later. The
internal taps of the other row hold. ``eqa_taps`` in the clock after the
move is the rounding of the moved internal taps for the moved row, as at a
recentering move, and the rounding of the held internal taps for the other
row. The two taps dropped at the end lie about three symbols from the
centre of the row's energy, because a row that is one symbol off the other
sits about one sample from the centre tap on the side that the move leaves
(section 4.8.6).

The move discards the partial average and the blocks in S1 to S8 as
``ctl_eq_init`` does, and the blocks after it do not adapt for the window
of section 4.7.10, because they were filtered with the row before the move.
dt_tr's sampling does not change, so the gradient's sample history and
dt_mimo's history are not edited, and the stream of the moved output skips
or repeats one symbol at the move. The singularity detector does not fire in
the clock of a row move. The move steps ``eqa_delay`` by -512 in direction 1
and +512 in direction 0 (section 4.7.11) and does not change the
curvature.

A row move shifts the centroid by about 1024 times the moved row's share of
the tap energy, one sample for two rows of equal energy. The moved row ends
within 2.75 samples of the centre tap (section 4.8.6). The move loads the
settle count of the recentering with 255, as a recentering move does, so
that the next request is decided on the centroid of the moved taps. If that
centroid lies beyond 384, an ordinary request follows, and dt_tr moves its
sampling by one sample with every tap. Up to two such moves, each after
the settle count, can follow one row move. dt_tr is not told of the row move
itself. A request that was pending at the row move keeps its direction and
is applied at its acknowledge, and a later request corrects any excess.

4.7.10 Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset and a ``ctl_eq_init`` pulse load the center spike, ``h_xx[7] =
h_yy[7] = 1.0`` with every other tap 0, into ``h_int`` and ``eqa_taps`` at the
same edge, so the spike is on ``eqa_taps`` in the clock after the pulse. A
pulse at clock ``c`` also discards the partial average and every block whose
S1 clock is ``c`` or earlier and whose S8 clock is ``c`` or later, so none of
these blocks changes the taps or ``eqa_err_power``. A block whose S8 clock was
before ``c`` still sets ``eqa_err_power`` in its S9 clock, although its taps
are overwritten by the spike.

The blocks whose S1 clock is ``c + 1`` to ``c + 7 + CPR_LAT_EQ`` (``c + 14``
for ``P >= 16``) do not adapt after a pulse, a singular firing or a row move
applied at clock ``c``. They were filtered with the taps that the pulse, the
firing or the move replaced, and applying their gradients to the new taps would undo part of
the new start. The first block filtered with the new taps is the word on
``tr_x`` at ``c`` after a pulse or a row move and at ``c + 1`` after a
firing, whose S1
clocks are ``c + 7 + CPR_LAT_EQ`` and one later. The window after a firing
thus ends with the last block of the replaced Y row, and the window after a
pulse ends one block later, which costs one block. Blocks that reach S1
after the window are used normally.

A pulse in the clock of a ``tr_shift_ack`` takes precedence over the move.
The spike is loaded, the taps are not moved, and the pending request and
the settle count are cleared, although dt_tr has moved its sampling by one
sample. The spike is centered and the taps can take up the one sample, so
no second request is made for it. The error, phasor and sample RAMs are not cleared, and their read
pointers follow the writes. Reset alone clears the two history registers, the
valid chains, the shift register of dt_fsync's flags, the mode of the open
average, the count of the window after a pulse or a firing and
``eqa_err_power``. A ``ctl_eq_init`` pulse in DD mode acts
exactly as in the other modes.

4.7.11 Equalizer delay
~~~~~~~~~~~~~~~~~~~~~~

The training timestamp (section 4.8.7) needs the delay that the taps add to
the signal. The tap-energy centroid weights the two principal states by tap
energy, and under PDL the weaker state gets the larger taps, so the
centroid moves toward its arrival. The delay is therefore taken from the
determinant of the 2x2 tap response ``W(f)``. First-order PMD and PDL leave
the phase of the channel's determinant flat across the band, so half the
phase slope of ``det W(f)`` is the mean arrival of the two principal states,
whatever their powers and the SOP. The centroid still drives recentering
(section 4.7.9).

The timestamp needs the delay at the carrier, and the slope taken around
the local oscillator is that delay only while the phase of ``det W(f)`` is
linear. Residual CD, the part of the fiber's dispersion that the CD bank
leaves and the taps absorb, adds a phase that is even in ``f``. The slope
between ``+f`` and ``-f`` does not see it, although the taps delay a signal
at carrier ``f_c`` by ``lambda^2 * R * f_c / c`` for a residual ``R``. The engine therefore also evaluates ``W(0)`` and reports the
curvature ``b`` of the determinant's phase over the three frequencies. For
a phase that is quadratic in ``f``, as residual CD, first-order PMD and PDL
give, the delay of the taps at ``f_c`` (cycles per symbol) is ``E - b *
f_c / 2`` in 1/1024 symbol. dt_fsync applies the carrier (section 4.8.7).

The delay is computed by a sequential engine (``dt_eqa_det``) once per
superframe, on the taps of the training word. The same engine, built with
its DGD stage, serves the DGD monitor (section 4.12.5). The slope is taken
between ``f = +1/8`` and ``-1/8`` of the symbol rate, where the signal is
strong and the phase is unambiguous for delays within one symbol. The DGD
is taken from the same two responses, as the angle between the eigenvalues
of ``Q = W(+f) adj W(-f)``, whose ratio for first-order PMD is
``exp(-j 2 pi 2f DGD)`` and does not depend on PDL.

**Engine.** For the tap set ``h_f[m]`` of ``eqa_taps`` (12-bit complex
integers, filters ``f`` = xx, xy, yx, yy, taps ``m`` = 0 to 14, ``k = m -
7``), with all products and sums exact unless stated:

.. code-block:: none

   c[k] = round(1024 cos(pi k / 8)),  s[k] = round(1024 sin(pi k / 8))
   A_f  = sum_m h_f[m] * c[k],   B_f = sum_m h_f[m] * s[k]         complex, s27
   U_f  = A_f - j B_f,   V_f = A_f + j B_f                          W(+f), W(-f)
   e    = max(0, L - 14)                                            L below
   u_f  = U_f >>> e,   v_f = V_f >>> e                              each part, s16
   d+   = u_xx u_yy - u_xy u_yx,   d- = v_xx v_yy - v_xy v_yx       complex, s33
   z+   = angle(d+),   z- = angle(d-)                               CORDIC below
   a    = z+ - z- mod 2^16, as a signed value                       1/65536 turn
   E    = -((a + 16) >>> 5)                                         1/1024 symbol
   S_f  = 1024 * sum_m h_f[m]                                       W(0), s26
   e0   = max(0, L0 - 14)                                           L0 below
   w_f  = S_f >>> e0                                                each part, s16
   d0   = w_xx w_yy - w_xy w_yx                                     complex, s33
   z0   = angle(d0)                                                 CORDIC below
   b    = z+ + z- - 2 z0 mod 2^16, as a signed value                1/65536 turn

``L`` is the smallest ``n`` for which every part of every ``U_f`` and ``V_f``
lies in ``[-2^n, 2^n)``, so the scaled parts lie in ``[-2^14, 2^14)``. The
table values are c = 1024, 946, 724, 392, 0, -392, -724, -946 and s = 0,
392, 724, 946, 1024, 946, 724, 392 for ``|k|`` = 0 to 7, with ``s`` odd in
``k``. ``E`` is in ``[-1024, 1024]`` and has the sign of the centroid, so a
spike one sample above the center tap in both ``xx`` and ``yy`` gives
``E = 512``.

``L0`` is found as ``L`` but over the parts of the four ``S_f`` alone, so
``W(0)`` does not change the scaling of ``U`` and ``V``, and ``E`` is the
same as without it. The tap sums ``sum_m h_f[m]`` fit in 16 bits and can be
kept unscaled, with the factor 1024 folded into the shift. A recentering
move or a common delay adds a phase linear in ``f``, and a constant phase
or an exchange of the rows cancels, so neither changes ``b``. Residual CD
of ``R`` ps/nm gives ``b = -2048 * lambda^2 * R * Rs^2 / c``, -10.756 per
ps/nm at 1550 nm and 25.6 GBd, and ``b`` wraps beyond ±3,046 ps/nm,
far outside the residual that dt_cde leaves.

The angle of a complex value ``(x, y)`` of 33 bits is taken by a vectoring
CORDIC in 35 bits. If ``x < 0`` the value is negated and ``z`` starts at
32768, otherwise ``z`` starts at 0. Then for ``i`` = 0 to 13, if ``y >= 0``:
``x <- x + (y >>> i)``, ``y <- y - (x >>> i)``, ``z <- z + T[i]``, and
otherwise ``x <- x - (y >>> i)``, ``y <- y + (x >>> i)``, ``z <- z - T[i]``,
with both updates taken from the values before the step and ``z`` modulo
``2^16``. ``T[i] = round(65536 atan(2^-i) / (2 pi))`` = 8192, 4836, 2555,
1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. The final ``x`` is the
magnitude times 1.6468.

The DGD stage continues from ``u`` and ``v``:

.. code-block:: none

   Q00 = u_xx v_yy - u_xy v_yx,   Q01 = u_xy v_xx - u_xx v_xy
   Q10 = u_yx v_yy - u_yy v_yx,   Q11 = u_yy v_xx - u_yx v_xy       complex, s33
   g   = max(0, L_Q - 14)                                           as e, over Q
   q   = Q >>> g                                                    each part, s16
   t   = (q00 - q11) >>> 1                                          each part
   D   = t * t + q01 q10,   G = q00 q11 - q01 q10                   complex, s33
   M_D, M_G = CORDIC magnitudes of D and G                          u34
   r   = 0                           if M_G = 0
       = 2^24 - 1                    if M_D >= M_G > 0
       = floor(2^24 * M_D / M_G)     otherwise
   y   = floor(sqrt(r))                                             u12, sin(theta/2)
   y2  = (y * y) >> 12,   y3 = (y2 * y) >> 12
   w   = y + ((y3 * 683) >> 12)                                     arcsin, 1/4096 rad
   DGD = (w * 1304 + 2048) >> 12                                    1/1024 symbol

``t * t`` is ``(tI^2 - tQ^2) + j 2 tI tQ``. ``D / G`` is ``sin^2`` of half the
angle ``theta`` between the eigenvalues of ``Q``, and ``DGD = 2 theta /
pi`` symbols. The two-term arcsine reads 0.17% low at 0.5 symbol of DGD and
2.5% low at one symbol, and the reading is unambiguous up to two symbols.

**Schedule.** The engine starts in a clock ``s`` in which it is idle and
``det_start`` is high, and latches the tap bus of that clock. The sums take
one tap position per clock in clocks ``s`` to ``s + 14``, tap 0 from the
bus itself and the others from the latched set. The delay is on the
engine's output from clock ``s + 36`` and the DGD from ``s + 82``, each with
a done pulse in that clock, and the engine is idle again from the clock of
the done pulse. A start while the engine is busy is ignored, and an abort
returns it to idle without a result. Every stage is one multiply of at most
16 by 16 bits, one add, or one step of the CORDIC, the division or the
square root, which take one bit or iteration per clock. The sums of ``W(0)`` are taken in the same clocks as ``A`` and ``B``,
and the scaling, the determinant and the CORDIC of ``d0`` run beside those
of ``d+`` and ``d-`` in a third CORDIC. ``b`` is on the engine's output
with the delay from clock ``s + 36``, with the same done pulse, so the
schedule does not change. The last stage adds ``z+``, ``z-`` and ``-2 z0``
in 16 bits. ``W(0)`` belongs to the delay path, and the engine built with
its DGD stage for dt_ctl has none.

**The delay on the bus.** dt_eqa starts its engine on dt_fsync's training
word, in a clock with ``fsync_valid``, the tag's valid bit, a tag word
index of 0, ``ctl_eq_init`` low and the reload hold at 0. ``ctl_eq_init``
aborts it. The reload hold is loaded with ``16384 / P`` (16,384 symbols,
four DD time constants at ``mu`` 6) at a singular firing, counts down by one
every clock and is cleared by reset and ``ctl_eq_init``. It keeps the delay
of a Y row that is still converging out of the timestamp, because the
reloaded row is the time reverse of the X row (section 4.7.8). The unit
keeps ``D_now``, the delay of the taps on ``eqa_taps`` in the same clock,
and a move sum ``S_mv``. With ``step(k)`` = -512 for a recentering move or a
row move applied at clock ``k`` in direction 1, +512 for either in direction
0 and 0 in a clock without a move (section 4.7.9), at the end of every clock
``k``:

.. code-block:: none

   reset or ctl_eq_init:     D_now <- 0,  S_mv <- 0
   engine starts at k:       S_mv  <- step(k)
   otherwise:                S_mv  <- S_mv + step(k)
   delay ready at k:         D_now <- R + step(k)
   otherwise:                D_now <- D_now + step(k)

   R = E + S_mv                                 run started with eqa_reload 1
     = D_now + wrap(E + S_mv - D_now)           run started with eqa_reload 0
   wrap(x) = ((x + 1024) mod 2048) - 1024       the low 11 bits of x, signed

``D_now`` and ``S_mv`` are 16-bit two's complement values and wrap modulo
``2^16``. ``E`` reads the delay modulo two symbols, so a result alone is
right only for a pair within one symbol of the centre tap. A row move can
leave the pair up to 2.75 samples from the centre tap (section 4.7.9), and
the recentering moves that bring it back can come after the next training.
A run that starts while the delay follows the taps (``eqa_reload`` 0) is
therefore unwrapped against the tracked delay. ``D_now`` in the ready
clock is the delay of the latched taps plus ``S_mv``, so ``R`` is the
value of ``E + S_mv + 2048 n`` (``n`` an integer) nearest to it, and the
drift of the taps over one superframe must stay below one symbol. A run
that starts with ``eqa_reload`` 1, the first after reset, a ``ctl_eq_init``
or a firing, takes ``E`` as it is, because ``D_now`` then does not describe
the latched taps. For a lag-0 X row with a quarter of the tap energy at
+2.2 samples and a Y row moved up from +0.2 samples, the moved pair reads
``E = -919`` and ``R = 1129`` against a true 1126 (``make test``,
``test_eq_unit.py::test_delay_follows_row_move_past_one_symbol``). ``eqa_delay`` at clock ``k`` is ``D_now`` at clock ``k - 17``, so it belongs
to the same tap set as ``eqa_centroid`` at ``k``, and reset sets the delay
line to 0. A move steps the delay in the same clock as the taps, and a move
during the engine's run is added to its result. At a recentering move
``tr_phase`` steps with it, so their difference does not jump. A row move
shifts one row by a whole symbol and the phase of ``det W(f)`` by one symbol
of slope, half of which is the step of 512, and ``tr_phase`` does not step
(section 4.8.7). A singular
reinitialization changes the Y taps without a step, and the delay keeps its
value until the first training after the reload hold. ``eqa_reload`` is 1
from reset, from the clock after a ``ctl_eq_init`` and from the clock after
a singular firing until the clock after the engine next starts. A firing in
the clock of a start keeps it at 1. While it is 1, dt_fsync asks for no row
move and dt_eqa drops one (sections 4.8.6 and 4.7.9). After a firing,
``D_now`` describes the taps before it, so a step added to it would not
describe the taps on the bus. After a ``ctl_eq_init``, a lag check that is
still in flight was measured on the taps that the spike replaced, and a
move would shift a row of the new start. A training word that reaches
dt_fsync's output within ``DT_LAT_MIMO + DT_LAT_FSYNC - 1`` (4) clocks
after the pulse was filtered in dt_mimo with the replaced taps, so a start
on it leaves ``eqa_reload`` at 1. Between trainings ``eqa_delay`` holds the
delay of the last training word's taps plus the moves since. The result of
a training reaches ``D_now`` 37 clocks after the training word's start
clock, and ``eqa_delay`` 17 clocks later, so the timestamp's average over a
superframe (section 4.8.7) takes its first 40 words from the training
before the one that opened it and the rest from the one that opened it.

**The valid bit of the delay.** ``eqa_delay`` describes the taps in use
only once the engine has measured them. A replacement of the taps, which is
reset, ``ctl_eq_init``, a singular firing (section 4.7.8) or a row move
(section 4.7.9), leaves the delay of the replaced taps on the bus or steps
it by a figure that holds only while the delay follows the taps.
``eqa_delay_valid`` is therefore low from every replacement until
``eqa_delay`` carries the result of a run that started on a training
filtered with the new taps. A recentering move is not a replacement,
because ``tr_phase`` steps with it (section 4.8.7).

The unit keeps ``V_now``, the valid bit of ``D_now``, a bit ``ok`` for the
run in progress and a wait count ``w`` of 3 bits. A replacement at clock
``k`` is a ``ctl_eq_init`` or a firing at ``k``, or a row move applied at the
end of ``k``. At the end of every clock ``k``, with the first line that
applies taking precedence:

.. code-block:: none

   reset:                       V_now <- 0,  ok <- 0,  w <- 0
   replacement at k:            V_now <- 0,  ok <- 0,  w <- 4
   otherwise:                   w <- max(w - 1, 0), and
     engine starts at k:        ok    <- (w = 0)
     delay ready at k:          V_now <- ok

``eqa_delay_valid`` at clock ``k`` is ``V_now`` at clock ``k - 17``, so it
describes ``eqa_delay`` in the same clock, and reset sets it to 0. The wait
count is ``DT_LAT_MIMO + DT_LAT_FSYNC - 1``. A training word on dt_fsync's
output at ``s`` met the taps of ``eqa_taps`` at ``s - 4`` in dt_mimo's
multiply, so a start within 4 clocks after a ``ctl_eq_init`` or a row move
is on a word filtered with the replaced taps and does not count. After a
firing the new Y taps are on ``eqa_taps`` one clock later, and the reload
hold keeps every start out for ``16384 / P`` clocks. A replacement at the
clock of a start, during the run or at its ready clock clears ``ok``, so
the result is not taken as valid, although ``D_now`` takes it as before. A
result therefore sets the bit only when no replacement fell from 4 clocks
before its start to its ready clock, 41 clocks in all.

From a replacement at ``c`` the bit is low on the bus from ``c + 18``. It
rises 55 clocks after the first training that is on dt_fsync's input at
``c + 4`` or later (``c + 16384 / P`` or later after a firing). It can
rise only in a clock in which ``eqa_delay`` takes a result. dt_fsync takes
a timestamp only while the bit is high (section 4.8.7), so after a firing
the timestamps stop until the engine has measured the reloaded row. With
the product's frame two or three trainings then give no timestamp, because
the reload hold of 16,384 symbols is two superframes.

**The curvature on the bus.** One training's ``b`` is too noisy for the
timestamp, because dt_fsync scales it by half the carrier frequency while
the noise of ``b`` does not depend on the residual CD. The residual CD is
static in lock, so the unit filters ``b`` over the trainings and publishes
the filtered value. The filter state ``C_acc`` is a 21-bit two's complement
value in 1/(32*65536) turn, and ``n`` counts the results taken since the
filter was cleared, saturating at 31. A restart is reset, ``ctl_eq_init``
or a singular firing. A result is taken only if ``eqa_reload`` is low in its
ready clock. With such a result ready at clock ``k``, at the end of the
clocks given:

.. code-block:: none

   restart:               C_acc <- 0,  n <- 0,  eqa_curv <- 0,  eqa_curv_valid <- 0
   delay ready at k:      C_dif <- 32*b - C_acc                        s21, mod 2^21
                          C_sh  <- min(floor(log2(n + 1)), 5)
   k + 1:                 C_acc <- C_acc + (C_dif >>> C_sh)             s21, mod 2^21
                          n     <- min(n + 1, 31)
   k + 2:                 eqa_curv <- (C_acc + 16) >>> 5                s16, mod 2^16
                          eqa_curv_valid <- 1

The first result after a clear has ``C_sh = 0`` and loads ``32*b``
directly. The shift then grows as the count passes 1, 3, 7, 15 and 31, so
the gain stays within a factor of two of ``1/(n + 1)`` and the start
approximates a running mean. From the 32nd result on, the filter is a
first-order average with a gain of 1/32, whose time constant is 32
trainings (10.2 us at 25.6 GBd), and the standard deviation of
``eqa_curv`` is 0.126 of that of one training's ``b``. All three steps work
modulo their widths, so a ``b`` that wraps at ±32,768 is followed through
the wrap. A restart in clock ``k``, ``k + 1`` or ``k + 2`` takes precedence
and cancels the steps still pending. ``eqa_curv``
changes 3 clocks after the delay's done pulse, and dt_fsync reads it only
at a training word, where it holds the results up to that of the training
one superframe earlier. The result is ready 38 clocks after that training
reached dt_fsync and ``eqa_curv`` 41 clocks after it, so trainings must be
at least 41 clocks apart (128 at ``P = 64``).

A singular firing restarts the filter because the taps that it replaces
have both rows on one polarization, or nearly so. Their ``det W`` is close
to zero and their ``b`` is noise over the whole turn, which a filter with a
gain of 1/8 to 1/32 would carry into the timestamp for tens of superframes.
``eqa_reload`` clears only at a start on a training filtered with the taps
in use (more than 4 clocks after a ``ctl_eq_init``, and after the reload
hold of a firing), and a restart sets it again. A run that was in flight at a
restart, or that started on a training filtered with the replaced taps, is
therefore not taken. After a firing ``eqa_curv_valid`` is low from the next
clock to 39 clocks after the first start after the reload hold. That
training is withheld from the timestamp by ``eqa_delay_valid`` in any case.
The restart also withholds a training that reaches dt_fsync's timestamp
stage in the 3 clocks after the firing, because it was filtered with the
replaced taps (section 4.8.7).

A recentering move or a row move does not restart the filter and does not
step it. Either delays whole rows by whole samples, which multiplies ``det
W(f)`` by a phase linear in ``f``. The twiddles of ``+f`` and ``-f`` are
conjugate and ``W(0)`` sums the taps, so the phase cancels in ``z+ + z- -
2 z0``. Only the one or two taps that leave the span at the far end change
``b``, and they lie away from the centre of the row's energy (section
4.7.9). The CD bank changes ``ctl_cd_applied`` only in CD_LOAD, which
follows the ``ctl_eq_init`` of FLUSH (section 4.12.3), so a new applied CD
always restarts the filter. dt_fsync takes no timestamp while
``eqa_curv_valid`` is low (section 4.8.7).

The engine was checked against the channel in ``make test``
(``test_ctl_dgd_unit.py::test_engine_against_channel``) on taps converged by
the floating-point equalizer model (CMA, then DD with the out-of-band leak,
DP-QPSK at Es/N0 10 dB, ``P = 64``) through the emulator's PMD and PDL
model. The true delay is the mean arrival of the two principal states. The
results are given in the following table, in 1/64 symbol for the delays.
The test predates ``W(0)`` and has no case with residual CD, so ``b`` has
not been run on adapted taps.

========= ======== ========== ================ =================== ============
DGD       PDL      delay      engine delay     centroid error      DGD read,
                              error                                truth /1024
========= ======== ========== ================ =================== ============
0 ps      0 dB     +0.10      -0.60            +0.00               23, 0
5 ps      0 dB     0          -0.50            -0.07               136, 131
10 ps     0 dB     0          -0.44            -0.10               265, 262
15 ps     0 dB     0          -0.44            -0.17               405, 393
15 ps     3 dB     0          -0.06            -2.13               397, 393
15 ps     6 dB     0          +0.50            -3.87               400, 393
15 ps     6 dB     +0.30      -0.05            -3.15               409, 393
20 ps     6 dB     -0.20      +0.39            -4.85               526, 524
30 ps     3 dB     0          -0.19            -3.85               792, 786
========= ======== ========== ================ =================== ============

The engine's delay stays within 0.60/64 symbol of the truth at every PDL,
where the centroid is off by up to 4.85/64. The DGD reads within 3% plus
51/1024 symbol (2 ps) of the channel, the accuracy that the test holds it
to, and the floor at zero DGD comes from the noise on the taps.

4.7.12 Measured results
~~~~~~~~~~~~~~~~~~~~~~~

The loop latency is measured at the ports of the unit harness by the unit
tests ``test_loop_latency`` (CMA and RDE) and ``test_dd_loop_latency`` (DD)
of ``test_eq_unit.py``. A single nonzero word is sent into an otherwise zero
stream, and in DD mode the decision errors of the blocks of one average are
placed on ``cpr_dec_err`` at their S1 clocks, as dt_cpr delivers them, with
``cpr_eq_valid`` high in those clocks only, so that no other block leaks the
taps and an average of 3 blocks completes. The latency is counted from the last
word of the average that contains it to the first change of ``eqa_taps``,
and the expected value comes from the model. ``make test`` runs ``P = 8``,
and ``make sweep`` adds ``P = 16`` and the product size ``P = 64``, each in a
harness of its own size. The results are given in the following table for
averages of 1 and 3 blocks, which gave the same figure.

====== ========= ========= ======== ========
P      mode      target    measured limit
====== ========= ========= ======== ========
8      CMA       make test 24       24
8      RDE       make test 24       24
8      DD        make test 24       24
16     CMA       sweep     23       24
16     RDE       sweep     23       24
16     DD        sweep     23       24
64     CMA       sweep     23       24
64     RDE       sweep     23       24
64     DD        sweep     23       24
====== ========= ========= ======== ========

The DD leak is checked by ``test_dd_leak`` of ``test_eq_unit.py`` in ``make
test``. Random internal taps are loaded at reset release and the gradients
are zero, so that only the leak moves the taps through a run of CMA, DD
(with a hold, blocks without ``cpr_eq_valid`` and two-block averages) and
RDE. A second DD stretch then feeds a constant sample and a constant
decision error, so that every update adds a known step to the X row, which
drives parts near both rails past them. The bus taps must follow the rule
of section 4.7.5 (step, then the out-of-band leak from the taps of the clock
before, then one saturation), written in the test, in every clock.
``test_dd_leak_against_model`` checks the same run against the model.

The RDE amplitude is measured by two unit tests of ``test_eq_unit.py`` in
``make test``. ``test_rde_stable_gain`` applies the model's RDE error to
16QAM with Gaussian noise at a fixed gain and finds the gain at which the
mean of ``Re(e * conj(y))`` changes sign. ``test_rde_holds_amplitude`` runs
the unit harness at ``P = 8`` on a mixed 16QAM input at Es/N0 = 12.7 dB,
with CMA for 2,000 words and RDE for 10,000, and takes the output gain as
the RMS of ``mimo_x`` over the RMS of the noisy grid at ``L = 35``. dt_cpr
locks from 0.88 to 1.05 of the grid. The results are given in the following
table.

====================== ============= ================================== =============
test                   Es/N0         measured gain                      window
====================== ============= ================================== =============
stable gain            11.5 dB       0.925                              0.88 to 1.05
stable gain            12.7 dB       0.949                              0.88 to 1.05
stable gain            16.0 dB       0.989                              0.88 to 1.05
harness, RDE run       12.7 dB       0.916 to 0.933, last window 0.925  0.88 to 1.05
====================== ============= ================================== =============
