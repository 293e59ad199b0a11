4.9 dt_foe
----------

4.9.1 Design
~~~~~~~~~~~~

dt_foe removes the carrier frequency offset. An NCO with a 24-bit phase
accumulator turns every lane of the word by its own phase, and the
frequency word comes from a coarse estimate made on the training sequence.
The estimate is the angle of the summed differential products of the
training symbols with the known training removed. A sequential CORDIC takes
that angle once per superframe, and the angle in turns per symbol is the NCO
word itself, so no conversion multiply is needed. The unambiguous range is
half a turn per symbol (±12.8 GHz at 25.6 GBd), well beyond the ±2.5 GHz
that the receiver must pull in.

A fine pilot-aided loop then refines the frequency. It measures the phase
step between consecutive pilot errors from dt_cpr, over every pilot of a
word, and steers the frequency word through a proportional and integral
filter with an acquisition gear and a tracking gear. The loop works on the phase
step rather than on the pilot phase itself, because after CMA the two
polarizations carry unrelated static phases and a common phase error of
both could cancel. The carrier phase is left to dt_cpr.

4.9.2 Ports
~~~~~~~~~~~

The ports are listed in the following table.

================== ===== ================= ====================================
port               dir   width             function
================== ===== ================= ====================================
clk                in    1                 clock
rst_n              in    1                 asynchronous reset, active low
fsync_valid        in    1                 input word valid
fsync_x, fsync_y   in    DT_SYM_BUS_W      input symbols
fsync_tag          in    DT_TAG_W          input tag
cpr_pilot_valid    in    1                 pilot error valid
cpr_pilot_err      in    DT_PERR_BUS_W     pilot error per polarization
fsync_lagged       in    1                 training lagged, estimate discarded
ctl_foe_en         in    1                 coarse estimate and NCO enable
ctl_foe_pll_en     in    1                 fine loop enable
ctl_foe_kp         in    4                 proportional shift
ctl_foe_ki         in    4                 integral shift
foe_valid          out   1                 output word valid
foe_x, foe_y       out   DT_SYM_BUS_W      derotated symbols
foe_tag            out   DT_TAG_W          output tag
foe_phasor         out   DT_PHASOR_BUS_W   phasor of each lane of the output word
foe_nco_freq       out   DT_NCO_W          frequency word ``F``
foe_coarse_done    out   1                 one clock, an estimate was loaded
foe_lock           out   1                 coarse frequency lock
================== ===== ================= ====================================

4.9.3 NCO and rotator
~~~~~~~~~~~~~~~~~~~~~

``F`` on ``foe_nco_freq`` is a signed 24-bit word in turns per symbol times
2^24. It is the frequency removed, so a positive ``F`` means the signal
carrier lies above the local oscillator, and 2^24 corresponds to 25.6 GHz.

The phase ``Phi_w`` of lane 0 of the ``w``-th valid word after reset, and the
frequency ``F_w`` used for that word, follow

``Phi_0 = 0``, ``Phi_(w+1) = (Phi_w + P * F_w) mod 2^24``

``theta_(w,i) = (Phi_w + i * F_w) mod 2^24`` for lane ``i``

where ``F_w`` is the value of ``foe_nco_freq`` two clocks before word ``w``
is presented at the input. A change of ``F`` is therefore phase-continuous.
The lane phases are formed in the clock before the word arrives and looked
up while the word is registered, so the data sees only the multiply.

The phasor of a lane uses the top 10 bits, ``p = theta[23:14]``, split into
the quarter ``h = p[9:8]`` and the index ``k = p[7:0]``. The quarter-wave
table has 256 entries of 9 bits,

``T[k] = round(511 * cos(2*pi*(k + 0.5) / 1024))``

which run from 511 down to 2. It is sampled at the middle of each step, so
truncating ``theta`` rounds the phase to the nearest table point. Cosine
``Cs`` and sine ``Sn`` of ``theta`` are given in the following table, with
``k' = 255 - k``.

===== ============ ============
h     Cs           Sn
===== ============ ============
0     ``T[k]``     ``T[k']``
1     ``-T[k']``   ``T[k]``
2     ``-T[k]``    ``-T[k']``
3     ``T[k']``    ``-T[k]``
===== ============ ============

The table is in ``rtl/units/dt_foe_sincos_rom.v``, written by
``rtl/units/dt_foe_sincos_gen.py``. The applied phasor is
``e = Cs - j*Sn``, which turns the lane by ``-theta``. Both polarizations of a
lane use the same phasor. For a symbol ``r = rI + j*rQ`` the output is

``yI = sat10((rI*eI - rQ*eQ + 256) >>> 9)``

``yQ = sat10((rI*eQ + rQ*eI + 256) >>> 9)``

with ``eI = Cs`` and ``eQ = -Sn``. The products are exact (19 bits) and the
sum before the shift fits 21 bits. The gain is 511/512.

``foe_phasor`` carries ``e`` of lane ``i`` as element ``i``, ``{eQ, eI}`` of
10 bits each, for the word on ``foe_x`` and ``foe_y`` in the same clock.

4.9.4 Coarse estimate
~~~~~~~~~~~~~~~~~~~~~

The estimate is made on dt_foe's input, before the rotator, so it measures
the whole offset. It runs on every training while ``ctl_foe_en`` is 1. A
training begins with an input word whose tag is valid with word index 0 and
covers that word and the next ``D`` valid words, with
``D = ceil((TRAIN_LEN - 1) / P)``. Lane ``i`` of the word with index ``k``
and start lane ``L`` holds training symbol ``n = P*k + i - L``. If the tag
of any of these words is not valid, the training is dropped.

Every symbol part is first reduced to 7 bits by ``r' = r >>> 3``. For each
polarization and each ``n = 1 .. TRAIN_LEN-1`` the differential product is

``dI = I'[n]*I'[n-1] + Q'[n]*Q'[n-1]``

``dQ = Q'[n]*I'[n-1] - I'[n]*Q'[n-1]``

which is exact in 15 bits. ``r[n-1]`` is the symbol in the lane below, or
lane ``P-1`` of the previous valid word for lane 0. The known training is
removed by a quarter-turn rotation, ``d * j^(-k_s[n])`` with ``k_s`` of
section 4.8.4 (sequence X for ``fsync_x``, Y for ``fsync_y``):

===== ==============
k     rotated term
===== ==============
0     ``( dI,  dQ)``
1     ``( dQ, -dI)``
2     ``(-dI, -dQ)``
3     ``(-dQ,  dI)``
===== ==============

``z`` is the exact sum of the rotated terms over both polarizations and
``n = 1 .. TRAIN_LEN-1``, which needs ``15 + log2(2*TRAIN_LEN)`` bits (22 for
the product).

**Angle.** ``arg(z)`` is taken by a vectoring CORDIC with ``x`` and ``y`` two
bits wider than ``z`` (24 for the product), which cannot overflow, and a
24-bit angle ``a`` in 2^-24 turn, one iteration per clock:

1. ``x = Re z``, ``y = Im z``, ``a = 0``. If ``x < 0`` the vector is turned
   half a turn, ``x = -Re z``, ``y = -Im z``, ``a = 2^23``.
2. For ``i = 0 .. 19``, with ``d = +1`` if ``y >= 0`` and ``d = -1``
   otherwise: ``x' = x + d*(y >>> i)``, ``y' = y - d*(x >>> i)``,
   ``a' = (a + d*c(i)) mod 2^24``.
3. The estimate ``Fe`` is ``a`` as a signed 24-bit word.

The constants are ``c(i) = round(2^24 * atan(2^-i) / (2*pi))``, given in
the following table.

=== ========= === ========= === ========= === =========
i   c(i)      i   c(i)      i   c(i)      i   c(i)
=== ========= === ========= === ========= === =========
0   2097152   5   83416     10  2608      15  81
1   1238021   6   41718     11  1304      16  41
2   654136    7   20860     12  652       17  20
3   332050    8   10430     13  326       18  10
4   166669    9   5215      14  163       19  5
=== ========= === ========= === ========= === =========

**Loading.** The coarse word ``C`` takes the first estimate loaded after
``ctl_foe_en`` rises directly, ``C = Fe``. Every later superframe is
estimated again. While ``ctl_foe_pll_en`` is 0 the estimate is averaged in
with a weight of 1/4,

``e = (Fe - C) mod 2^24`` as signed 24 bits, ``C = (C + (e >>> 2)) mod 2^24``

and while it is 1 the fine loop owns the frequency and later estimates only
judge ``foe_lock``. ``foe_coarse_done`` is high for one clock, the clock in
which ``foe_nco_freq`` first reflects the estimate. This is 27 clocks after
the last training word was presented at the input when words arrive on
every clock.

**Lagged trainings.** An estimate is discarded when ``fsync_lagged`` is 1 in
the clock in which it is complete, which is the clock after the CORDIC
result, 26 clocks after the training's word with index ``D`` was presented
and one before ``foe_coarse_done`` would rise, whichever state the sequencer
is in. dt_fsync loads ``fsync_lagged`` at the search check of the same
training, and the new value is seen at dt_foe's input ``4 + log2(P)`` clocks
after that word was presented there (dt_fsync, section 4.8.8), at most 10
clocks against the 26 of the estimate. Both count clocks from the same word,
because the search pipeline and the estimator advance on every clock once
the word has entered, so the order holds whatever gaps lie between words.
``fsync_lagged`` is not loaded again before the next training, and
``ctl_fsync_en`` and ``ctl_foe_en`` fall in the same clock (section 4.12.3),
so no clear of ``fsync_lagged`` can let a lagged estimate load. A discarded
estimate is treated as a dropped training. ``C``, the estimate history and
``foe_lock`` keep their values and ``foe_coarse_done`` stays 0. On a
training that one polarization carries a symbol off the other, the known
differences are removed one place off on that polarization, and the estimate
can be hundreds of MHz from the offset. With a training shorter than 64
symbols dt_fsync holds ``fsync_lagged`` at 0 (dt_fsync, section 4.8.5), so
no estimate is discarded.

4.9.5 Fine loop
~~~~~~~~~~~~~~~

The loop runs while ``ctl_foe_en`` and ``ctl_foe_pll_en`` are 1 and an
estimate has been loaded. Otherwise its integral ``G``, its proportional
term ``R`` and the stored pilot error are cleared, so that ``F = C``.

``cpr_pilot_err`` holds ``K = DT_PERR_BUS_W / 40`` slots (two at ``P =
64``, one for ``P <= 32``), and element ``2*k + p`` is the error ``e_(k,p)``
of the ``k``-th pilot of the word on polarization ``p``, 10-bit parts
``{eQ, eI}``. A slot is present when any of its 40 bits is 1. A stored
error ``o_p`` holds the last pilot seen. At every clock with
``cpr_pilot_valid`` high the slots are taken in order ``k = 0 .. K-1``, and
each present slot is compared with the pilot before it, which is the
previous present slot of the word or, for the first, ``o``:

``step_k = sum over p of (eQ_(k,p)*rI_p - eI_(k,p)*rQ_p)``

which is ``Im(sum of e_(k,p) * conj(r_p))`` with ``r`` the pilot before, exact
in 21 bits. The reading of the word is ``eps = sum of step_k`` over the
present slots that have a pilot before them, exact in ``21 + ceil(log2(K +
1))`` bits, and the last present slot is stored as ``o``. The first pilot
after the loop starts has no pilot before it and is only stored, and a word
without such a step gives no update.

Each update uses the shifts of its gear. The first 256 updates after the
loop starts are in the acquisition gear, with ``si = max(ki - 1, 0)`` and
``sp = max(kp - 1, 0)``, and every later update is in the tracking gear, with
``si = ki`` and ``sp = kp``, where ``ki = ctl_foe_ki`` and ``kp =
ctl_foe_kp``. The update count restarts whenever the loop stops. Each
update sets

``G = clamp(G + (eps >>> si), -2^20, 2^20 - 1)``

``R = eps >>> sp``

and the frequency word is ``F = (C + G + R) mod 2^24``. A pilot error
presented at clock ``t`` changes ``foe_nco_freq`` at ``t + 3``. A positive
step means that the signal still turns counter-clockwise after the rotator,
so ``F`` grows. The gain of ``eps`` grows with the square of the pilot
amplitude, so ``kp`` and ``ki`` are set for the equalizer's output level.

dt_cpr reports the training symbols at multiples of ``PILOT_GAP`` as pilot
lanes, so the pilot spacing is constant through the whole stream. The
integral is limited to about ±1.6 GHz, around the coarse word.

**Gains.** The loop is a frequency-locked loop, because each step measures
the frequency error over one pilot spacing ``PILOT_GAP`` (or ``P`` symbols
for ``P > PILOT_GAP`` words with one pilot). The steps of a word add up to
the phase turned over ``S = max(P, PILOT_GAP)`` symbols. With a pilot error
of amplitude ``|e|`` on both polarizations and a frequency error ``dF`` in
NCO units,

``eps = 2*|e|^2 * (S/PILOT_GAP) * sin(2*pi*PILOT_GAP*dF / 2^24)``

At the equalizer's output level (CMA radius 128) a QPSK pilot error has
``|e| = 90``, so a small error gives ``eps = a*dF`` with ``a = 0.39`` at
``P = 64`` and 0.20 at ``P = 16``. A corner pilot of 16QAM at the RDE level
raises ``a`` by about a third. Each update moves ``G`` by ``a * 2^-si`` of
the error, and a frequency change reaches the pilot errors 10 clocks after
the pilot error that caused it (3 clocks to ``foe_nco_freq``, 2 to the
rotator input, 2 through the rotator and 3 through dt_cpr). A first-order
loop with that delay of 10 updates at ``P = 64`` is critically damped at a
step of about 0.033 and unstable above about 0.15.

The reset values ``ki = 4`` and ``kp = 6`` give a tracking step of 0.025
at ``P = 64`` (0.033 for 16QAM), close to critical damping, and 0.012 at
``P = 16``. The acquisition gear doubles the step, to 0.05 at ``P = 64``
(0.066 for 16QAM, still well inside the stable range) and 0.025 at ``P =
16``. The error then falls by ``e`` in about 20 updates at ``P = 64`` and 40
updates (80 clocks) at ``P = 16``, so the 256 updates of the acquisition
gear pull a residual of several tens of MHz after the coarse estimate to
well below 1 MHz within about 600 clocks at ``P = 16``, inside the 3,000
clocks that the acquisition plan gives the fine loop, phase lock and the DD
switch. The tracking gear then halves the loop noise power. The frequency
noise of the loop is about ``sigma * sqrt(g/2)``, with ``sigma`` the noise of
one frequency reading and ``g`` the step, which is below 1 MHz RMS at an
Es/N0 of 10 dB. With two pilots per word at ``P = 64`` each word gives two
readings over half the spacing, which lowers ``sigma`` and doubles the
unambiguous range. The carrier phase noise of a 200 kHz linewidth is white
in frequency and averages out in the loop, and its phase is left to dt_cpr. A
reading is unambiguous while the phase step between pilots stays within
half a turn, which is ±400 MHz for a spacing of 32 symbols, far beyond the
spread of the coarse estimate.

4.9.6 Lock
~~~~~~~~~~

``foe_lock`` is judged at every estimate that is not discarded. It becomes 1 when the estimate
differs from the previous estimate by at most 2^16 (``|(Fe - Fe_prev) mod
2^24| <= 65536``, about 100 MHz) and 0 when it differs by more. The first
estimate after ``ctl_foe_en`` rises sets it to 0. ``foe_lock`` changes in
the clock in which ``foe_coarse_done`` is high. With both polarizations and
63 differential products each, the estimate has a standard deviation of
about 15 MHz at an Es/N0 of 10 dB, from a first-order estimate, so the
tolerance is several standard deviations of the difference of two
estimates.

4.9.7 Latency, enable and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A word presented at clock ``t`` leaves at ``t + 2`` (``DT_LAT_FOE``) with its
tag and valid unchanged. ``ctl_foe_en`` low forces ``F`` to 0, drops a
training in progress and clears the estimate history and ``foe_lock``. The
phase accumulator keeps running and, with ``F = 0``, holds its phase.

The reset values are given in the following table. Reset also clears the
phase accumulator, the lane phases and the estimator. The symbol and phasor
outputs are not reset and are ignored while ``foe_valid`` is 0.

================== =======
signal             reset
================== =======
foe_valid          0
foe_tag            0
foe_nco_freq       0
foe_coarse_done    0
foe_lock           0
================== =======
