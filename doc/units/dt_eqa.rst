4.7 dt_eqa
----------

4.7.1 Design
~~~~~~~~~~~~

dt_eqa adapts the 60 complex taps of dt_mimo. It computes an error per output
symbol, multiplies it by the conjugate of the input samples that produced the
symbol, sums the products over the block of ``P`` symbols, averages over 1 to
8 blocks and then updates the taps once. The taps are held inside at 22 bits
and leave on ``eqa_taps`` rounded to the 12-bit format of section 4.6.2. The
unit also reports the tap-energy centroid and the mean error power.

The error in this release is the constant-modulus (CMA) error or its
radius-directed (RDE) form for 16QAM. Singularity is detected and the Y
filters are then reinitialized, and the taps are recentered together with
dt_tr's sampling phase. The decision-directed error is not built yet. Its
inputs are connected but unused.

The ports are listed in the following table.

=============== ===== ================= ======================================
port            dir   width             function
=============== ===== ================= ======================================
clk             in    1                 clock
rst_n           in    1                 asynchronous reset, active low
tr_valid        in    1                 dt_tr output word valid
tr_x, tr_y      in    DT_SMP_BUS_W      dt_tr output samples
mimo_valid      in    1                 dt_mimo output word valid
mimo_x, mimo_y  in    DT_SYM_BUS_W      dt_mimo output symbols
fsync_valid     in    1                 unused in this release
fsync_tag       in    DT_TAG_W          unused in this release
fsync_swap      in    1                 unused in this release
fsync_conj      in    1                 unused in this release
foe_phasor      in    DT_PHASOR_BUS_W   unused in this release
cpr_eq_valid    in    1                 unused in this release
cpr_test_phase  in    DT_TPI_BUS_W      unused in this release
cpr_dec_err     in    DT_DERR_BUS_W     unused in this release
tr_shift_ack    in    1                 dt_tr's first word with the new phase
ctl_eq_mode     in    2                 0 hold, 1 CMA, 2 RDE, 3 DD
ctl_eq_mu       in    4                 step exponent
ctl_eq_avg      in    3                 blocks per average minus one
ctl_eq_cma_r2   in    16                CMA radius squared, symbol LSB squared
ctl_eq_init     in    1                 pulse, reload the center spike
eqa_taps        out   DT_TAPS_BUS_W     taps to dt_mimo
eqa_shift_req   out   1                 recentering request, one clock
eqa_shift_dir   out   1                 request direction, section 4.7.9
eqa_centroid    out   DT_CENT_W         tap-energy centroid, 1/1024 symbol
eqa_singular    out   1                 pulse, Y filters reinitialized
eqa_err_power   out   16                mean error power, symbol LSB squared
=============== ===== ================= ======================================

Mode 3 (DD) behaves exactly as mode 0 (hold) in this release.

4.7.2 CMA and RDE error
~~~~~~~~~~~~~~~~~~~~~~~

For every symbol ``y`` of ``mimo_x`` and ``mimo_y`` (integer parts ``yI``,
``yQ`` in the symbol LSB) the error is

.. code-block:: none

   p = yI^2 + yQ^2                          u20
   d = T - p                                s21
   f = y * d  (both parts)                  s30
   e = sat10((f + 2^13) >>> 14)             s10 per part

In CMA mode, and in every mode other than RDE, the target ``T`` is ``R2 =
ctl_eq_cma_r2`` (u16). ``R2`` is in units of the symbol LSB squared, so a
constellation whose ``E|y|^4 / E|y|^2`` is 16,384 (radius 128 LSB) needs
``ctl_eq_cma_r2 = 16384``. The shift by 14 scales the error so that it is in
the symbol LSB when ``|y|^2`` is near ``2^14``. ``ctl_eq_cma_r2`` and
``ctl_eq_mode`` are sampled in the clock that forms ``d``. The error is
computed for every valid word, whatever the mode.

In RDE mode (``ctl_eq_mode = 2``) the target is the 16QAM ring nearest to
``p``. The rings lie at 0.2, 1.0 and 1.8 times the mean symbol power, which
is ``R2 / 1.32`` for 16QAM, so every ring and threshold is a fixed fraction
of ``R2``. The constants are given in the following table, each
``round(65536 * k / 33)``.

============ ===== ======= =====================================
quantity     k     K       use
============ ===== ======= =====================================
ring 1       5     9930    ``T`` when ``p < thr12``
ring 2       25    49648   ``T`` when ``thr12 <= p < thr23``
ring 3       45    89367   ``T`` when ``p >= thr23``
thr12        15    29789   threshold between rings 1 and 2
thr23        35    69508   threshold between rings 2 and 3
============ ===== ======= =====================================

Each value is ``(ctl_eq_cma_r2 * K) >> 16`` (u17), registered from
``ctl_eq_cma_r2`` one clock before the clock that forms ``d``.

4.7.3 Gradient
~~~~~~~~~~~~~~

The input samples of a word are those that dt_tr delivered with it, delayed
in a 1R1W RAM (``dt_ram_1r1w``) of 32 words of ``2 * 2P * 20`` bits. A history
register after the RAM read port holds the last 13 samples of each
polarization, which provide the samples with negative index exactly as in
dt_mimo. It is cleared by reset and advances with each valid word read.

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

4.7.4 Averaging and update
~~~~~~~~~~~~~~~~~~~~~~~~~~

An average spans ``N = ctl_eq_avg + 1`` blocks. ``ctl_eq_avg`` and
``ctl_eq_mu`` are sampled when the first block of an average reaches the
average stage, and they hold for the rest of that average. The block
gradients are summed without division. The sum ``S`` starts from the
rounding constant ``2^(mu-1)`` (0 when ``mu = 0``), so that the final shift
rounds half up, and holds ``24 + log2(P)`` bits (30 at ``P = 64``).

.. code-block:: none

   S      = 2^(mu-1) + sum of the N block gradients
   h_int <- sat22(h_int + (S >>> mu))

The internal tap ``h_int`` is s22.20 per part, so 1.0 is ``2^20``. With the
symbols and samples near 128 LSB (unit power), the step on the normalized
gradient summed over a block is ``2^-(mu + 6)`` per block sum. The step is
not divided by ``N``, so the effective step on the mean gradient is ``N``
times larger, and ``mu`` should be raised by about ``log2(N)`` when ``N``
grows. Every filter, tap and part updates at the same clock.

The tap bus is taken from the internal taps one clock later as

.. code-block:: none

   eqa_taps part = sat12((h_int + 2^9) >>> 10)

A block takes part in an average only if ``ctl_eq_mode`` is 1 or 2 in the
clock that the block's error enters the select stage, and if it is not in
the window after a recentering move (section 4.7.9). A valid block that does
not take part discards any partial average, so the next adapting block
starts a new one. Words with ``mimo_valid`` low are not blocks and change
nothing.

4.7.5 Error power
~~~~~~~~~~~~~~~~~

For each adapting block the error energy ``B`` is the sum of ``eI^2 + eQ^2``
over the ``2P`` errors of both polarizations, and ``A`` is the sum of ``B``
over the blocks of the average. When the average completes,

.. code-block:: none

   eqa_err_power = min(65535, (A * RECIP[N-1]) >> (17 + log2(P)))

where ``RECIP[k] = round(65536 / (k + 1))`` for ``k = 0 .. 7``, which gives
65536, 32768, 21845, 16384, 13107, 10923, 9362 and 8192. The result is the
mean ``|e|^2`` per symbol in units of the symbol LSB squared, truncated and
saturated. It changes at the same clock as the taps of that update and holds
in between. Reset sets it to 0.

4.7.6 Pipeline and loop latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CMA and RDE errors follow the stage plan laid out for the
decision-directed error, whose select stage is 10 clocks after dt_mimo's
output. The blind error is computed in those clocks and waits in a RAM of 8
words until the select stage. The stages of word ``w`` are listed in the
following table, with ``t`` the clock at which ``w`` is on ``tr_x`` with
``tr_valid``.

======= ========= ==========================================================
clock   stage     action
======= ========= ==========================================================
t       write     ``tr_x``, ``tr_y`` written to the sample RAM
t+4     C1        ``p`` from ``mimo_x``, ``mimo_y``
t+5     C2        ``d``
t+6     C3        ``f``
t+7     C4        ``e``, written to the error RAM at t+8
t+14    S1        select (reads the error RAM), mode sampled
t+15    S2        rotate back, first clock (CMA passes), ``|e|^2``
t+16    S3        rotate back, second clock (CMA passes), ``B``
t+17    S4        error times conjugate input (sample RAM read data)
t+18    S5        block sum, groups of up to 8 symbols
t+19    S6        block sum, total ``G``
t+20    S7        average, ``S`` and ``A``
t+21    S8        ``h_int`` update, ``A * RECIP``
t+22    S9        tap bus rounding, ``eqa_err_power``
t+23              updated taps on ``eqa_taps``
======= ========= ==========================================================

The loop latency, from the clock a block is at dt_mimo's input to the first
clock its update is on ``eqa_taps`` and in use by dt_mimo's multiply, is
``DT_EQA_LOOP = 23`` clocks with averaging over one block, within
``DT_EQ_LOOP_MAX = 24``. In words without gaps, the update from word ``w``
is first used for word ``w + 22``. With ``N`` blocks the update follows the
last block of the average by the same 23 clocks.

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
when both outputs lock to the same polarization. The unit compares them
every clock on the 12-bit bus taps:

.. code-block:: none

   E_X = sum_m |h_xx[m]|^2 + |h_xy[m]|^2                          u28
   E_Y = sum_m |h_yx[m]|^2 + |h_yy[m]|^2                          u28
   C   = sum_m h_xx[m] * conj(h_yx[m]) + h_xy[m] * conj(h_yy[m])  s29 per part
   ex  = E_X >> 12,  ey = E_Y >> 12                               u16
   cr  = Re(C) >>> 12,  ci = Im(C) >>> 12                         s17
   singular = 4 * (cr^2 + ci^2) > 3 * ex * ey

This is a squared normalized correlation above 3/4, compared without
division. The flag for the taps on ``eqa_taps`` at clock ``c`` is ready at
clock ``c + 4``. It fires at that clock when ``ctl_eq_mode`` is 1 or 2,
``ctl_eq_init`` is low and the hold-off count is 0.

When it fires at clock ``k``, the internal Y taps are loaded at the end of
``k`` from the internal X taps as their time-reversed conjugate orthogonal
pair:

.. code-block:: none

   h_yx[m] <- -conj(h_xy[14 - m])
   h_yy[m] <-  conj(h_xx[14 - m])

A negation saturates, so ``-2^21`` becomes ``2^21 - 1``. The X taps keep
their values. The firing discards the partial average and the blocks in S1
to S8, exactly as ``ctl_eq_init`` does (section 4.7.10), so no update is
applied at ``k``. ``eqa_singular`` is high for the one clock ``k + 1``, and
the new Y taps are on ``eqa_taps`` from ``k + 2``. A hold-off count is
loaded with 63 at ``k`` and counts down by one every clock, and the detector
cannot fire again until it is 0. Reset and ``ctl_eq_init`` clear the count
and the flag pipeline.

4.7.9 Recentering
~~~~~~~~~~~~~~~~~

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

dt_mimo filters the acknowledged word with the moved taps against the last
samples of the word before it, which dt_tr did not move. The first symbols
of that word whose filter span reaches into the previous word, up to 7, are
therefore filtered across a one-sample seam. In modes 1 and 2 this costs
nothing, because those symbols are not decided. In mode 3 they can be in
error, once per move. Moves are rare in lock, because the timing loop holds
the sampling phase and only a change of the channel's delay spread moves
the centroid.

4.7.10 Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset and a ``ctl_eq_init`` pulse load the center spike, ``h_xx[7] =
h_yy[7] = 1.0`` with every other tap 0, into ``h_int`` and ``eqa_taps`` at the
same edge, so the spike is on ``eqa_taps`` in the clock after the pulse. A
pulse at clock ``c`` also discards the partial average and every block whose
S1 clock is ``c`` or earlier and whose S8 clock is ``c`` or later, so none of
these blocks changes the taps or ``eqa_err_power``. A block whose S8 clock was
before ``c`` still sets ``eqa_err_power`` in its S9 clock, although its taps
are overwritten by the spike. Blocks that reach S1 after ``c`` are used
normally. The error and sample RAMs are not cleared, and their read pointers
follow the writes. Reset alone clears the two history registers, the valid
chains and ``eqa_err_power``.

4.7.11 Measured results
~~~~~~~~~~~~~~~~~~~~~~~

The loop latency is measured at the ports by ``make test`` (unit test
``test_eq_unit.py``, ``P = 8``). A single nonzero word is sent into an
otherwise zero stream with CMA running, and the latency is counted from the
last word of the average that contains it to the first change of
``eqa_taps``. The results are given in the following table.

================== ========= ========
average            measured  limit
================== ========= ========
1 block            23        24
3 blocks           23        24
================== ========= ========
