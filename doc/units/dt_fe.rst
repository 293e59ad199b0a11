4.1 dt_fe
---------

4.1.1 Design
~~~~~~~~~~~~

dt_fe turns the four ADC lanes into two polarizations of complex samples.
Each lane passes through its own skew correction (an integer sample select
followed by an 8-tap fractional interpolator) and DC removal. Each
polarization then has its Q lane orthogonalized against its I lane by
Gram-Schmidt, and all four lanes are scaled by their own gain. DC, gain and
the Gram-Schmidt coefficient are adapted by first-order loops that update
once per word and use no division. A power detector over the raw ADC input
drives the loss-of-signal flag.

Every data register loads only when it receives a valid word. A gap in
``adc_valid`` therefore does not enter the data path, and the interpolator
history after a gap holds the last valid samples before it. In this section
``w`` counts the valid words since reset, lane ``l`` (0 XI, 1 XQ, 2 YI, 3 YQ)
of word ``w`` holds the samples ``x_l(n)`` with ``n = 2P*w + k`` for
``k = 0 .. 2P-1``, and ``x_l(n) = 0`` for ``n < 0`` because the input
registers reset to zero. ``L = log2(2P)``.

4.1.2 Ports
~~~~~~~~~~~

The ports are listed in the following table. Widths use the names of the
shared parameter file.

====================== ====== ================ =================================
port                   dir    width            meaning
====================== ====== ================ =================================
clk                    in     1                word clock
rst_n                  in     1                datapath reset, active low
adc_valid              in     1                ADC word present
adc_data               in     DT_ADC_BUS_W     four lanes of 2P samples
ctl_fe_skew            in     4*DT_SKEW_W      lane skews, lane l at [9l +: 9]
ctl_fe_loop_en         in     3                loop enables (0 DC, 1 gain, 2 GS)
ctl_fe_loop_shift      in     12               loop steps k0, k1, k2
ctl_fe_gain_target     in     DT_SMP_W         target mean absolute value T
ctl_fe_los_thresh      in     DT_PWR_W         loss-of-signal threshold
fe_valid               out    1                output word valid
fe_x                   out    DT_SMP_BUS_W     X polarization, 2P {Q, I}
fe_y                   out    DT_SMP_BUS_W     Y polarization, 2P {Q, I}
fe_los                 out    1                loss of signal
fe_power               out    DT_PWR_W         mean input power
====================== ====== ================ =================================

The step fields are ``k0 = ctl_fe_loop_shift[3:0]`` (DC),
``k1 = ctl_fe_loop_shift[7:4]`` (gain) and ``k2 = ctl_fe_loop_shift[11:8]``
(Gram-Schmidt).

4.1.3 Skew correction
~~~~~~~~~~~~~~~~~~~~~

The skew ``s_l`` of lane ``l`` is the signed 9-bit field
``ctl_fe_skew[9l +: 9]`` in units of 1/64 sample (-256 to +255). It splits
into an integer part ``q_l = floor(s_l / 64)`` (-4 to +3) and a phase
``f_l = s_l mod 64`` (0 to 63), so ``s_l = 64 q_l + f_l``. The skew in use
for a word is the value of ``ctl_fe_skew`` at the clock the word is accepted,
and it applies to the whole interpolation window of that word.

The interpolator output is the exact sum

``u_l(n) = sum over j = 0 .. 7 of h[f_l][j] * x_l(n - 11 + q_l + j)``

in units of 2^-10 input LSB (21 bits signed). Output sample ``n`` of lane
``l`` therefore represents the input at position ``n - 8 + s_l/64``. A
positive skew takes the lane from a later input position, which compensates
a lane that arrives late. At zero skew ``u_l(n) = 1024 x_l(n - 8)``, which is
the sample-grid delay ``DT_FE_DLY_SMP`` of 8 samples. The window reaches back
15 samples, so the unit keeps the last 15 valid samples before the current
word.

The table ``h[f][j]`` holds 64 phases of 8 signed 12-bit taps with 10
fractional bits. It is a Kaiser-windowed sinc computed by the generator
script beside the table (``rtl/units/gen_dt_fe_taps.py``). With
``t = j - 3 - f/64``:

``c[f][j] = sinc(t) * I0(5 * sqrt(1 - (t/4)^2)) / I0(5)``

where ``sinc(t) = sin(pi t)/(pi t)`` and ``I0`` is the zeroth-order modified
Bessel function. Each tap is ``h[f][j] = floor(1024 c[f][j] / S_f + 0.5)``
with ``S_f`` the sum of ``c[f][j]`` over ``j``. Then the tap with the
largest ``c[f][j]`` (the lower index on a tie) absorbs the difference, so
that every phase sums to exactly 1024. Phase 0 is ``h[0][3] = 1024`` with all
other taps zero.

4.1.4 DC removal, orthogonalization and gain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane subtracts its DC state ``D_l`` (24 bits signed, units of 2^-14
input LSB) and rounds to the 12-bit DC-free sample

``v_l(n) = sat12(floor((u_l(n) - floor(D_l / 16) + 128) / 256))``

in units of 2^-2 input LSB. The I lanes (``l`` = 0 and 2) and the Q lanes
(``l`` = 1 and 3, with I partner ``i = l - 1`` and polarization ``p``) then
give the 10-bit outputs

``o_i(n) = sat10(floor((G_i * v_i(n) + 2048) / 4096))``

``o_l(n) = sat10(floor((G_l * v_l(n) - C_p * v_i(n) + 2048) / 4096))``

where ``G`` is the applied gain (16 bits unsigned, 12 fractional bits) and
``C_p`` the applied cross term (16 bits signed, 12 fractional bits). ``C_p``
equals the Q lane's gain times the Gram-Schmidt coefficient, so the Q output
is ``G_l (v_l - rho_p v_i)`` without a second multiply in series. At unity
gain and zero skew an 8-bit input ``x`` leaves as ``4x``, which maps the ADC
range onto the 10-bit output range.

Output sample ``k`` of ``fe_x`` is ``{o_1, o_0}`` and of ``fe_y`` is
``{o_3, o_2}``, packed as in the specification core, section 3.1.

The fixed-point formats are summarized in the following table.

=============== ====== ======== ======== ==================================
quantity        sign   width    frac     unit of the LSB
=============== ====== ======== ======== ==================================
x_l             s      8        0        input LSB
h[f][j]         s      12       10       tap weight
u_l             s      21       10       input LSB
D_l             s      24       14       input LSB
v_l             s      12       2        input LSB
g_l, G_l        u      16       12       gain
rho_p           s      16       14       Gram-Schmidt coefficient
C_p             s      16       12       gain
o_l             s      10       0        output LSB (1/4 input LSB at G=1)
=============== ====== ======== ======== ==================================

4.1.5 Adaptive loops
~~~~~~~~~~~~~~~~~~~~

Each valid word ``w`` gives exact sums over its ``2P`` samples ``n``. They
are formed by pipelined adder trees of four levels.

``S_l = sum of v_l(n)``

``A_l = sum of |o_l(n)|``

``R_p = sum of o_i(n) * o_q(n)`` for polarization ``p`` with I lane ``i``
and Q lane ``q``

The loop states are updated from these sums as follows, with ``floor`` as an
arithmetic shift and ``T = ctl_fe_gain_target``. A loop whose enable bit is
low holds its state.

``D_l <- sat24(D_l + floor(S_l * 2^12 / 2^(L + k0)))``

``g_l <- clamp(g_l + floor((T * 2^L - A_l) * 2^8 / 2^(L + k1)), 0, 65535)``

``rho_p <- sat16(rho_p + floor(R_p * 2^4 / 2^(L + k2)))``

Per word, the DC loop moves ``D`` by ``2^-k0`` of the measured mean, the gain
loop moves the gain by ``2^-(k1+4)`` per output LSB of mean error, and the
Gram-Schmidt loop adds ``2^(4-k2)`` times the mean product (in output LSB
squared) to ``rho`` in units of 2^-14. The loops see their
own correction six or nine words late, so the loop gain per word should stay
below about 0.15.

One clock after ``g`` and ``rho`` change, the applied values follow as
``G_l = g_l`` and ``C_p = sat16(floor((g_q * rho_p + 2^13) / 2^14))`` with
``q`` the Q lane of polarization ``p``. ``C_p`` is recomputed at every clock
from the current ``g`` and ``rho``, whether or not the Gram-Schmidt loop is
enabled.

The update timing, counted from the clock ``c`` at which word ``w`` is
accepted, is given in the following table. The enable, step and target in
use are the values at the update clock.

=================== ============ ============= ==============================
loop                update clock new value at  first word that uses it
=================== ============ ============= ==============================
DC (D)              c + 8        c + 9         accepted at c + 6 (w + 6)
gain, GS (g, rho)   c + 11       c + 12        accepted at c + 9 (w + 9)
applied (G, C)      c + 12       c + 13        accepted at c + 9 (w + 9)
=================== ============ ============= ==============================

A word accepted at clock ``c'`` is processed with ``D`` as held at clock
``c' + 3`` and with ``G`` and ``C`` as held at clock ``c' + 4``. The word
counts in the last column hold while the input is continuous. An invalid
word causes no update.

4.1.6 Loss of signal and power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The power detector works on the raw ADC samples. For each valid word the sum
``Q_w`` of ``x^2`` over the four lanes and ``2P`` samples is formed by a
five-level adder tree. A window accumulates 16 consecutive valid words, and
at the sixteenth the result is

``fe_power = min(65535, floor(sum of Q_w over the window / 2^(L + 4)))``

which is four times the mean square of one real sample (unit 1/4 input
LSB squared). The window then restarts. An invalid word reaching the
accumulator clears the partial window, leaves ``fe_power`` unchanged and
sets the power state to LOS.

At each window end the power state is set to LOS when
``fe_power < ctl_fe_los_thresh`` and cleared when
``fe_power >= 2 * ctl_fe_los_thresh``. Between the two it holds. The word
accepted at clock ``c`` reaches the accumulator at clock ``c + 7``, and the
new ``fe_power`` and power state are visible from clock ``c + 8``.

``fe_los`` at clock ``t`` is high when the power state is LOS at clock ``t``
or when ``adc_valid`` was low at any clock from ``t - 7`` to ``t - 1``. It
therefore rises one clock after ``adc_valid`` falls, and after a gap it stays
high until a full window of 16 valid words reaches twice the threshold.

4.1.7 Latency and reset
~~~~~~~~~~~~~~~~~~~~~~~

``fe_valid`` at clock ``t`` equals ``adc_valid`` at clock ``t - 6``
(``DT_LAT_FE``). Output sample ``k`` of the word leaving at clock ``t`` is
the interpolated input at position ``2P (t - 6) + k - 8 + s_l/64`` on the
grid of valid words.

The reset values are listed in the following table. The data pipeline after
the input registers has no reset, and its contents are qualified by the
valid bits.

==================== ==================================
state                reset value
==================== ==================================
input and history    0
D_l                  0
g_l, G_l             4096 (unity)
rho_p, C_p           0
valid pipeline       0
power window         empty
power state          LOS
fe_power             0
fe_los               1
==================== ==================================
