4.10 dt_cpr
-----------

4.10.1 Design
~~~~~~~~~~~~~

dt_cpr removes the carrier phase that dt_foe's NCO leaves. Every symbol of
both polarizations gets its own estimate in a quarter turn from a window of
33 symbols centered on it. In QPSK the estimate is the Viterbi-Viterbi angle
of the window sum of fourth powers, and in 16QAM it is the winner of a blind
phase search over 32 test phases. Both estimators run on every word and
``ctl_mod16`` of the word selects one. The estimate and the decision error of
the symbol turned back by it go to dt_eqa seven clocks after the word enters
for ``P >= 16`` (section 4.10.11), before the quadrant is known. Both constellations are
symmetric under a quarter turn, so the decision error does not depend on the
quadrant, except for a part of the turned symbol that is exactly 0 (section
4.10.6).

The output path then unwraps the estimates into a quadrant count with a
parallel prefix sum across the ``P`` lanes, which equals the sequential
unwrap because the carry from the previous word enters the same sum. At
pilots the two polarizations decide their quadrant jointly, and a correction
is applied once the next pilot confirms it. dt_fsync's quadrant is added once
at acquisition.

Symbol ``n`` below counts the symbols of one polarization in stream order,
lane by lane and word by word, over the words presented at consecutive clocks.
A word with ``foe_valid`` low still takes its place in the stream.
``ctl_cpr_en``, ``ctl_mod16`` and ``ctl_eq_dd_level`` are sampled with the
word on ``foe_x`` and travel with it.

4.10.2 Ports
~~~~~~~~~~~~

The ports are listed in the following table.

================ ===== ================ ==========================================
port             dir   width            function
================ ===== ================ ==========================================
clk              in    1                clock
rst_n            in    1                asynchronous reset, active low
foe_valid        in    1                input word valid
foe_x, foe_y     in    DT_SYM_BUS_W     symbols, ``P`` x {Q, I} of 10 bits
foe_tag          in    DT_TAG_W         frame tag of the input word
fsync_quad       in    4                initial quadrant, X in [1:0], Y in [3:2]
fsync_quad_valid in    1                ``fsync_quad`` is valid (one clock)
ctl_mod16        in    1                16QAM mode, blind phase search
ctl_cpr_en       in    1                phase recovery enable
ctl_eq_dd_level  in    8                decision level ``L``, symbol LSB
cpr_valid        out   1                output word valid
cpr_x, cpr_y     out   DT_SYM_BUS_W     symbols after phase recovery
cpr_tag          out   DT_TAG_W         frame tag, delayed with the data
cpr_eq_valid     out   1                ``cpr_test_phase`` and ``cpr_dec_err`` valid
cpr_test_phase   out   DT_TPI_BUS_W     estimate ``tp`` per symbol, section 4.10.6
cpr_dec_err      out   DT_DERR_BUS_W    decision error per symbol, section 4.10.6
cpr_pilot_valid  out   1                ``cpr_pilot_err`` valid
cpr_pilot_err    out   DT_PERR_BUS_W    pilot errors of the word, section 4.10.9
cpr_lock         out   1                phase estimator locked, section 4.10.10
cpr_slip_count   out   16               quadrant corrections, saturating
cpr_err_power_x  out   16               mean decision-error power of X, section 4.10.6
cpr_err_power_y  out   16               mean decision-error power of Y
================ ===== ================ ==========================================

Element ``pol*P + i`` of ``cpr_test_phase`` and ``cpr_dec_err`` belongs to
lane ``i`` of polarization ``pol`` (0 X, 1 Y). Element ``2*k + pol`` of
``cpr_pilot_err`` is the error of the ``k``-th pilot of the word.

4.10.3 Viterbi-Viterbi estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fourth power is formed as two squarings with a scaling after each. Every
shift below is an arithmetic shift right, which rounds toward minus infinity,
and ``sat_w`` saturates to the ``w``-bit two's complement range. The formats
are given in the following table, with ``I`` and ``Q`` the parts of the input
symbol.

========= ======================================= ======= =====================
quantity  formula                                 format  note
========= ======================================= ======= =====================
A         ``(I + Q) * (I - Q)``                   s21     exact
B         ``2 * I * Q``                           s21     exact
a2, b2    ``sat12(A >>> 8)``, ``sat12(B >>> 8)``  s12     ``r^2`` scaled by 2^-8
C         ``(a2 + b2) * (a2 - b2)``               s25     exact
D         ``2 * a2 * b2``                         s25     exact
a4, b4    ``sat14(C >>> 6)``, ``sat14(D >>> 6)``  s14     ``r^4`` scaled by 2^-22
Vi, Vq    sum of a4, b4 over the window           s20     exact
========= ======================================= ======= =====================

The window sum for symbol ``n`` is ``V[n] = sum_{m=n-16}^{n+16} (a4[m] + j
b4[m])``. Symbols of a word with ``foe_valid`` low, and symbols before the
first word after reset, count as zero. The sum is at most ``33 * 8192`` in
magnitude, so it is exact in 20 bits.

The angle of ``V`` is quantized to 32 steps of a turn, which is the carrier
phase in 32 steps of a quarter turn after the division by four. The angle is
found by folding ``V`` into the first octant and comparing with four
tangents. With ``x = |Vi|``, ``y = |Vq|``:

1. If ``y <= x`` then ``u = x``, ``v = y``, ``sw = 0``, else ``u = y``,
   ``v = x``, ``sw = 1``.
2. ``c`` is the number of ``T`` in {403, 1243, 2189, 3362} with
   ``4096 * v > T * u``. ``T = round(4096 * tan((2j + 1) * 5.625 deg))`` for
   ``j = 0 .. 3``, the boundaries half a step past each multiple of 11.25
   degrees.
3. ``s = sw ? 8 - c : c``.
4. ``q = s`` if ``Vi >= 0`` and ``Vq >= 0``, ``16 - s`` if ``Vi < 0`` and
   ``Vq >= 0``, ``16 + s`` if ``Vi < 0`` and ``Vq < 0``, and ``32 - s``
   otherwise, all modulo 32.

The QPSK points lie on the diagonals, so their fourth power points at half a
turn. The Viterbi-Viterbi estimate ``tp_vv = ((q + 16) mod 32)`` is read as
a 5-bit two's complement number in [-16, 15], in 1/128 of a turn.

4.10.4 Blind phase search
~~~~~~~~~~~~~~~~~~~~~~~~~

The search turns a coarse copy of every symbol by each of the 32 test phases
``k = -16 .. 15`` (``k/128`` of a turn), measures the squared distance to the
nearest 16QAM point, sums it over the window and takes the test phase with the
smallest sum. The grid follows the fixed level ``L`` of the decision error,
at half scale and 3% below it, for the reason given after the table. The
formats are given in the following table, with ``L`` the symbol's
``ctl_eq_dd_level``.

========= ================================================ ======= ==================
quantity  formula                                          format  note
========= ================================================ ======= ==================
Ic, Qc    ``I >>> 2``, ``Q >>> 2``                         s8      exact
c_k, s_k  ``round(64 * cos(2 pi k/128))``, same with sin   s8      table of 32
rI        ``(Ic * c_k + Qc * s_k + 16) >>> 5``             s10     exact, 2 LSB/step
rQ        ``(Qc * c_k - Ic * s_k + 16) >>> 5``             s10     exact
Lc        ``(31 * L + 32) >> 6``                           u8      grid level
h         ``min(|r - g(r)|, 31)`` per part                 u5
d_k       ``hI^2 + hQ^2``                                  u11     at most 1922
S_k       sum of ``d_k`` over the window                   u16     exact
========= ================================================ ======= ==================

``round`` is ``floor(x + 0.5)``. The nearest grid level of a part ``r`` is
``g(r) = Lc`` if ``0 <= r < 2*Lc``, ``3*Lc`` if ``r >= 2*Lc``, and ``-g(-r)``
if ``r < 0``. One step of ``r`` is two symbol LSB, so ``Lc`` and ``3*Lc``
stand for 0.97 times the levels ``L`` and ``3L`` of section 4.10.6 (17 for
``L = 35``).

The search grid is placed below the decision grid because the equalizer
does not hold the signal on that grid. An equalizer that minimizes the
error leaves the signal at ``SNR / (1 + SNR)`` of it, which is 0.95 at the
16QAM target Es/N0 of 12.7 dB. The search loses more to a signal that lies
inside its grid than to one that lies outside it, and ``(L + 1) >> 1`` would
put the grid 3% above ``L`` for ``L = 35``.

The window sum for symbol ``n`` and test phase ``k`` is ``S_k[n] =
sum_{m=n-16}^{n+16} d_k[m]``, where each ``d_k[m]`` uses the ``L`` of the
word that holds symbol ``m``. Symbols of a word with ``foe_valid`` low, and
symbols before the first word after reset, count as zero for every ``k``.
The estimate ``tp_bps`` is the ``k`` with the smallest ``S_k[n]``, and ties go
to the smallest ``k``.

The estimate of the symbol is ``tp = tp_bps`` when the word's ``ctl_mod16``
is high and ``tp = tp_vv`` otherwise. Both estimates of a window with no valid
symbol are -16.

The test phases span one quarter turn in the same steps and with the same
sign as ``tp_vv``, so the unwrap and the slip correction of sections 4.10.7
and 4.10.8 serve both modes unchanged. With 32 test phases the quantization of
the phase alone adds 0.8 degrees RMS. The coarse copy and the limit of 31
steps on the distance keep the metric narrow enough for the stage plan of
section 4.10.11. Their loss is not measured on its own. It is part of the
16QAM implementation penalty.

4.10.5 Derotation
~~~~~~~~~~~~~~~~~

The phasor ``(c_tp, s_tp)`` that turns a symbol back by ``tp`` comes from a
table of 32 entries, ``c_tp = round(511 * cos(2 pi tp / 128))`` and ``s_tp =
round(511 * sin(2 pi tp / 128))``, written by ``gen_dt_cpr_phasor.py`` into
``dt_cpr_phasor.v`` and indexed by ``tp mod 32``. The turned symbol is

.. code-block:: none

   yI' = sat10((I * c_tp + Q * s_tp + 256) >>> 9)
   yQ' = sat10((Q * c_tp - I * s_tp + 256) >>> 9)

4.10.6 Decision error
~~~~~~~~~~~~~~~~~~~~~

The decision error goes to dt_eqa with the estimate, before the unwrap. It is
taken on a fixed grid of level ``L`` (u8, ``ctl_eq_dd_level`` of the word),
not on a tracked amplitude, because a grid that follows the signal gives the
equalizer's gain no restoring force. For each part ``x`` of ``y'`` the
decision ``dec(x)`` is

.. code-block:: none

   QPSK    dec(x) = L                          x >= 0
   16QAM   dec(x) = L if x < 2L, else 3L       x >= 0
   both    dec(x) = -dec(-x)                   x < 0

and the error is ``e = sat10(x - dec(x))``, in the symbol LSB and in the
frame of ``y'``. ``cpr_dec_err`` carries ``{eQ, eI}`` and ``cpr_test_phase``
carries ``tp``. Because ``tp`` is taken modulo a quarter turn, ``y'`` lies
in the true frame turned by a whole number of quarter turns, and both grids
are symmetric under that turn. The one exception is a part that is exactly
0, which is decided to ``+L`` in every quadrant. Such a part is rare (about
one symbol in 10^4 at the QPSK target), and its error is kept as defined
rather than special-cased. dt_eqa turns the error back by ``tp`` with the
same phasor table. ``cpr_eq_valid`` is high for a word with ``foe_valid``
and ``ctl_cpr_en`` high. The level ``L`` must match the equalizer's target
radius by the rule of section 4.7.3.

**Decision-error power.** Each polarization's decision error is also
averaged for the sequencer, which uses it to refuse frame lock on an output
that does not carry its own polarization (section 4.12.3). For every word
with ``cpr_eq_valid`` high the sum of ``eI^2 + eQ^2`` over the ``P`` lanes
of the polarization is added to its window sum (31 bits, exact). A window
holds ``2048 / P`` such words, which are 2,048 symbols of each
polarization, and at its last word

.. code-block:: none

   cpr_err_power = min(65535, window sum >> 11)

after which the next window starts from zero. The errors are those on
``cpr_dec_err``, before the limit of dt_eqa. For a last word with
``cpr_eq_valid`` at clock ``k``, the lane energies are formed in ``k + 1``,
the word sums in ``k + 2``, and the new value is on ``cpr_err_power_x`` and
``cpr_err_power_y`` from ``k + 3``. Both windows end at the same word. In a
clock with ``ctl_cpr_en`` low at the input, the window sums, the word count
and the two stages are cleared, a word with ``cpr_eq_valid`` in that clock
is not taken, and both outputs read 65535 from the next clock, so that the
first value of an attempt comes from a whole window of that attempt.

4.10.7 Unwrap
~~~~~~~~~~~~~

The quadrant count ``Qu`` follows the estimate across the quarter-turn
boundary. For each symbol ``n`` the step is

.. code-block:: none

   d[n]     = tp[n] - tp[n-1]                          in [-31, 31]
   delta[n] = +1 if d[n] < -16, -1 if d[n] > 15, else 0
   Qu[n]    = (Qu[n-1] + delta[n]) mod 4

so that the wrapped difference ``d[n] + 32 * delta[n]`` lies in [-16, 15].
Within a word, ``Qu`` of every lane is the prefix sum over the lanes of
``delta``, plus the carry ``Qu`` and ``tp`` of the last lane of the previous
word. The carry advances only with words that have ``foe_valid`` and
``ctl_cpr_en`` high. A word with ``ctl_cpr_en`` low sets the carry to
``Qu = 0`` and ``tp = 0``, as reset does. The result is the sequential
unwrap, which the proof ``formal/dt_cpr_unwrap.sby`` checks at ``P = 4``.

4.10.8 Slip correction at pilots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output symbol is ``y_out = y' * (-j)^T`` with ``T = (Qu + Off) mod 4``,
where ``Off`` is the applied 2-bit offset per polarization. ``Off`` holds
dt_fsync's quadrant and the confirmed pilot corrections. Each pilot is
decided as described below, and a change that a decision asks for is
applied once the next pilot confirms it.

A pilot decided alone is wrong with probability about 2e-3 at a BER of 1e-3.
A correction on that basis turns 31 payload symbols by a quarter turn, so the
added BER would be as large as the BER itself. The two polarizations are
therefore decided together. Their carrier is the same laser, so the phase
difference of their estimates ``phi_x - phi_y`` moves only slowly, while a
slip on one polarization moves it by a quarter turn. dt_cpr tracks this
difference in ``R`` and keeps every correction consistent with it. A slip on
one polarization then shows in the difference itself. The 33-symbol
estimates give that difference with a noise of roughly 1.4 steps (estimated
for Gaussian noise at a BER of 1e-3), against a threshold of 16 steps. The
common quadrant is decided from the coherent sum of both pilots, which is
3 dB stronger than one pilot. For Gaussian noise at a BER of 1e-3 this gives
about 1.2e-5 wrong decisions per pilot.

The decision at a pilot symbol of both polarizations takes, per polarization,
``y'``, ``tp``, ``Qu`` and the known pilot ``p = pI + j pQ`` (section 2.2):

.. code-block:: none

   zI = pI * yI' + pQ * yQ'        zQ = pI * yQ' - pQ * yI'       (s12)
   g_T(z) = zI, zQ, -zI, -zQ  for T = 0, 1, 2, 3
   kappa  = ((R - 8 * (tp_x - tp_y) + 128) mod 1024) >> 8      R valid
   T_x    = the T in 0..3 with the largest g_T(z_x) + g_((T - kappa) mod 4)(z_y)
   T_y    = (T_x - kappa) mod 4                                R valid
   T_x    = F_x,  T_y = F_y,  kappa = kappa_free                R not valid
   o_x    = (T_x - Qu_x) mod 4       o_y = (T_y - Qu_y) mod 4
   D      = 8 * (32 * kappa + tp_x - tp_y) mod 1024

Ties go to the smallest ``T``. ``g_T(z)`` is the real part of the pilot
after a total turn of ``T`` quarter turns, times the conjugate of the known
pilot. ``R`` is a 10-bit phase difference in 1/1024 of a turn. ``F``
and ``kappa_free`` are the single-polarization decisions defined below.
While ``R`` is not valid, each polarization is decided alone, because a
relation taken from the quadrant counts would carry a slip of one
polarization into the other.

Pilot lanes come from the tag (section 3.3). Lane ``i`` of a word with index
``k`` and start lane ``L`` holds symbol ``s = (P*k + i - L) mod FRAME_LEN``,
and it is a pilot lane when ``s mod PILOT_GAP = 0``. This includes the
training symbols ``s = 0, PILOT_GAP, ...`` below ``TRAIN_LEN`` (0 and 32 in
the product superframe), which are known QPSK or corner points like the
pilots. Their known symbol is training symbol ``s`` of sequence X or Y
(section 2.2), and that of every other pilot lane is pilot ``(s -
TRAIN_LEN) / PILOT_GAP``. The pilot lanes thus lie ``PILOT_GAP`` apart
through the whole stream, across the superframe boundary too. A word has at
most ``max(1, P / PILOT_GAP)`` pilot lanes. Decisions are made only
in words with ``foe_valid``, ``ctl_cpr_en`` and the tag's valid bit high,
and only once dt_fsync's quadrant has been applied. Each pilot lane of a word
is decided independently with the ``R`` held before the word. ``R`` is updated once
per word with pilots, from ``D`` of its last pilot. While ``R`` is not
valid, it is loaded with ``R = D`` (and becomes valid) only by a word whose
first pilot has the same ``kappa_free`` as the first pilot of the previous
word with pilots, so that a single wrong relation cannot seed it. A valid
``R`` is updated as ``R = (R + (wrap(D - R) >>> 3)) mod 1024`` with
``wrap`` to [-512, 511].

A single joint decision is not enough to turn the stream. In the QPSK run
of ``test_no_false_slip_corrections`` (Es/N0 9.8 dB, BER 1.6e-3), the 3,319
pilot words had pilot products of mean 157 and 36 RMS per dimension, which
puts the joint decision's boundary 4.35 standard deviations away, or
1.4e-5 per pilot word. One of them was decided wrong, and that one decision
turned a whole interval of both polarizations, which the pilot after it
turned back. A change is therefore applied only when the next pilot
confirms it. For each polarization and each decided pilot ``j`` in stream
order, ``Off`` becomes ``o(j)`` when ``o(j)`` differs from ``Off`` and the
symbol ``PILOT_GAP`` after pilot ``j`` is a decided pilot with the same
``o``, or is not a decided pilot (a gap, a word without decisions, or a
pilot that a lost or repeated symbol has moved to another lane). Otherwise
``Off`` holds. A slip between pilots ``j - 1`` and ``j`` shows in ``o(j)``
and ``o(j + 1)`` alike, so it is still corrected from pilot ``j`` on, the
first pilot after the slip. A false correction needs two wrong decisions in
a row with the same result, about 1e-10 per pilot word. The last pilot of a
superframe is confirmed in the same way by training symbol 0 of the next
superframe, which is a pilot lane.

Lane ``i`` of the word uses the ``Off`` after the last pilot at or before
lane ``i`` in that word, and the ``Off`` held before the word otherwise, so
a confirmed pilot itself leaves corrected. ``cpr_slip_count`` increases by
one, saturating at 65535, for every pilot and polarization at which ``Off``
changes.

The relation held in ``R`` can itself be wrong, when dt_fsync's quadrant of
one polarization is wrong or when the equalizer turns one output by a
quarter turn (for example at a reinitialization). Such an error is not a
slip of the estimator, and the joint decision alone would keep it. Each
pilot is therefore also decided per polarization, ``F_x`` and ``F_y`` being
the ``T`` with the largest ``g_T(z_x)`` and ``g_T(z_y)`` (ties to the
smallest), with ``kappa_free = (F_x - F_y) mod 4``. A word with pilots
disagrees with ``R`` when ``kappa_free`` of its first pilot differs from
the ``kappa`` that ``R`` gives for that pilot. A count of consecutive
disagreeing words is kept, cleared by an agreeing word and by a word that
loads ``R``. The fourth disagreeing word in a row is decided with
``kappa = kappa_free`` for each of its pilots and loads ``R = D`` from its
last pilot. A false reload needs four wrong single-pilot relations in a row,
about 3e-10 per pilot word at a BER of 1e-3. A wrong relation is thus
repaired at the fourth pilot word, while a slip of the estimator is repaired
at the next pilot.

4.10.9 Initial quadrant, pilot error and enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fsync_quad`` value ``q`` asks for the stream to be turned by ``q`` quarter
turns counter-clockwise, which is ``Off = (Off - q) mod 4``. It is
applied at the first ``fsync_quad_valid`` that comes while the word in the
decision stage (clock ``t+W+8`` of section 4.10.11 is its result) has
``ctl_cpr_en`` high. Later pulses are ignored until a word with
``ctl_cpr_en`` low reaches that stage. With ``fsync_quad_valid`` at clock
``c``, the first output word that carries it leaves at clock ``c + 3 +
A``, with ``A`` the wait of section 4.10.11 (4 for ``P >= 8``), and pilot
decisions start with the same word.

``cpr_pilot_err`` carries every pilot lane of the word, training symbols
at pilot lanes included, each taken at dt_cpr's input, which is after the
NCO, times the conjugate of the known symbol:

.. code-block:: none

   eI = sat10((pI * I + pQ * Q + 1) >>> 1)
   eQ = sat10((pI * Q - pQ * I + 1) >>> 1)

The bus holds ``max(1, P / PILOT_GAP)`` slots of both polarizations
(``DT_PERR_BUS_W``), two at ``P = 64`` and one for ``P <= 32``. Element
``2*k + pol`` holds ``{eQ, eI}`` of the ``k``-th pilot of the word in lane
order, so element ``pol`` is always the lowest pilot, as before. Elements
past the word's last pilot are zero. The number of pilots of a word follows
from its tag by the rule of section 4.10.8. ``cpr_pilot_valid`` is high for
a word with ``foe_valid``, the tag's valid bit and at least one pilot lane,
independent of ``ctl_cpr_en``.

While ``ctl_cpr_en`` is low, ``cpr_x`` and ``cpr_y`` carry the input
symbols unchanged and ``cpr_eq_valid`` is low. A word with ``ctl_cpr_en`` low
returns the unwrap carry, ``Off``, ``R``, the ``kappa_free`` of the last pilot word, the count of disagreeing words,
the applied flag of the initial quadrant and the lock state to their reset
values.

4.10.10 Lock
~~~~~~~~~~~~

A lane is rough when its wrapped difference ``d + 32 * delta`` is 8 steps
(22.5 degrees) or more in magnitude and every symbol of its window, ``n - 16``
to ``n + 16``, belongs to a word with ``foe_valid`` high. Symbols before the
first word after reset count as invalid. A window that holds a gap gives a
part estimate, which can step by a large angle at the gap without any slip.
A word with ``ctl_mod16`` low is rough when any lane of either polarization
is rough. A word with ``ctl_mod16`` high is rough when either polarization
has at least ``CPR_ROUGH_LANES = max(1, floor(3 * P / 16))`` rough lanes,
which is 3 at ``P = 16``, 12 at ``P = 64`` and 1 for ``P <= 8``.

A lock score from 0 to 255 is kept and changes only with words that have
``foe_valid`` and ``ctl_cpr_en`` high. A rough word adds ``CPR_SCORE_UP =
32`` when its ``ctl_mod16`` is low and ``CPR_SCORE_UP16 = 8`` when it is
high (saturating at 255), and any other such word takes 1 away (stopping at
0). A word with ``foe_valid`` low and ``ctl_cpr_en`` high leaves the score
and ``cpr_lock`` unchanged. ``cpr_lock`` rises when the score reaches 0 and
falls when it reaches 128 or more. Reset and a word with ``ctl_cpr_en`` low
set the score to 255 and clear ``cpr_lock``, so lock takes 255 clean words.

The score falls only while fewer than one word in 33 is rough in QPSK, or
one word in 9 in 16QAM. An estimator that has not locked makes large steps
at many lanes, and far more words than that are rough. A locked blind phase
search at the 16QAM target SNR still has short outliers to a false minimum,
and each one makes two large steps in adjacent lanes. Counting every such
word would hold the score up, all the more when the signal is a few percent
below the grid, which is where the equalizer leaves it at that SNR. The lane
count lets a word with one outlier pass. The outliers also come in bursts of
a few words, and with 32 per rough word such a burst raised the score to 128
in lock in the long DP-16QAM run of seed 2101 (signal at 0.935 of the grid).
With 8 per rough word a lost search, which is rough at nearly every word,
still clears ``cpr_lock`` within 16 words. The Viterbi-Viterbi estimate has
no such outliers at the QPSK target, and QPSK keeps the single rough lane
and the larger step. For ``P <= 8`` the 16QAM rule is the single rough lane
as well, and 16QAM lock is not assured there.

4.10.11 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window needs the 16 symbols after the symbol, which is a wait of ``W =
ceil(16/P)`` words (one word for ``P >= 16``). The estimate and its decision
error leave ``CPR_LAT_EQ = 6 + W`` clocks after the word is on ``foe_x``,
7 clocks for ``P >= 16``, 8 at ``P = 8`` and 10 at ``P = 4``. This is the
dt_cpr share of the equalizer loop of section 4.7.6, which is then 4 + 1 + 2
+ 7 + 9 = 23 clocks in both modulations against the limit of 24 for ``P >=
16``. The output latency is ``DT_LAT_CPR = 13 + W``, 14 clocks for ``P >=
16``, 15 at ``P = 8`` and 17 at ``P = 4``.

Below ``P = 16`` the loop grows with ``W`` to 24 clocks at ``P = 8`` and 26
at ``P = 4``. The wait cannot be cut by pipelining, because the symbol in
lane 0 of a word needs the symbol 16 places later, which arrives ``W`` words
after it. The six other clocks carry that last word through the stages of
the table below, whose logic is per lane and does not shrink with ``P``.
The loop at ``P = 4`` can therefore meet the limit only with a window that
reaches fewer symbols ahead at that size, so that its estimate would differ
from that of the product size, or with a shorter equalizer pipeline. Neither is done, because ``P = 4`` and ``P = 8`` are reduced
builds for verification and the limit applies for ``P >= 16``.

Every stage is planned at 2.5 ns or less at the slow ASAP7 corner: one
multiply with its tree, or a carry-save tree and one carry-propagate add, or
a few levels of narrow compare and select. The stages of the estimate and
the decision error are listed in the following table, with ``t`` the clock at
which the word is on ``foe_x``. Each row gives the registers that hold the
word's values in that clock and the logic of the clock before.

======= ============================================= ==================================================
clock   registers                                     logic in the clock before
======= ============================================= ==================================================
t+1     VV: ``A``, ``B``                              pre-add and one 11 x 11 multiply
t+1     BPS: ``Ic``, ``Qc``, ``Lc``, ``3*Lc``         scaling of ``L``
t+2     VV: ``a4``, ``b4``                            ``sat12``, two 13-bit squarings in one tree,
                                                      ``sat14``
t+2     BPS: ``h`` of the 32 test phases              constant multiplies into a carry-save tree, four
                                                      candidate errors and three level compares as
                                                      parallel carry-propagate adds, select and limit
t+W+3   VV: ``|Vi|``, ``|Vq|`` and their signs        a 33-row carry-save tree and a second one of the
                                                      negated rows, one 20-bit add each, select by sign
t+W+3   BPS: ``S_k``                                  squares of ``h`` from a table, ``d_k``, a 33-row
                                                      carry-save tree and one 16-bit carry-propagate add
t+W+4   ``tp``                                        VV: the tangent compares for both orders of
                                                      ``u`` and ``v`` beside ``|Vq| > |Vi|``, count and
                                                      quadrant. BPS: two rounds of all-pair 16-bit
                                                      compares and a one-hot select. Mode select.
t+W+4   unwrap input                                  as ``tp``
t+W+5   products of the derotation                    phasor table and ``I*c + Q*s + 256`` in one
                                                      multiply tree
t+W+6   ``cpr_dec_err``, ``cpr_test_phase``,          ``sat10``, level compares and candidate errors in
        ``cpr_eq_valid``                              parallel, select, ``sat10``
======= ============================================= ==================================================

Both estimators register their input first. The search keeps only the
coarse parts and the two grid levels, so its products start from a register
and not from the input delay of the unit. Its minimum over the 32 window
sums is then taken in the one clock of ``tp``. A tree of five levels of
16-bit compare and select does not fit in that clock beside the mode
select, so the minimum is found in two rounds, first in each group of eight
test phases and then among the four group results. A round compares every
pair of its entries at once and selects the entry that is smaller than
every entry before it and no larger than any entry after it. Exactly one
entry passes, and a tie goes to the smaller test phase as section 4.10.4
requires. A round is one compare deep, followed by an AND of the pair
results and a one-hot select.

The history holds the words ``w - W`` to ``w + W`` that the window of word
``w`` reads. It keeps ``a4`` and ``b4`` for the Viterbi-Viterbi estimate, and
for the search the signed error ``r - g(r)`` of each part limited to
[-31, 31], whose square equals that of ``h``. Keeping the sign avoids a
magnitude adder after the select in the first stage.

The output path waits for the confirming pilot. The pilot ``PILOT_GAP``
symbols after a pilot lies ``K = ceil(PILOT_GAP / P)`` words later (one word
for ``P >= 32``, two at ``P = 16``, four at ``P = 8``), and the decisions of
a word are applied ``A = 4 * ceil(K / 4)`` clocks after they are made. The
output latency is ``DT_LAT_CPR = 9 + A + W``, which is 14 clocks for ``P >=
16`` and 15 at ``P = 8`` with ``PILOT_GAP = 32``. The stages of the output path
are listed in the following table.

========== =================================================================
clock      stage
========== =================================================================
t+1        pilot lanes from the tag
t+2        pilot symbol selected
t+3        ``cpr_pilot_err`` with ``cpr_pilot_valid``
t+W+5      unwrap ``Qu`` from ``tp``
t+W+6      ``y'``, lock score
t+W+7      pilot lanes selected, ``F_x``, ``F_y``, ``kappa_free`` and the
           ``T_x`` of each of the four ``kappa`` values
t+W+8      ``kappa`` from ``R``, pilot decisions ``o``, ``R``
t+W+8+A    decisions of the words up to ``K`` later confirm, ``Off``
t+W+9+A    ``cpr_x``, ``cpr_y``, ``cpr_tag``, ``cpr_valid``
========== =================================================================

The joint decision is formed for every ``kappa`` one clock ahead, because
only ``kappa`` depends on ``R``, and a pilot word can follow the one before
it at the next clock for ``P >= 32``.

4.10.12 Reset
~~~~~~~~~~~~~

Reset clears every valid bit in the pipeline, the window history (to zero),
the unwrap carry, ``Off``, ``R`` and its valid bit, the ``kappa_free`` of the last pilot word, the count of disagreeing
words, the applied flag of the initial quadrant, ``cpr_slip_count`` and the
windows of the decision-error power. It also clears the delayed decision
and hold flags of the slip confirmation, because ``cpr_slip_count`` adds
up what they qualify, and the rough-lane flags of the unwrap and the pilot
lanes and presence, so that every flag is known in the first clock after
the release. It sets the lock score to 255 and ``cpr_err_power_x`` and
``cpr_err_power_y`` to 65535. The data registers need no reset because
they are used only with their valid bits.
