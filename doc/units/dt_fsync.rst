4.8 dt_fsync
------------

4.8.1 Design
~~~~~~~~~~~~

dt_fsync finds the training sequence in the equalizer output and attaches
the frame tag to every word. A search correlates the differential phase of
each output polarization against both training sequences and their
conjugates at every lane offset of every word. The training is found when
the same offset and hypothesis match three times, one superframe apart. The
matching hypothesis tells whether X and Y are exchanged and whether the
input is conjugated, and the in-line stage undoes both. With the 64-symbol
training, every check of the search from the training that sets the frame
on also finds the lag of each output polarization from the same
correlations (section 4.8.5). When one polarization
is a symbol off the other, the unit asks dt_eqa to move a filter row by one
symbol, and it flags the training as lagged, so that the sequencer waits
and dt_foe takes no estimate from it until the row has moved. In frame lock every training at dt_cpr's output is compared with
the known training, at the place where the frame puts it and one symbol to
either side. The unit then sends dt_cpr the quarter turn of each
polarization once both polarizations carry the training at that place, and
it moves a row there as well when one is still a symbol off. In lock it
timestamps every training arrival and counts the trainings that fail their
checks.

The in-line stage is one register (``DT_LAT_FSYNC = 1``). The search, the
quadrant estimate and the timestamp run beside the stream and never delay
it.

Throughout this section ``D = ceil((TRAIN_LEN - 1) / P)`` and
``NW = FRAME_LEN / P``, which must be a power of two. For the product
``D = 1`` and ``NW = 128``.

4.8.2 Ports
~~~~~~~~~~~

The ports are listed in the following table.

================== ===== =============== ======================================
port               dir   width           function
================== ===== =============== ======================================
clk                in    1               clock
rst_n              in    1               asynchronous reset, active low
mimo_valid         in    1               input word valid
mimo_x, mimo_y     in    DT_SYM_BUS_W    equalizer output symbols
tr_phase           in    DT_TPHASE_W     timing phase, 1/1024 symbol
eqa_delay          in    DT_CENT_W       equalizer delay, 1/1024 symbol
eqa_curv           in    16              filtered curvature of det W, 1/65536 turn
eqa_curv_valid     in    1               ``eqa_curv`` holds a result
eqa_delay_valid    in    1               ``eqa_delay`` is a result on the taps in use
eqa_reload         in    1               taps reloaded, engine not started since
ctl_cd_applied     in    DT_CD_W         applied CD, ps/nm, signed
foe_nco_freq       in    DT_NCO_W        NCO frequency word
ctl_symtime        in    DT_TIME_W       time base, symbols
cpr_valid          in    1               dt_cpr output word valid
cpr_x, cpr_y       in    DT_SYM_BUS_W    dt_cpr output symbols
cpr_tag            in    DT_TAG_W        dt_cpr output tag
ctl_fsync_en       in    1               search enable
ctl_quad_en        in    1               quadrant estimate enable
ctl_mod16          in    1               not used (see below)
fsync_valid        out   1               output word valid
fsync_x, fsync_y   out   DT_SYM_BUS_W    corrected symbols
fsync_tag          out   DT_TAG_W        frame tag of the output word
fsync_swap         out   1               X and Y exchanged in the output word
fsync_conj         out   1               output word conjugated
fsync_quad         out   4               quarter turns, X in [1:0], Y in [3:2]
fsync_quad_valid   out   1               one clock, ``fsync_quad`` is new
fsync_move         out   1               one clock, move a filter row of dt_eqa
fsync_move_row     out   1               row to move, 0 X, 1 Y
fsync_move_dir     out   1               1 one symbol earlier, 0 one symbol later
fsync_ts           out   DT_TS_W         training arrival, 1/64 symbol
fsync_ts_valid     out   1               one clock, ``fsync_ts`` is new
fsync_found        out   1               training found
fsync_lagged       out   1               last lag check of the search found
                                         one polarization a symbol off
fsync_lock         out   1               frame lock
fsync_miss_count   out   8               failed trainings in lock
================== ===== =============== ======================================

Training symbols use the QPSK corner points in both modulations, so
``ctl_mod16`` changes nothing in this unit.

4.8.3 In-line stage
~~~~~~~~~~~~~~~~~~~

A word presented with ``mimo_valid`` high at clock ``t`` leaves at ``t + 1``
with ``fsync_valid`` high. With the flags ``swap`` and ``conj`` of the frame
state at clock ``t``:

``u = swap ? mimo_y : mimo_x``, ``v = swap ? mimo_x : mimo_y``

``fsync_x = conj ? conj(u) : u``, ``fsync_y = conj ? conj(v) : v``

The conjugate negates the Q part with saturation, so -512 becomes +511.
``fsync_swap`` and ``fsync_conj`` are the flags that were applied to the word
on ``fsync_x`` and ``fsync_y``.

A word counter ``c`` of ``log2(NW)`` bits counts valid input words from
reset and wraps. With the frame state's start lane ``Lf`` and word
``cf`` (section 4.8.5), the tag of the output word is

``fsync_tag = {found, Lf, (c - cf) mod NW}``

where ``c`` is the counter value of the word itself. While ``found`` is 0,
the tag, ``swap`` and ``conj`` are all zero.

4.8.4 Training search
~~~~~~~~~~~~~~~~~~~~~

**Known training.** The training symbols ``t[n]``, ``n = 0 .. TRAIN_LEN-1``,
of each polarization come from the generators of section 2.2. The quadrant
of a complex value with parts ``I`` and ``Q`` is

``quad(I, Q) = 2*sQ + (sI xor sQ)``

where ``sI`` and ``sQ`` are the sign bits (1 for a negative part). Quadrants
0, 1, 2 and 3 hold the points at 45, 135, 225 and 315 degrees. For each
sequence ``s`` (X or Y) the differential training quadrant is

``k_s[n] = (quad(t_s[n]) - quad(t_s[n-1])) mod 4`` for ``n = 1 .. TRAIN_LEN-1``

so that ``t_s[n] * conj(t_s[n-1]) = 2 * j^k_s[n]``.

**Quantization.** Every part of a received symbol is reduced to 6 bits,
``r' = r >>> 4``. Along the stream of one output polarization the
differential product of symbol ``m`` with the symbol before it is
``d = r'[m] * conj(r'[m-1])``, and its sector is the quadrant of
``d * (1 + j)``:

``re = I'[m]*(I'[m-1] + Q'[m-1]) - Q'[m]*(I'[m-1] - Q'[m-1])``

``im = I'[m]*(I'[m-1] - Q'[m-1]) + Q'[m]*(I'[m-1] + Q'[m-1])``

``p[m] = quad(re, im)``

which are exact in 14 bits. For lane 0 the symbol before is the last lane of
the previous valid word. Sector ``k`` covers the angles from ``90k - 45`` to
``90k + 45`` degrees, so the training difference ``2 * j^k`` lies at its
centre. A frequency offset turns every product by the same angle, at most
35 degrees at ±0.098 turn per symbol, and the products stay in the sector of
the training difference whatever the carrier phase.

**Correlation.** For a candidate start at stream symbol ``m``, output
polarization ``o`` and sequence ``s``, the terms are
``e[n] = (p[m+n] - k_s[n]) mod 4`` for ``n = 1 .. TRAIN_LEN-1``, and each term
counts as ``j^e``. The sums over the terms with ``k_s[n]`` even and with
``k_s[n]`` odd are kept apart:

``A = sum over even k_s[n] of j^e[n]``, ``B = sum over odd k_s[n] of j^e[n]``

Both are Gaussian integers, since a term adds 1 to the real or imaginary
part or takes 1 away. The correlation against the sequence is ``A + B``,
and against its conjugate ``A - B``, because a conjugated input negates
every product, which takes ``p`` to ``-p``, and ``j^(p + k) = j^(p - k)``
for even ``k`` and ``-j^(p - k)`` for odd ``k``.

The training differences are far from balanced, so a correlation also
responds to the mean of the received sectors, and a constant input would
match. Each correlation is therefore taken against the training with its
mean removed. The window sum and the mean term of sequence ``s`` are

``R = sum of j^p[m+n]``, ``K_s = sum of j^(-k_s[n])``, both over
``n = 1 .. TRAIN_LEN-1``

and the zero-mean correlations, scaled by ``TRAIN_LEN - 1`` so that no
division is needed, are

``Z = (TRAIN_LEN - 1) * (A + B) - R * K_s`` against the sequence

``Z' = (TRAIN_LEN - 1) * (A - B) - R * conj(K_s)`` against its conjugate

For a window whose sectors are all equal, ``A + B = j^q * K_s`` and
``R = (TRAIN_LEN - 1) * j^q``, so both are exactly 0, and a random window is
scored as before. The mean terms are ``K_X = 28 + 13j`` and
``K_Y = 33 + 12j`` for the product and ``9 + 2j`` and ``11 + 2j`` for
``TRAIN_LEN = 16``. ``Z`` is exact in ``2*log2(TRAIN_LEN) + 2`` bits signed
(14 for the product). The metric of one correlation is
``|Re Z| + |Im Z|``.

**Hypotheses.** The four joint hypotheses ``h`` and their metrics are given
in the following table. ``Mx(s, c)`` is the metric of output X against
sequence ``s``, plain (``c = 0``, ``Z``) or conjugated (``c = 1``,
``Z'``), and ``My`` likewise for output Y. ``M_h`` is exact in
``2*log2(TRAIN_LEN) + 2`` bits unsigned.

===== ====== ====== =====================================
h     swap   conj   metric ``M_h``
===== ====== ====== =====================================
0     0      0      ``Mx(X, 0) + My(Y, 0)``
1     0      1      ``Mx(X, 1) + My(Y, 1)``
2     1      0      ``Mx(Y, 0) + My(X, 0)``
3     1      1      ``Mx(Y, 1) + My(X, 1)``
===== ====== ====== =====================================

**Threshold.** Hard limiting gives every term unit magnitude, so a
threshold relative to the noise-free training is a constant. For the true
training ``A + B = TRAIN_LEN - 1`` and ``R = conj(K_s)``, so that the metric
of a hypothesis is

``E = 2*(TRAIN_LEN - 1)^2 - |K_X|^2 - |K_Y|^2``

which is 5,752 for the product and 240 for ``TRAIN_LEN = 16``. A candidate
matches when

``8 * M_h >= 5 * E``

which is ``M_h >= 3595`` for the product and ``M_h >= 150`` for
``TRAIN_LEN = 16``. The threshold leaves room for about 3/16 of the terms to
be pushed into a wrong sector. For a random window the mean square of ``Z``
is ``TRAIN_LEN - 1`` times its noise-free square, so one hypothesis scores
about ``1.13*sqrt(TRAIN_LEN - 1)*(sqrt(E_X) + sqrt(E_Y))``, with ``E_X`` and
``E_Y`` the two terms of ``E``. This is about 960 for the product and 96
for ``TRAIN_LEN = 16``. At the small size random windows pass often enough
that the three hits at one offset do most of the rejection.

**Lanes.** Every clock the search evaluates the ``P`` candidates whose
training symbol 0 falls in one word. A history of the sectors of the
last ``D + 1`` valid words is kept per polarization. When word ``w`` has
entered, the candidates are lanes ``L = 0 .. P-1`` of word ``w - D``, whose
counter value is carried with them. After reset no candidate is delivered
until ``D + 1`` valid words have entered, so that every candidate is made
of received symbols. A tree over the
lanes finds the best candidate of the word, which is the one with the
largest ``M_h``. Ties go to the lower lane and then to the lower ``h``.

For the lag check of section 4.8.5 the search also correlates each output
at start lanes -1 and ``P`` of the candidate word, which are the last lane
of the word before it and lane 0 of the word after it. The history holds
the sector ``p[m]`` of every symbol of the last ``D + 1`` words, each
taken against the symbol before it. The window of lane -1 uses ``p`` from
lane 0 of the candidate word on, and the window of lane ``P`` ends with the
last lane of the newest word, because ``P`` divides ``TRAIN_LEN`` in every
build and so ``D * P = TRAIN_LEN``. Only the correlations are added
for these two lanes, and they take no part in the best candidate or the
hits.

4.8.5 Frame state
~~~~~~~~~~~~~~~~~

The frame state holds a candidate ``(Lf, cf, hf)``, a hit count and the
flags ``found`` and ``lock``. It acts on each candidate word as the search
delivers it and has three states.

**SCAN.** The state opens a window of ``NW`` consecutive candidate words
and keeps the best candidate seen in it (a later candidate replaces it only
with a strictly larger metric). At the last word of the window, a best
candidate that matches becomes ``(Lf, cf, hf)`` with one hit and the state
goes to CONFIRM. Otherwise a new window opens with the next word.

**CONFIRM.** At every candidate word whose counter value equals ``cf``, the
candidate at lane ``Lf`` with hypothesis ``hf`` is checked against the
threshold. A pass adds a hit. The third hit sets ``found``, and the state
goes to FOUND. A fail returns to SCAN, and the new window opens with the
next word.

**FOUND.** The tag is valid and ``swap`` and ``conj`` are the bits of
``hf``. The same check runs at every word with counter value ``cf``. A pass
clears the run of misses. A fail adds one to the run, and the third
consecutive fail clears ``found``, ``lock``, the quadrant state and the
move count of section 4.8.6 and returns to SCAN.

**Lag check.** The search check that sets ``found`` and every search check
in FOUND, the one that clears ``found`` included, also find the lag of each
output. For output ``o`` let ``M_o(l)`` be the metric of its own
correlation under ``hf`` (the term ``Mx`` or ``My`` of the hypothesis table
of section 4.8.4) at start lane ``Lf + l`` of the checked word, for
``l`` = -1, 0 and +1. Lanes -1 and ``P`` are those of section 4.8.4. The
lag of the output is

- ``L = 0`` when ``M_o(0) >= M_o(-1)`` and ``M_o(0) >= M_o(+1)``,
- otherwise ``L = -1`` when ``M_o(-1) >= M_o(+1)``,
- otherwise ``L = +1``.

An output that carries training symbol ``n`` in the slot of symbol
``n + 1`` starts its training one lane later, so ``L = +1`` is one symbol
late and ``L = -1`` one symbol early, as at dt_cpr's output (section
4.8.6). The output matches when

``8 * M_o(L) >= 5 * E_s``, with ``E_s = (TRAIN_LEN - 1)^2 - |K_s|^2``

where ``s`` is the sequence that ``hf`` assigns to the output, so ``E_s`` is
the noise-free metric of one output and ``E = E_X + E_Y``. ``E_X`` and
``E_Y`` are 3,016 and 2,736 for the product and 140 and 100 for
``TRAIN_LEN = 16``, which gives thresholds of 1,885 and 1,710, and 88 and
63. A polarization one symbol off the frame start keeps part of its metric
at the start, because the training begins with runs of equal symbols and
its differences repeat. The lag is therefore taken from the largest of the
three metrics, as at dt_cpr's output, and the threshold lies between the
right lag and a lag one off.

The following table gives the figures of the bit-accurate model that set
the threshold (``make test``,
``test_model_lag.py::test_search_lag_margins``). Each row holds 100
trainings at ``P = 64`` and 200 at the other sizes, each with one output a
symbol early or late and the other on time, a random start lane, hypothesis
and carrier phase, and a frequency offset of up to 0.0977 turn per symbol
(2.5 GHz, the edge of the offset range).
The Es/N0 is that of the data, and 16QAM trainings lie on the outer corner
points. The columns give the smallest metric at the right lag and the
largest at a lag one off, both over ``E_s``, and the outputs for which the
rule gives the wrong lag or no match.

==== ========== ======= ======== ========== ========== ==========
P    TRAIN_LEN  format  Es/N0    right lag  one off    wrong
==== ========== ======= ======== ========== ========== ==========
64   64         QPSK    none     0.991      0.396      0 of 200
64   64         QPSK    13 dB    0.869      0.434      0 of 200
64   64         QPSK    10 dB    0.893      0.454      0 of 200
64   64         16QAM   none     1.000      0.371      0 of 200
64   64         16QAM   13 dB    0.921      0.432      0 of 200
64   64         16QAM   10 dB    0.888      0.452      0 of 200
16   64         QPSK    none     0.991      0.410      0 of 400
16   64         QPSK    13 dB    0.888      0.482      0 of 400
16   64         QPSK    10 dB    0.866      0.476      0 of 400
16   64         16QAM   none     0.991      0.371      0 of 400
16   64         16QAM   13 dB    0.925      0.467      0 of 400
16   64         16QAM   10 dB    0.888      0.476      0 of 400
4    16         QPSK    none     1.000      0.660      0 of 400
4    16         QPSK    13 dB    0.620      0.960      1 of 400
4    16         QPSK    10 dB    0.560      0.920      4 of 400
4    16         16QAM   none     1.000      0.660      0 of 400
4    16         16QAM   13 dB    0.700      0.960      0 of 400
4    16         16QAM   10 dB    0.600      0.920      2 of 400
==== ========== ======= ======== ========== ========== ==========

With the 64-symbol training the threshold of 0.625 lies at least 0.14 above
every metric one off and 0.24 below every right metric, over the whole
offset range. With the 16-symbol training the two ranges overlap, and even
a noise-free metric one off lies above the threshold. The search check
therefore acts on the lag only when ``TRAIN_LEN`` is at least 64
(``DT_FS_SRCH_LAG_EN``). With a shorter training every lag check loads
``fsync_lagged`` with 0 and asks for no row move, and a lag is left to the
check at dt_cpr's output (section 4.8.6). The rest of this section
describes the check with the 64-symbol training.

A check finds a movable lag when one output matches at ``L = 0`` and the
other at ``L = +1`` or -1. ``fsync_lagged`` is loaded at each lag check,
with 1 for a movable lag and 0 otherwise, whatever ``ctl_quad_en`` holds,
and it is cleared only by reset and by ``ctl_fsync_en`` low. A check at
which an output matches at no lag (no training, both outputs on one
transmitted polarization, or a polarization two symbols or more off the
other) loads 0, because no row move can align such a pair. The singularity
detector of dt_eqa (section 4.7.8) is left to separate or realign such a
pair, and its estimates are taken as before, because an output that carries
no training of its own sequence adds terms of no fixed angle to the
estimate, where an output a symbol off adds a biased one. A check at which
both outputs match one symbol off the frame start loads 0 as well, because
the frame state's own start is off and its check misses then.

While ``ctl_quad_en`` is low, a check with a movable lag asks for a row move as the check at dt_cpr's output does (section
4.8.6), with ``fsync_move_dir`` 1 for ``L = +1`` and 0 for ``L = -1``. The
outputs of the search are those of dt_mimo, before the exchange, so
``fsync_move_row`` is the lagged output itself. The conditions are the same: fewer than ``DT_FS_MOVE_MAX``
moves since ``found`` rose, counted together with the moves of that check,
``eqa_reload`` low, and a check that does not clear ``found``. The search
check of the next training then checks again. A check whose own joint
metric misses the threshold still decides the lag, because the move needs
one output to match on time and the other to match one symbol off.

After ``ctl_eq_init`` dt_eqa keeps ``eqa_reload`` high until its engine has
started on a tagged training (section 4.7.11), so the check that sets
``found`` never moves a row in an acquisition. A lagged polarization is then
moved by the check of the next training, and the training after that is
the first on which ``fsync_lagged`` can return to 0. The sequencer leaves
FRAME_SRCH only with ``fsync_found`` high and ``fsync_lagged`` low (section
4.12.3), which costs two superframes when CMA leaves a lag and nothing
otherwise. dt_foe discards the estimate of a training whose check loaded
``fsync_lagged`` with 1 (section 4.9.4), so a lag that a singular
reinitialization brings after FRAME_SRCH reaches no coarse estimate and no
judgement of ``foe_lock``, also on the check that clears ``found`` and in
FRAME_LOCK and LOCKED. Before ``ctl_quad_en`` rises such a lag is moved at
the first check after dt_eqa's reload hold of 16,384 symbols (section
4.7.11), so the trainings up to that check are discarded. These are
``ceil(16384 / FRAME_LEN) + 1`` trainings, three for the product frame,
and COARSE or PLL waits that long for an estimate within T9 or T10. A lag
that remains after both moves keeps ``fsync_lagged`` at 1, so the sequencer fails FRAME_SRCH at T5, or from
COARSE on waits for an estimate until its timeout, and starts a new
attempt.

The lag check takes ``hf`` from the frame state when the word's
correlations are complete, ``log2(P) + 2`` clocks before the frame state
acts on the word, ``Lf`` one clock later, and ``hf`` again for the
threshold ``log2(P)`` clocks before. The candidate cannot change in that time before a check,
because it changes only at the end of a SCAN window, and the next word with
the counter value ``cf`` then comes ``NW`` words later.

``fsync_lock`` rises at the clock on which ``fsync_quad_valid`` pulses
(section 4.8.6) and stays high while ``found`` is 1, until a check in lock
finds a polarization one symbol off (section 4.8.6).

``fsync_miss_count`` counts the trainings that fail in lock, each once, and
saturates at 255. A training has two checks, the search check above and
the check at dt_cpr's output (section 4.8.6), and it fails when either
fails. A search check that fails while ``lock`` is 1 adds one at once. The
check at dt_cpr's output adds one when it fails while ``lock`` is 1 and the
search check of the same training passed. The frame state keeps the result
of the last search check for this. The check at dt_cpr's output of a
training is decided after the search check of that training and before the
search check of the next (section 4.8.8), so the last search check is
always the one of the same training.

``ctl_fsync_en`` low holds the state in SCAN with no window open and clears
the candidate, ``found``, ``fsync_lagged``, ``lock``, the quadrant state,
the move count and ``fsync_miss_count``. A window opens with the first candidate word after
``ctl_fsync_en`` rises.

When words arrive on every clock, the state acts on the candidates of word
``w - D`` at clock ``t + 4 + log2(P)``, where ``t`` is the clock at which
word ``w`` was presented. A change of ``found``, ``swap``, ``conj`` or the
candidate first affects the word presented one clock later. The first
tagged word is therefore presented at ``t + 5 + log2(P)``.

4.8.6 Quadrant and lag
~~~~~~~~~~~~~~~~~~~~~~

While ``found`` is 1, every training at dt_cpr's output is compared with
the known training, at the place that the frame state gives and one symbol
to either side. A training begins with a word on ``cpr_x`` and ``cpr_y``
whose tag is valid with word index 0, and covers that word and the next
``D`` valid words. Lane ``i`` of the word with index ``k`` holds the
received symbol ``r[m]`` with ``m = P*k + i - Lf`` when
``0 <= m <= TRAIN_LEN-1``, and the other lanes are ignored. For each
polarization, with ``t[n] = a + j*b`` the known symbol of that polarization
and ``I``, ``Q`` the parts of ``r[n+l]``, the sums at lag ``l`` (-1, 0 and
+1) are

``S_l = sum of r[n+l] * conj(t[n])`` over ``n = 1 .. TRAIN_LEN-2``

``S_lI = sum of (a*I + b*Q)``, ``S_lQ = sum of (a*Q - b*I)``

and the amplitude sum over the whole training is

``A = sum of |I[m]| + |Q[m]|`` over ``m = 0 .. TRAIN_LEN-1``

with ``|-512| = 512``. ``a`` and ``b`` are +1 or -1, and every sum is exact.
The three lags use received symbols 0 to ``TRAIN_LEN-1`` only, so no word
beyond the training is needed. A polarization that carries training symbol ``n`` in the slot of
symbol ``n + l`` gives its largest sum at lag ``l``, so lag +1 is one symbol
late and lag -1 one symbol early.

**Lag.** The training begins with runs of equal symbols, so a sum one
symbol off the right lag keeps part of the right sum. On a noise-free
training it reaches 0.54 of ``A`` for the product's sequences and 0.64 of
``A`` at ``TRAIN_LEN = 16``, while the right lag reaches
``(TRAIN_LEN - 2) / TRAIN_LEN`` of ``A``, 0.97 and 0.875. The lags are
therefore compared with each other, and a threshold between the two
figures decides whether the best lag is a match. With the exact squares

``M_l = S_lI^2 + S_lQ^2``

the lag of the polarization is

- ``L = 0`` when ``M_0 >= M_-1`` and ``M_0 >= M_+1``,
- otherwise ``L = -1`` when ``M_-1 >= M_+1``,
- otherwise ``L = +1``.

The polarization matches at ``L`` when ``2 * M_L >= A^2``, which is
``|S_L| >= 0.707 A``. A sum one symbol off therefore never matches on a
noise-free training, even when a turn inside the training has cancelled
the right sum. Noise brings the two ranges close at ``TRAIN_LEN = 16``,
but the right sum of every aligned training stayed the larger, and no
aligned pair was judged lagged at either length. The following table gives the figures
of the bit-accurate model (``make test``,
``test_model_lag.py::test_aligned_pair_is_never_found_lagged``), each over
1,000 aligned DP-QPSK pairs among random symbols with no phase error left
by dt_cpr. The columns give the smallest right sum and the largest sum one
off, both over ``A``, and the pairs in which a polarization matched one
symbol off.

========== ======== ========== ========== ==========
TRAIN_LEN  Es/N0    right lag  one off    lagged
========== ======== ========== ========== ==========
64         none     0.969      0.544      0
64         13 dB    0.956      0.604      0
64         10 dB    0.953      0.630      0
16         none     0.875      0.637      0
16         13 dB    0.831      0.727      0
16         10 dB    0.811      0.773      0
========== ======== ========== ========== ==========

On random symbols ``|S_L|`` is about
``sqrt(TRAIN_LEN - 2) / TRAIN_LEN`` of ``A`` (0.12 for the product and 0.23
at ``TRAIN_LEN = 16``). dt_cpr makes no pilot decision before the quadrant
is applied (section 4.10.8), so a training in acquisition is not turned at
its pilot lanes. In lock a slip corrected at a pilot lane in the middle of
the training lowers the right sum to about 0.69 of ``A``, and that training
usually fails its check as a miss. Noise lifts some of these trainings over
the threshold, and 7.2% of them pass the whole check at an Es/N0 of 10 dB
and 3.0% at 13 dB (``make test``,
``test_model_lag.py::test_slip_in_training_usually_fails``).

**Quadrant.** The received training is turned by ``q0`` quarter turns from
the known one, with ``q0 = quad(S_0I - S_0Q, S_0I + S_0Q)``, which picks the
quarter turn nearest to ``arg(S_0)``. The value sent for the polarization
is ``q = (4 - q0) mod 4``, the number of quarter turns counter-clockwise by
which the stream must be turned. Polarization X goes to ``fsync_quad[1:0]``
and Y to ``fsync_quad[3:2]``.

**Acquisition.** A training is marked when ``ctl_quad_en`` is high at its
first word, no quadrant has been sent since ``found`` rose, and the search
check of the same training asked for no row move (section 4.8.5). The
search check of a training is decided before its first word reaches
``cpr_x``, which needs ``D + log2(P) + 1 < DT_LAT_CPR``. The following table
gives both sides for the builds of the testbench.

============================================ ================= ==============
build                                        ``D+log2(P)+1``   ``DT_LAT_CPR``
============================================ ================= ==============
product, ``P = 64``                          8                 14
``P = 16``                                   9                 14
``P = 8``                                    12                15
``P = 4``, 64-symbol training, gap 32        19                21
``P = 4``, 256-symbol frame, gap 8           7                 17
============================================ ================= ==============

The search check moves rows only while ``ctl_quad_en`` is low and the check
here only on trainings marked with it high, and ``ctl_quad_en`` only rises
within an attempt, so only one check can move a row for a given training.
At the end
of a marked training the unit acts on the two results as given in the
following table. ``o`` is the output polarization (0 X, 1 Y) and ``swap``
the flag of the frame state.

============================================ ================================================
result                                       action
============================================ ================================================
both match at ``L = 0``                      ``fsync_quad`` is loaded, ``fsync_quad_valid``
                                             is high for one clock and ``fsync_lock`` rises
                                             with it
one matches at ``L = 0``, the other at       ``fsync_move`` is high for one clock with
``L = +1`` or ``-1``, fewer than             ``fsync_move_row = o xor swap``, where ``o``
``DT_FS_MOVE_MAX`` moves since ``found``     is the lagged output, and ``fsync_move_dir``
rose, ``eqa_reload`` low                     1 for ``L = +1`` and 0 for ``L = -1``, and the
                                             move count adds one
any other                                    none
============================================ ================================================

In the last two cases the next training is marked again, so the check
repeats one superframe later. ``DT_FS_MOVE_MAX`` is 2. The move count
clears whenever ``found`` is 0.

dt_eqa moves the named row by two taps, which moves that output by one
symbol (section 4.7.9). The output at lag 0 does not move, so the frame
state, the tag and the timestamp keep referring to it, and the move reaches
dt_mimo before the next training (section 4.8.8). The next check then finds
both polarizations at lag 0 and sends the quadrant.

The row that moves is always the lagged one, in the direction of its lag,
so the pair ends where the row at lag 0 lies. The recentering loop holds
the centroid of the four filters within 0.75 sample of the centre tap. Two
rows one symbol (two samples) apart with shares ``w`` and ``1 - w`` of the
tap energy lie ``2(1 - w)`` and ``2w`` samples to either side of the
centroid, one sample each for equal rows, and the lagged row lies on the
side of its lag. The move therefore takes it toward the other row, and the
two taps that it drops lie on the far side of its own energy. After the
move the pair lies within 2.75 samples of the centre tap, and up to two
ordinary recentering moves, at least 255 clocks apart, bring it back. Moving
the row at lag 0 the opposite way instead would leave the pair where the
lagged row lies, which is no nearer the centre in general, and would move
the frame and the timestamp by one symbol.

A move steps ``eqa_delay`` by half a symbol, which is exact only while the
delay follows the taps. After a singular reinitialization dt_eqa holds the
delay of the replaced taps until its engine has started again (section
4.7.11), and ``eqa_reload`` is high for that time. A move in that time
would step a delay that does not describe the reloaded row, and a move
decided on a training filtered before the reload would shift the new row by
the lag of the old one. The unit therefore asks for no move while
``eqa_reload`` is high at the decision, and dt_eqa drops a request that
arrives while it is high (section 4.7.9). The training then counts as any
other, and the check repeats at the next training.

The lag check of the search normally removes the offset that CMA leaves
before the carrier is acquired, and the check here then finds both
polarizations at lag 0. It moves a row only for a lag that appears after
``ctl_quad_en`` has risen, or one that the search check could not move,
which with a training shorter than 64 symbols is every lag (section
4.8.5). One move corrects the offset that CMA leaves. The second allows for
a Y row that a singular reinitialization reloads at a new lag, or a request that
dt_eqa dropped because a firing fell in the clock of its decision. The two
moves are counted together for both checks. After two moves a lagged
training moves nothing. Before FRAME_LOCK ``fsync_lagged`` then stays 1
(in FRAME_SRCH the sequencer fails at T5), and in FRAME_LOCK the frame does
not lock and the sequencer leaves for FAIL at T7 (section 4.12.3). Further moves are not made because a lag that returns after a move
points to a wrong decision, and each move would walk the row further off
the taps.

When both polarizations lie off lag 0, the frame state's own start is off.
Its search check misses then, and no row is moved. A polarization that
matches at no lag (no training, or both outputs on one polarization) sends
nothing and moves nothing.

**In lock.** The pilots own the quadrant, so later trainings are only
checked. The check fails when either polarization does not match at
``L = 0`` or has a nonzero ``q``. A failed check sends nothing and moves
nothing, and it adds to ``fsync_miss_count`` as section 4.8.5 gives.
``fsync_quad`` keeps the value that was sent. When one polarization matches
at ``L = +1`` or ``-1``, the check also clears ``lock``, and ``found`` stays.
A singular reinitialization in lock can reload the Y row one symbol off,
and its LLRs would then carry the neighbouring symbols. With the lock
cleared the sequencer leaves LOCKED with CAUSE FRAME and acquires again
through the check of FRAME_LOCK, whatever LOL_CFG holds. No timestamp is
taken from the firing until the engine has measured the reloaded row
(section 4.8.7), so the lag clears the lock before any timestamp is taken
on the reloaded row.

**Timing.** A move of the search check is decided with its check, at
``t0 + D + 4 + log2(P)`` for a training word presented on ``mimo_x`` at
``t0`` (section 4.8.5), and ``fsync_move`` and ``fsync_lagged`` change at
the end of that clock. The sums of a training are complete 4 clocks after its last
word was presented on ``cpr_x``. The squares are registered in the next
clock, the ``M_l`` and ``A^2`` in the clock after, and the comparisons in
the third, so the result is decided 7 clocks after the last word. The
outputs of that result (``fsync_quad_valid``, ``fsync_move``, the rise of
``fsync_lock`` and the miss count) change at the end of that clock and are
first seen in the clock after it.

The widths are given in the following table, where
``DT_FS_QSUM_W = DT_FS_AMP_W = DT_SYM_W + 2 + log2(TRAIN_LEN)`` and
``DT_FS_MAG_W = 2 * DT_FS_QSUM_W``, with the product's values.

==================== =========================== ============
value                width                       product
==================== =========================== ============
``S_lI``, ``S_lQ``   ``DT_FS_QSUM_W``, signed    18
``A``                ``DT_FS_AMP_W``, unsigned   18
``M_l``, ``A^2``     ``DT_FS_MAG_W``, unsigned   36
``2 * M_l``          ``DT_FS_MAG_W + 1``         37
==================== =========================== ============

For the product ``|S_lI| <= 62 * 1024``, ``A <= 65,536`` and
``M_l <= 8.06e9``, so no value wraps.

4.8.7 Timestamp
~~~~~~~~~~~~~~~

A timestamp is taken for every word that enters the in-line stage with
``lock`` at 1, a tag word index of 0 and ``eqa_curv_valid`` high, and whose
``eqa_delay_valid`` is high 14 clocks later, in the clock at which ``d``
takes the word's equalizer delay. It is the arrival of training symbol 0 on
the receive sample grid of section 3.4, as an unsigned count of 1/64 symbol
that wraps at 48 bits.

Let the training word be presented at clock ``t0`` with start lane ``Lf``.
The terms, in 1/1024 symbol, are given in the following table.

============ =================================================================
term         value
============ =================================================================
``T``        ``ctl_symtime`` at ``t0``
``K0``       ``-1024*P*(DT_LAT_FE + DT_LAT_CDC + DT_LAT_TR + DT_LAT_MIMO)``
             ``- 512*DT_GRID_DLY_SMP``, a constant
``d(t)``     ``tr_phase`` at ``t - DT_LAT_MIMO`` minus ``eqa_delay`` at
             ``t + 14``, signed, for the word presented at clock ``t``
``g``        group-delay term below, signed
``q``        equalizer curvature term below, signed
============ =================================================================

The timing phase is taken ``DT_LAT_MIMO`` clocks early because that is when
the word left dt_tr. The equalizer delay is taken 14 clocks late because
dt_eqa reports it, like the centroid, for the taps that filtered a word 14
clocks after that word leaves dt_mimo. It is half the phase slope of the
determinant of the tap response, computed on the taps of the training word
(section 4.7.11), and it replaces the tap-energy centroid, which PDL biases
toward the weaker principal state. ``tr_phase`` is the phase that the
interpolator applied, target included, so a recentering steps it by 512 on
the same word at which the taps, and with them the equalizer delay, step by
512. ``d`` therefore does not jump when the taps move.

A row move of dt_eqa (section 4.8.6) steps ``eqa_delay`` by -512 or +512
(section 4.7.11) with no step of ``tr_phase``, so ``d`` steps as well.
Before the move the equalizer delay is the mean of two rows one symbol
apart, half a symbol from the arrival at the polarization that the frame
follows, and after it both rows have that arrival. Rows are moved only
while ``lock`` is 0, when no timestamp is taken, and a move clears
``eqa_delay_valid`` until the engine has measured the moved taps. The first
timestamp of a lock never has a timestamp ``N`` clocks before it and takes
the training word's own ``d``. Like every equalizer delay of a timestamp,
it is the engine's result on the taps of the previous training (section
4.7.11), one superframe before the training word, stepped by the
recentering moves since.

The timing term is the average of ``d`` over the superframe that ends with
the training word. Let ``N = FRAME_LEN / P`` and let ``t1`` be the clock of
the previous timestamp since reset. ``S`` is the sum of ``d(t)`` for every
clock ``t1 < t <= t0``, valid words or not. When a previous timestamp exists
and ``t0 - t1 = N``, the sum is

``corr = N*(K0 + 1024*Lf + g + q) + S``

Otherwise, for the first timestamp after reset and whenever the trainings
were not ``N`` clocks apart, the training word's own value is used:

``corr = N*(K0 + 1024*Lf + g + q + d(t0))``

In both cases

``fsync_ts = (64*T + ((corr + 8*N) >>> (4 + log2 N))) mod 2^48``

which rounds the whole sum once to 1/64 symbol, half up, with the average
carried at 1/(1024*N) symbol. ``fsync_ts_valid`` is high for one clock at
``t0 + 17``, and ``fsync_ts`` holds its value until the next timestamp.

**Group delay.** For a fiber with accumulated dispersion ``CD``, the field
transfer at baseband frequency ``f`` (relative to the local oscillator) is
``exp(+j*pi*lambda^2*CD*f^2/c)`` (section 4.3.1), whose group delay
``-(1/(2*pi)) * d(phase)/df`` is ``-lambda^2*CD*f/c``. The CD bank applies
the inverse for the applied dispersion ``Da``, with group delay
``+lambda^2*Da*f/c``, which is zero at the local oscillator. A signal
whose carrier lies at ``f_c`` is therefore delayed by
``lambda^2*Da*f_c/c`` in the compensated stream, and the arrival at the
carrier is recovered by taking that amount off. ``f_c`` is the carrier as
the CD bank sees it. dt_foe works after the conjugation is undone, so the
bank sees the negated frequency of ``foe_nco_freq`` when ``conj`` is 1.

With ``Da`` in ps/nm, ``F`` the NCO word of section 4.9 (turns per symbol
times 2^24), ``lambda = 1550 nm``, ``c = 299,792,458 m/s`` and the symbol
rate ``Rs = 25.6 GBd``, the term in 1/1024 symbol is
``g = -Da * F * 1e-3 * lambda^2/c * Rs^2 * 1024 / 2^24``, which is
``-Da * F * 3.20555e-7``. It is computed as

``Fo = conj ? -F : F`` (25 bits)

``m1 = ctl_cd_applied * Fo`` (41 bits, exact)

``m2 = (m1 >>> 14) * (-352454)`` (47 bits, exact)

``g = (m2 + 2^25) >>> 26``

with ``352454 = round(2^40 * 3.2055510e-7)``. ``ctl_cd_applied``, ``F`` and
``conj`` are taken at ``t0``. At 8,000 ps/nm and an offset of +1.5 GHz
(``F = 983040``) the term is -2,521, which is -2.46 symbols.

**Equalizer curvature.** ``g`` covers the applied dispersion only. The taps
absorb the residual dispersion ``R`` and delay a signal at the carrier by
``lambda^2*R*f_c/c``, which ``eqa_delay`` does not contain because it is
taken around the local oscillator (section 4.7.11). The term ``q`` takes
it off, from the curvature ``b`` on ``eqa_curv`` and the same carrier word
``Fo``, both taken at ``t0``. It is ``b*f_c/2`` in 1/1024 symbol with
``f_c = Fo/2^24``, computed as

``Fh = Fo >>> 9`` (16 bits)

``m3 = eqa_curv * Fh`` (32 bits, exact)

``q = (m3 + 2^15) >>> 16``

``Fo`` lies in ``[-2^23, 2^23]``, so ``Fh`` lies in ``[-2^14, 2^14]`` and
``|q|`` is at most 8,192. Dropping the 9 low bits of ``Fo`` moves ``q`` by
less than 0.5. The taps work before the conjugation is undone, as the CD
bank does, so they see the carrier at ``Fo``. An exchange of X and Y does
not change ``b``. ``q`` is formed beside ``g`` with one 16 by 16 bit
multiply and one rounding add in separate clocks, and ``fsync_ts_valid``
stays at ``t0 + 17``.

**Withheld trainings.** A training word with ``eqa_curv_valid`` low at
``t0`` or ``eqa_delay_valid`` low at ``t0 + 14`` is not a timestamp. It
leaves ``fsync_ts`` and ``fsync_ts_valid`` alone and does not become
``t1``, so the next timestamp uses its own ``d``. Without the first bit a
timestamp could carry ``q = 0``, the curvature of a CD applied before an
initialization or the curvature of taps that a singular firing replaced.
Without the second it could carry the delay of taps that a
singular firing, a row move or a ``ctl_eq_init`` has replaced, which can be
a whole symbol off the taps in use.

No superframe average holds an equalizer delay from before a replacement
of the taps. The average of a timestamp at ``t0`` with a timestamp at
``t1 = t0 - N`` takes ``eqa_delay`` from ``t1 + 15`` to ``t0 + 14``, and
``eqa_delay_valid`` is high at both ends. The bit rises only when
``eqa_delay`` takes a result, and the only result that reaches the bus
within those clocks is that of the training at ``t1``, at ``t1 + 55``. A
fall of the bit before ``t1 + 55`` comes from a replacement between
``t1 - 3`` and ``t1 + 36``, which is within the 41 clocks of that run
(section 4.7.11), so the result does not raise the bit again. The bit is
therefore high at every clock of the average, and each value is a result
of a run that started after the last replacement, stepped by the
recentering moves since. Words ``t1 + 1`` to ``t1 + 40`` take the result of
the training before ``t1`` and the rest that of the training at ``t1``.

dt_eqa starts its engine on every tagged training, and ``lock`` rises only
after the first tagged training has passed dt_cpr, so after an
initialization the engine has measured the taps at least once before the
first training in lock. Without a replacement in frame lock both bits are
then high there, and no timestamp of an acquisition is withheld. A singular
firing withholds the trainings from ``c + 1``, for a firing at ``c``, up to
the first training after the reload hold, at which the engine starts again
(section 4.7.11). The sequencer stays in FRAME_LOCK until the first
timestamp (section 4.12.3), and in LOCKED with LOL_CFG.SING_EN at 0 the
superframes of the withheld trainings are sent with the TS_VALID bit of
their marker low (section 4.11.6). The filter of ``eqa_curv`` starts from
one training's ``b``, so the noise of ``q`` falls over the first 32
trainings after an initialization or a singular firing.

The term is worked in the following table for four channels, on 15-tap
least-squares fits to the inverse channel over the signal band without
noise, scaled to a largest part of 1024 and rounded. The reference is half
the phase slope of ``det W(f)`` of the same taps at ``f_c``, taken in
floating point in 1/1024 symbol, and ``E`` is 0 in every case. The column ``-q/16`` is the error of the
timestamp without the term, in 1/64 symbol (``make test``,
``test_model_ts_curvature.py``).

=================================== ======== ====== ====== ======== ========== ========
channel                             F        Fh     b      q        reference  -q/16
                                                                    delay
=================================== ======== ====== ====== ======== ========== ========
-300 ps/nm, +0.9 GHz                589824   1152   3240   57       -57.0      -3.56
+300 ps/nm, -2.5 GHz                -1638400 -3200  -3230  158      -157.6     -9.88
0 ps/nm, +1.5 GHz, 15 ps, 3 dB      983040   1920   -2     0        +0.4       0
-300 ps/nm, -2.5 GHz, 15 ps, 3 dB   -1638400 -3200  3226   -158     +158.3     +9.88
=================================== ======== ====== ====== ======== ========== ========

The delay of the taps at the carrier, ``E - q``, is within 0.03/64 symbol
of the reference in every case. In the first case the angles are
``z+ = 1623``, ``z- = 1627`` and ``z0 = 5``, so ``a = -4``, ``E = 0`` and
``b = 1623 + 1627 - 10 = 3240``, and ``m3 = 3,732,480`` gives ``q =
(3,732,480 + 32,768) >>> 16 = 57``. With DGD and PDL alone the determinant
has no curvature, and the residual ``b = -2`` of the third case rounds to
``q = 0``. The noise that adapted taps put on ``b`` has not been measured.
If the three angles carry equal and independent noise, one training's ``q``
at 2.5 GHz has about 2.7 times the standard deviation of one training's
``E``, and the filter of ``eqa_curv`` (section 4.7.11) brings this to about
0.34 times once it has taken 32 results.

4.8.8 Latency and reset
~~~~~~~~~~~~~~~~~~~~~~~

The timing of the unit is summarized in the following table, for words
arriving on every clock. The search pipeline advances on every clock once a
word has entered, so the clocks from a training's word with index ``D``
(the word that completes its candidates) to its check do not depend on
gaps between words.

====================================== ==========================================
event                                  clock
====================================== ==========================================
in-line output                         input clock + 1
first tagged word after a match        ``t + 5 + log2(P)`` (section 4.8.5)
search and lag check of a training     ``t0 + D + 4 + log2(P)`` (section 4.8.5)
search check's ``fsync_found``,        ``t0 + D + 5 + log2(P)``
``fsync_lagged``, ``fsync_move``
cpr check's ``fsync_quad_valid``,      ``t0 + D + 11 + DT_LAT_CPR``, 8 clocks
``fsync_move``                         after the last training word on cpr
                                       (section 4.8.6)
``eqa_delay_valid`` sampled            ``t0 + 14`` (section 4.8.7)
``fsync_ts_valid``                     ``t0 + 17`` (section 4.8.7)
====================================== ==========================================

Here ``t0`` is the clock at which the training word is presented on
``mimo_x``, and the last training word reaches ``cpr_x`` at ``t0 + D +
DT_LAT_FSYNC + DT_LAT_FOE + DT_LAT_CPR``, with ``DT_LAT_FSYNC = 1``,
``DT_LAT_FOE = 2``, ``DT_LAT_MIMO = 4`` and ``DT_LAT_CPR`` 14 for the
product and 17 at ``P = 4`` with ``PILOT_GAP = 8``. dt_eqa applies a move at the end
of the clock of ``fsync_move`` or of the clock after it (section 4.7.9), and
the moved taps are on ``eqa_taps`` at ``t0 + D + 13 + DT_LAT_CPR`` at the
latest. The next training meets the taps in dt_mimo's multiply at
``t0 + NW - DT_LAT_MIMO + 1``. The unit therefore needs
``NW >= D + DT_LAT_CPR + 16``, which also places the check at dt_cpr's
output between the search check of its own training and that of the next
(section 4.8.5). The product needs 31 clocks of its 128, and the smallest
test frame (``P = 4``, 256 symbols, ``TRAIN_LEN = 16``) 37 of its 64.

Reset clears the output registers, the word counter, the frame state, the
quadrant state, the move count, the timestamp pipeline and the quadrant
history of the search. The reset values of the outputs are given in the
following table.

================== =======
signal             reset
================== =======
fsync_valid        0
fsync_tag          0
fsync_swap         0
fsync_conj         0
fsync_quad         0
fsync_quad_valid   0
fsync_move         0
fsync_move_row     0
fsync_move_dir     0
fsync_ts           0
fsync_ts_valid     0
fsync_found        0
fsync_lagged       0
fsync_lock         0
fsync_miss_count   0
================== =======

The symbol outputs ``fsync_x`` and ``fsync_y`` are not reset and are
ignored while ``fsync_valid`` is 0.

4.8.9 Limitations
~~~~~~~~~~~~~~~~~

The training sequences of section 2.2 begin with runs of equal symbols,
because the X generator starts from a seed with a single set bit. The
mean removal of section 4.8.4 keeps a constant, zero or slowly turning input
from matching, but the training still correlates with shifted copies of
the other sequence. With noise-free trainings in random data, the candidate
14 symbols after the true start scores up to four fifths of the true peak
under the hypothesis with the opposite swap, which is above the threshold.
The frame state keeps the strongest candidate of a window, so the true start
is taken.

A frame with one polarization a symbol off passes the joint threshold on
only part of its trainings, because the lagged output keeps about 0.37 of
its share, so the frame state needs more windows to find it and can lose it
after three misses in a row. With the 64-symbol training at ``P = 16`` and a
frequency offset of up to 0.0977 turn per symbol, 64% of such trainings
pass at an Es/N0 of 10 dB and 72% at 13 dB for DP-QPSK, and 73% and 80% for
DP-16QAM (``make test``,
``test_model_lag.py::test_search_rates_with_and_without_a_lag``, 300
trainings each). Aligned pairs passed every check there, were never found
lagged and asked for no move. A hit on the best of the three lags of each output
would remove this loss and has not been made.

CMA can also put both outputs on one transmitted polarization one or more
symbols apart, or leave the two polarizations two symbols or more apart. The
lag check does not correct either, because it looks one symbol either way.
One output then matches on time and the other matches at no lag, so
``fsync_lagged`` stays 0 and no row is moved. The singularity detector of
dt_eqa reloads the Y row in both cases (section 4.7.8). Its parallel test
compares the rows at every shift within the tap span, and its row delay test
fires when the centroids of the two rows lie more than 1.25 symbols apart.
The check of the next training then finds the pair again. DGD along the axes
moves the two centroids apart or together by about the DGD, so a two-symbol
lag that more than about 29 ps of DGD opposes is seen by neither check. A
lag that a firing brings after ``ctl_quad_en`` has risen is left to the
check at dt_cpr's output (section 4.8.6). The pilot loop and phase recovery
take the pilots of a lagged polarization until its row has moved, which is
at most three trainings after a firing, because pilots carry no frame
position of their own.

At ``TRAIN_LEN = 16`` (``P = 4`` with the 256-symbol frame) the search
check gives no lag verdict (section 4.8.5). The lag rule alone judged 2 of
300 aligned pairs lagged at an Es/N0 of 10 dB, DP-QPSK, and each would have
asked for a row move that leaves the pair a symbol apart (``make test``,
``test_model_lag.py::test_search_rates_with_and_without_a_lag``). A
polarization one symbol early or late loses most of its share of the true
start's metric, and a random candidate of the SCAN window then scores
higher. The true start won none of 99 windows in every lagged case,
noise-free and at an Es/N0 of 13 dB, against 87 and 92 of 99 with both
polarizations aligned (``make test``,
``test_model_lag.py::test_lag_at_train_len_16_hides_the_frame``). The
frame is therefore not found and FRAME_SRCH fails at T5. A lag that a
singular reinitialization brings after the frame is found is moved only by
the check at dt_cpr's output in FRAME_LOCK, and dt_foe takes the estimates
of the lagged trainings until then. The row move of the search check is
exercised with the 64-symbol training, where the frame is found with one
polarization lagged (``test_top_pol_align.py``).

The superframe average of section 4.8.7 removes most of the noise of the
timing phase, which has a standard deviation of about 19 in 1/1024 symbol
per word in the records of ``make test`` (``test_qpsk_cd_fixed_p16``,
``P = 16``, Es/N0 of 10 dB). The average stands for the middle of the
superframe, so a phase that moves within the superframe puts the timestamp
off by the difference. With the timing loop closed at the ``TR_CFG`` gains
of the tests (``KP`` 4, ``KI`` 8), +80 ppm, 15 ps DGD and -2,400 ps/nm, the
training word's own phase less centroid moved between -87 and +51 in
1/1024 symbol from one superframe to the next while the averages stayed
within -2 to +16, and the timestamps were off by up to 6.7/64 symbol
against the ±2/64 target (``make test``,
``test_top_timing.py::test_timestamp_across_cd``, case m2400). The
averaging window is not yet matched to the movement of the loop.

At ``P = 16`` a superframe lasts 512 clocks, about half the period of the
closed loop's wander of the sampling phase, and the DD taps take up part of
that wander between trainings. The equalizer delay of a timestamp is then
one superframe old, and the superframe average lags the phase at the
training word. The following table gives the stamps of seven seeds with
15 ps DGD and 3 dB PDL, 1,500 ps/nm set, +0.7 GHz and an Es/N0 of 12 dB,
with the timing loop on, split against the channel truth (``make
ts-split``, Verification Plan, section 7.5). The age is the engine's delay
on the training word's own taps less the delay that the stamp used, and the
wander is the true arrival's mean over the averaged clocks less its value
at the training word. The figures are the RMS and the worst magnitude over
the 35 stamps of the runs, in 1/64 symbol.

========================================= ======= =======
part of the error                         RMS     worst
========================================= ======= =======
stamp as delivered                        2.77    6.28
age of the equalizer delay                2.27    5.00
wander within the superframe              1.38    3.30
rest (timing phase, engine, g and q)      1.15    2.77
========================================= ======= =======

The symbol count and the start lane are exact, ``g`` lies within 0.6/1024
symbol of the true group delay at the carrier, and ``q`` lies within 4/1024
of zero, its true value when the set CD leaves no residual. The spread
therefore lies in ``d``. At 44/1024 symbol RMS it is about eight times the
standard deviation that the budget of section 4.5.9 allows, which puts
three standard deviations within 16/1024. The first stamp of a lock, which
takes the training word's own ``d``, has an RMS error of 2.15/64 over the
seven seeds, and the averaged stamps 2.91/64.
