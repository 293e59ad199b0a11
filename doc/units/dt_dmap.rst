4.11 dt_dmap
------------

4.11.1 Design
~~~~~~~~~~~~~

dt_dmap aligns the stream to the superframe, turns payload symbols into
max-log LLRs scaled by each polarization's noise variance, removes training
and pilots and sends the LLRs out on AXI4-Stream. A barrel shifter across
two words forms aligned words, so aligned word ``j`` of a superframe holds
superframe symbols ``P*j`` to ``P*j + P - 1``. A delay of zero or one word
that depends on the start lane keeps the marker at a constant latency from
the ADC. Each aligned word with payload gives one beat, with the payload
symbols packed from slot 0. The noise variance and the signal amplitude are
measured on the pilots of each superframe, and the LLR scale that they give
is used for the next superframe. Until that estimate applies, the 16QAM
thresholds and scales start from a running level of the pilots, which is
measured outside the equalizer loop and follows the signal level at any
Es/N0. A superframe is sent only when LLRs were
enabled from its training on (section 4.11.6).

The unit requires ``P <= TRAIN_LEN`` with ``TRAIN_LEN`` a multiple of ``P``,
and ``PILOT_GAP`` a power of two. ``ctl_mod16`` selects 16QAM LLRs. It is
sampled with the aligned word at the packing stage.

4.11.2 Ports
~~~~~~~~~~~~

The ports are listed in the following table.

================ ===== ================ ==========================================
port             dir   width            function
================ ===== ================ ==========================================
clk              in    1                clock
rst_n            in    1                asynchronous reset, active low
cpr_valid        in    1                input word valid
cpr_x, cpr_y     in    DT_SYM_BUS_W     symbols, ``P`` x {Q, I} of 10 bits
cpr_tag          in    DT_TAG_W         frame tag of the input word
fsync_ts         in    DT_TS_W          training timestamp
fsync_ts_valid   in    1                ``fsync_ts`` is valid (one clock)
ctl_llr_en       in    1                LLR output enable
ctl_mod16        in    1                16QAM LLRs when high
ctl_drop_clear   in    1                clears ``dmap_drop_count``
m_axis_tvalid    out   1                beat valid
m_axis_tready    in    1                sink ready, sampled only for the drop count
m_axis_tdata     out   DT_TDATA_W       LLRs
m_axis_tuser     out   DT_TUSER_W       marker, abort, count, timestamp
m_axis_tlast     out   1                last beat of a superframe
dmap_sf_open     out   1                a superframe is open on the output
dmap_drop_count  out   16               beats sent with ``m_axis_tready`` low
dmap_drop_evt    out   1                one clock per dropped beat
dmap_noise_var_x out   16               noise variance of X, section 4.11.5
dmap_noise_var_y out   16               noise variance of Y
dmap_amp_x       out   10               pilot amplitude ``a`` of X, section 4.11.5
dmap_amp_y       out   10               pilot amplitude ``a`` of Y
dmap_pilot_err_x out   16               pilot bit errors of X, section 4.11.5
dmap_pilot_err_y out   16               pilot bit errors of Y
================ ===== ================ ==========================================

4.11.3 Alignment and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Input word ``k`` of a superframe with start lane ``L`` holds symbols ``P*k
+ i - L`` (section 3.3). Aligned word ``j`` is lanes ``L`` to ``P - 1`` of
input word ``j`` followed by lanes 0 to ``L - 1`` of input word ``j + 1``,
where input word index ``j + 1`` is taken modulo ``FRAME_LEN/P`` and the
following word belongs to the next superframe. The aligned word is formed
when input word ``j + 1`` arrives, whatever ``L`` is, so it is valid when
both words have their valid bit and their tag's valid bit high and the first
directly precedes the second.

Which ADC word held training symbol 0 depends on ``L`` through the
datapath's sample-grid delay ``G = DT_GRID_DLY_SMP``. A word that is on
dt_fsync's input at clock ``c`` holds symbol 0 at lane ``L``, which came
from the ADC word of clock ``c - DT_LAT_FE - DT_LAT_CDC - DT_LAT_TR -
DT_LAT_MIMO + f(L)`` with ``f(L) = floor((2L - G) / (2P))``. The aligned
word is therefore held for ``d(L) = f(L) + ceil(G / (2P))`` more words,
which is 0 or 1 (at ``P = 64``, ``d = 1`` for ``L >= 41``). The beat of aligned word
``j`` leaves ``2 + d(L) + DT_LAT_DMAP`` clocks after input word ``j + 1``
is on ``cpr_x``.

The marker is the beat of aligned word ``TRAIN_LEN/P``. Its latency from the
ADC word that held training symbol 0 is one constant for every ``L``:

.. code-block:: none

   DT_LAT_ADC_MARKER = DT_LAT_FE + DT_LAT_CDC + DT_LAT_TR + DT_LAT_MIMO
                     + DT_LAT_FSYNC + DT_LAT_FOE + DT_LAT_CPR
                     + TRAIN_LEN/P + 3 + DT_LAT_DMAP + ceil(G / (2P))

This is 69 clocks at the product size and 77 clocks at ``P = 4`` with a
superframe of 256, a training of 16 and a pilot gap of 8. It holds for a
given CD and tap centroid, because the sample-grid delay assumes zero timing
phase and the center tap.

Seen from the ports, training symbol 0 counts as held by the ADC word that
holds receive-grid sample ``floor(s + delta)`` (section 3.4), where
``s = TIMESTAMP/32`` is its arrival in samples and

``delta = -(d + g + q) / 512`` samples

with ``d``, ``g`` and ``q`` the timing, group-delay and curvature terms of
the same timestamp in 1/1024 symbol (dt_fsync 4.8.7, ``d`` averaged over the
superframe as the timestamp takes it). The timestamp adds these terms to the
lane position on which the word count above is based, and ``delta`` takes
them away again. A symbol that arrives less than ``delta`` before a word
boundary therefore counts as held by the later word, and with a negative
``delta`` a symbol just after a boundary counts as held by the earlier one. ``formal/dt_dmap_marker.sby`` proves at ``P = 4``
that the marker leaves ``TRAIN_LEN/P + 3 + DT_LAT_DMAP + d(L)`` clocks after
the word with index 0 enters, for every start lane.

The stages after the aligned word are listed in the following table, with
``a`` the clock at which the aligned word, after its delay ``d(L)``, is in
its register.

======= ===========================================================
clock   stage
======= ===========================================================
a       aligned word
a+1     slot classes, payload packing, pilot terms, ``ctl_mod16``, marker flag
a+2     LLR products, 16QAM segment
a+3     16QAM terms
a+4     LLRs rounded and saturated
a+5     beat formed: data, count, marker and last flags
a+6     delay, enable sampled for the beat
a+7     ``m_axis_*`` register
======= ===========================================================

4.11.4 LLRs and packing
~~~~~~~~~~~~~~~~~~~~~~~

Symbol ``s = P*j + m`` in slot ``m`` of aligned word ``j`` is training when
``s < TRAIN_LEN``, a pilot when ``s >= TRAIN_LEN`` and ``s mod PILOT_GAP =
0``, and payload otherwise. Aligned words with index below ``TRAIN_LEN/P``
hold only training and give no beat. In every other word the payload
symbols are packed in order from slot 0, and the count of symbols per
polarization in the beat is ``P`` less the number of pilots.

A positive LLR means a zero bit, and one LSB of the LLR is one nat. QPSK
carries bit ``b0`` on I and ``b1`` on Q. For a part ``v`` (I or Q, s10) of a
payload symbol the LLR is

.. code-block:: none

   LLR = clamp((v * K + 8192) >>> 14, -15, 15)

where ``K = a * 2^16 / N`` is the polarization's 16-bit unsigned scale in
the notation of section 4.11.5. The exact LLR for a Gaussian channel is
``4 a v / N``. Element ``((pol*P + slot)*4 + b)`` of ``m_axis_tdata`` holds
LLR ``b`` of that slot (``b = 0`` from I, ``b = 1`` from Q), and elements
``b = 2, 3`` are zero.

16QAM carries ``b0 b1`` on I and ``b2 b3`` on Q (section 2.3). The pilots
are corner points, so the inner level is ``d = a/3`` and the scale is
``K16 = d * 2^16 / N``. For a part ``v`` with ``X = v * K16``:

.. code-block:: none

   X0   = X                          if |v| <= 2d
   X0   = 2X - sign(v) * C           if |v| >  2d
   X1   = |X| - C
   LLR0 = clamp((X0 + 8192) >>> 14, -15, 15)     sign bit (b0, b2)
   LLR1 = clamp((X1 + 8192) >>> 14, -15, 15)     level bit (b1, b3)

with ``C = 2 d K16``. In both modes a term (``v * K``, ``X0`` or ``X1``)
that is not zero but rounds to zero gives an LLR of +1 or -1 with the sign
of the term instead of 0, so that the sign of every LLR follows its term
and an LLR of 0 comes only from a term of 0. These are the max-log LLRs ``4dv/N`` (inner segment),
``8d(v - d sign(v))/N`` (outer segment) and ``4d(|v| - 2d)/N``. Elements
``b = 0, 1`` hold LLR0 and LLR1 of I, and ``b = 2, 3`` those of Q. Slots
beyond the count are zero in both modes.

4.11.5 Noise variance and scale
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimate uses every pilot of a superframe, ``NP = DT_NPILOT`` pilots
(254 at the product size, 30 at the small size). For pilot ``p = pI + j
pQ`` (section 2.2) and the received symbol ``r = I + j Q`` of a
polarization, with the constants ``QA = floor((2^24 + NP) / (2 NP))`` and
``QN = floor((2^25 + NP) / (2 NP))`` (2^24/(2 NP) and 2^24/NP rounded half
up, 33026 and 66052 at the product size, 279620 and 559241 at the small
size):

.. code-block:: none

   S1  = sum (pI * I + pQ * Q)                s20
   S2  = sum (I^2 + Q^2)                      u28
   m   = (S1 * QA + 2^15) >>> 16              s20, S1/(2 NP) with 8 fraction bits
   a   = clamp((m + 128) >>> 8, 0, 1023)
   N   = ((S2 * QN + 2^23) >> 24) - ((2 * m * m + 2^15) >> 16)
   dmap_noise_var = clamp(N, 0, 65535)
   Nc  = clamp(N, 128, 65535)
   Rn  = floor(2^24 / Nc)                     u18, restoring divider
   K   = min((a * Rn) >> 8, 65535)
   d   = (a * 21846) >> 16                    u9, 16QAM inner level
   K16 = min((d * Rn) >> 8, 65535)
   C   = 2 * d * K16                          u26

``a`` is the amplitude per part and ``N`` the complex noise variance, both in
the input LSB (``N`` in LSB squared). ``N`` is the mean of ``|r - a p|^2``,
taken with ``m`` rather than the rounded ``a`` to keep the rounding of ``a``
out of the variance. ``Nc`` bounds the scale at high SNR, where the LLRs
saturate anyway. The estimate starts in the clock after the last pilot of
the superframe has been summed and takes 23 clocks: ``m`` and ``S2/NP`` in
one clock, ``m * m``, ``a`` and ``d`` in the next, ``N`` in the next, then
18 clocks of a restoring shift-subtract divider of one quotient bit per
clock for ``Rn``, ``K`` and ``K16``, and ``C``. The last pilot lies in the
last ``ceil(PILOT_GAP/P)`` words of the superframe, so the estimate ends
after the next superframe's aligned word 0. ``K``, ``d``, ``K16``, ``C``,
``dmap_noise_var_x/y`` and ``dmap_amp_x/y`` (``a``) of the estimate of
superframe ``s`` therefore take their new values at aligned word 0 of
superframe ``s + 2`` and hold through it. A superframe whose word 0 was not
seen gives no estimate.

An estimate is used only when ``ctl_llr_en`` was high at every clock from
clock ``a`` of the measured superframe's aligned word 0 to clock ``a`` of
the aligned word 0 at which it is applied (section 4.11.3). Before frame
lock the pilots can be turned by a quarter or half turn, which gives ``a``
near zero or clamped to zero, and such an estimate would silence the LLRs
of a whole superframe. While ``ctl_llr_en`` is low, and before the first
estimate after reset, ``K = 4096``, ``dmap_noise_var`` and ``dmap_amp`` are
0, and ``d``, ``K16`` and ``C`` take start values that follow the pilot
level of their polarization.

The pilot level ``V`` of a polarization is a running mean of ``|I| + |Q|``
over the pilots, kept in u16 with 6 fraction bits. It does not depend on the
pilot's quadrant, so it is right before frame lock, and it does not feed the
equalizer, whose gain stays anchored by the fixed grid of dt_cpr. Every
aligned word that holds pilots (the slot classes of section 4.11.4, with the
``NS = max(1, P / PILOT_GAP)`` pilots of such a word at slots ``k *
PILOT_GAP``) updates it with the sum ``U`` of ``|I| + |Q|`` over those
pilots, whatever ``ctl_llr_en`` is:

.. code-block:: none

   U   = sum over the word's pilots of (|I| + |Q|)        u12
   V   = V + ((U * 2^6 / (2 NS) - V) >>> 5)                u16, 6 fraction bits
   a0  = clamp((V + 32) >> 6, 0, 1023)
   d0  = (a0 * 21846) >> 16                                u9
   K0  = min((d0 * 48771) >> 8, 65535)                     u16
   C0  = 2 * d0 * K0                                       u26

``U * 2^6 / (2 NS)`` is a left shift by ``6 - log2(2 NS)``, and the
difference is formed in 18 signed bits. ``V`` stays in ``[0, 2^15]``. The
terms ``U`` are formed at clock ``a+1`` of section 4.11.3 with the other
pilot terms, ``V`` takes its new value at ``a+2``, and ``d0``, ``K0`` and
``C0`` follow at ``a+3``, ``a+4`` and ``a+5``, each a register loaded every
clock from the one before. ``ctl_llr_en`` is registered before it is used
here, so ``K``, ``d``, ``K16`` and ``C`` are loaded with ``K = 4096`` and the
start values at every clock that follows a clock with ``ctl_llr_en`` low.
When ``ctl_llr_en`` is low for the last time at clock ``c``, the values in
use from ``c + 2`` on are therefore those of the start registers at clock
``c + 1``, until a pilot estimate applies. Reset loads ``V = 8064`` (``a0 =
126``), ``d0 = 42``, ``K0 = 1344`` and ``C0 = 112896``.

The update moves ``V`` by 1/32 of the difference, a time constant of 32
pilot words (64 clocks at ``P = 16``), so ``V`` has settled long before frame
lock. Corner pilots of 16QAM lie at three times the inner level, so ``d0``
puts the level-bit threshold ``2 d0`` at the measured level of the signal
for the first two superframes after a lock, and a residual gain error of
the equalizer moves the threshold with it. Noise raises the mean of ``|I|``
over ``a`` by less than 0.5% at the operating points (``a`` is more than
three noise standard deviations). ``K = 4096`` is the exact scale for ``a
= 80`` at an Es/N0 of 10 dB (``N = 1280``), near the QPSK operating point,
and ``K0`` is the exact scale for ``N = 344``, an Es/N0 of 15 dB at ``d0 =
33``.

``dmap_pilot_err_x/y`` counts the pilot bits of one superframe whose hard
decision (a bit is 1 when its part is negative) differs from the known bit,
over every pilot of the superframe. It is loaded when aligned word
``FRAME_LEN/P - 1`` of a superframe whose word 0 was seen passes, and holds
until the next superframe ends. It saturates at 65535 and is 0 after reset.

4.11.6 Output stream
~~~~~~~~~~~~~~~~~~~~

A superframe opens with its marker beat, which is sent when ``ctl_llr_en``
is high in the clock before the beat and was also high at every clock from
clock ``a`` of the superframe's aligned word 0 to clock ``a`` of the
marker's aligned word (section 4.11.3). Every later beat of the superframe
is sent while ``ctl_llr_en`` stays high.

The marker beat has ``tuser`` bit ``DT_TUSER_SOF`` set. When its own
training gave a timestamp, the marker also has bit ``DT_TUSER_TS_VALID`` set
and carries that timestamp in the field at ``DT_TUSER_TS_LSB``. Otherwise
both are zero. The unit keeps the last ``fsync_ts`` and a bit ``fresh``,
which ``fsync_ts_valid`` sets and every marker clears, at the beat stage
(clock ``a + 6`` of section 4.11.3) and whether the beat is sent or not.
When both fall on the same clock, ``fsync_ts_valid`` wins. The marker beat
takes ``fresh`` and the timestamp as they are in the clock of that stage,
so a timestamp counts when ``fsync_ts_valid`` came two or more clocks
before the marker beat. dt_fsync raises ``fsync_ts_valid`` 17 clocks after
the training enters it (section 4.8.8), which is at least 11 clocks before
its marker and long after the marker of the superframe before, so the
timestamp belongs to the same superframe. A training that dt_fsync does
not stamp (section 4.8.7) leaves ``fresh`` low at its marker. Every other
beat has ``DT_TUSER_TS_VALID`` and the timestamp at zero. The beat of
aligned word ``FRAME_LEN/P - 1`` has ``m_axis_tlast`` set and closes the
superframe. The count field at ``DT_TUSER_CNT_LSB`` holds the symbols per
polarization in the beat.

The superframe whose training gives dt_fsync its quadrant is never sent.
Its training and first pilots pass dt_cpr before the quadrant is applied,
dt_fsync takes no timestamp for that training (section 4.8.7), and the
quadrant, and with it ``ctl_llr_en``, comes after the superframe's aligned
word 0. The first superframe sent after frame lock is the next one. The
sequencer enters LOCKED on the timestamp of its training, so its marker
carries that timestamp with ``DT_TUSER_TS_VALID`` set, and its LLRs use the
initial scale of section 4.11.5 (``K = 4096``), because no superframe
before it was measured with LLRs enabled. The second superframe sent uses
the initial scale as well, and the estimate from the pilots of the first
scales the third.

When ``ctl_llr_en`` is low at clock ``c`` while a superframe is open, clock
``c + 1`` carries a closing beat with ``m_axis_tlast``, ``DT_TUSER_ABORT``,
a count of zero and zero data, whether or not aligned words still arrive. No
beat follows until a marker that meets the rule above. ``dmap_sf_open`` is
high on the marker beat and every clock after it, up to the clock before the
beat with ``m_axis_tlast``.

The sink must always accept. A beat is presented for one clock. If
``m_axis_tready`` is low in that clock, the beat is lost, ``dmap_drop_evt``
pulses in the next clock and ``dmap_drop_count`` increases by one,
saturating at 65535. ``ctl_drop_clear`` sets the count to zero, and a drop in
the same clock is not counted. This departs from AXI4-Stream on purpose,
because the receiver has no storage for a held beat.

4.11.7 Reset
~~~~~~~~~~~~

Reset clears every valid bit, ``m_axis_tvalid``, ``dmap_sf_open``,
``dmap_drop_count``, ``dmap_drop_evt``, the pilot sums, the monitors, the
timestamp register, ``fresh`` and the flags that record ``ctl_llr_en`` since the last
aligned word 0. It sets ``K``, ``d``, ``K16`` and ``C`` to their values
before the first estimate. Aligned words are formed again from the first
two valid words after reset.
