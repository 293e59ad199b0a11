4.5 dt_tr
---------

4.5.1 Design
~~~~~~~~~~~~

dt_tr measures the sampling phase from the clock tone in the compensated
band-edge bins of dt_cdc and removes it from the sample stream with a cubic
Lagrange interpolator. The clock-tone sum ``C`` over both polarizations
turns by one full turn per symbol of delay, so ``arg(C)`` gives the phase
once per block. The measured phase is smoothed by a first-order filter and
carried unwrapped across blocks, so it does not slip when it crosses half a
symbol. The interpolator removes the residual phase, which is the smoothed
phase minus the target phase, over a range of ±2 samples. The target phase
collects dt_eqa's recentering shifts of one sample each.

A PI loop steers the synthesizer word so that the smoothed phase settles at
zero. Its delay model is a line of the words sent but not yet seen in the
smoothed phase, which covers the synthesizer latency and the fixed latency
of the receive path, and the phase that their proportional parts will still
add is summed into the error. The integrator stops at a programmable rail.
With the loop disabled, ``synth_freq`` is ``ctl_synth_base`` registered and
a clock offset moves the measured phase steadily.

The smoothing and the loop run in one of two gears. The acquisition gear
pulls in the clock offset quickly. Once the sequencer has reached its DD
states the tracking gear takes over, with a smoothing time constant sixteen
times as long and a sixteenth of the proportional gain, so that the sampling
phase stays still between trainings and the timestamp can be taken from it.

Phases are in 1/1024 symbol (512 per sample) unless stated. Two samples per
symbol are assumed throughout.

4.5.2 Ports
~~~~~~~~~~~

The ports are listed in the following table.

================== ===== ============= ==========================================
port               dir   width         function
================== ===== ============= ==========================================
clk                in    1             clock
rst_n              in    1             asynchronous reset, active low
cdc_valid          in    1             input word valid
cdc_x              in    DT_SMP_BUS_W  X samples, ``2P`` x {Q, I} of 10 bits
cdc_y              in    DT_SMP_BUS_W  Y samples, ``2P`` x {Q, I} of 10 bits
cdc_edge_valid     in    1             band-edge block valid
cdc_cmp_edge       in    DT_EDGE_BUS_W compensated band-edge bins
ctl_synth_base     in    DT_SYNTH_W    base synthesizer word
ctl_tr_loop_en     in    1             timing loop enable
ctl_tr_kp          in    4             ``KP``, proportional shift
ctl_tr_ki          in    4             ``KI``, integral shift
ctl_tr_synth_lat   in    6             ``L``, synthesizer latency in clocks
ctl_tr_rail        in    23            ``RAIL``, integrator rail in word units
ctl_eq_mode        in    2             equalizer mode, 3 in the DD states
eqa_shift_req      in    1             recentering request, one clock
eqa_shift_dir      in    1             recentering direction
tr_valid           out   1             output word valid
tr_x               out   DT_SMP_BUS_W  interpolated X samples
tr_y               out   DT_SMP_BUS_W  interpolated Y samples
tr_phase           out   DT_TPHASE_W   phase applied to the output word
tr_shift_ack       out   1             first word with a new target
tr_shift_dir       out   1             direction of the acknowledged move
tr_seam_x          out   DT_CPX_W      X seam sample, ``{Q, I}`` of 10 bits
tr_seam_y          out   DT_CPX_W      Y seam sample, ``{Q, I}`` of 10 bits
tr_lock            out   1             timing lock
synth_freq         out   DT_SYNTH_W    synthesizer frequency word
================== ===== ============= ==========================================

The band-edge elements are packed as in section 4.4.2.

4.5.3 Phase detector
~~~~~~~~~~~~~~~~~~~~

For every block on ``cdc_cmp_edge`` the tone products ``S(j)`` are formed as
in section 4.4.3 and summed exactly, ``C = sum over j of S(j)``. The angle of
``C`` is taken by a vectoring CORDIC of 28-bit signed ``x`` and ``y`` and a
21-bit angle ``z`` in 2^-20 turn:

1. ``x = Re C``, ``y = Im C``, ``z = 0``. If ``x < 0`` the vector is turned
   half a turn, ``x = -Re C``, ``y = -Im C``, ``z = 2^19``.
2. For ``i = 0 .. 15``, with ``d = +1`` if ``y >= 0`` and ``d = -1``
   otherwise: ``x' = x + d*(y >>> i)``, ``y' = y - d*(x >>> i)``,
   ``z' = z + d*a(i)`` with ``a(i) = floor(2^20 * atan(2^-i) / (2*pi) + 0.5)``.
3. ``theta = ((z + 8) >>> 4) mod 2^16``, a signed 16-bit angle in 2^-16 turn.

The constants ``a(i)`` are in ``rtl/units/dt_tr_atan_rom.v``, written by
``rtl/units/dt_cde_tr_rom_gen.py``. A delay of the signal by ``tau`` symbols
turns ``C`` by ``-tau`` turns, so the measured phase is
``m = (-4 * theta) mod 2^18``, a signed 18-bit value in 2^-18 symbol.

``C`` is the trace of the 2x2 matrix of tone products between the
polarizations. First-order PMD with a differential delay ``tau`` turns that
matrix by a unitary factor whose trace is ``2*cos(pi*tau/T)``, so the tone
fades by the same factor at every PMD angle and SOP, and without bias when
the two principal states carry equal power. At 25.6 GBd and 15 ps of DGD the
factor is 0.36, which raises the phase noise of a block about threefold. The
tone vanishes at a DGD of half a symbol (19.5 ps). PDL weights the trace
toward the stronger principal state, so with DGD and PDL together the
measured phase moves toward that state's delay. The determinant of the same
matrix keeps its magnitude under DGD, SOP and PDL but gives the phase only
modulo half a symbol. It is not built.

4.5.4 Smoothing
~~~~~~~~~~~~~~~

The smoothed phase ``s`` is 24 bits signed in 2^-18 symbol, 8 bits finer
than the reported phase. The first block after reset that is not weak
(section 4.5.6) loads ``s = m``. Every later block that is not weak updates

``e = (m - s) mod 2^18``, taken as signed 18 bits

``s = s + ((e + 2^(k-1)) >>> k) - W``

where ``W`` comes from ``s`` before the update: ``W = 2^18`` if
``s >= 2^18``, ``W = -2^18`` if ``s < -2^18`` and ``W = 0`` otherwise.
Because the error wraps at half a symbol and ``s`` does not, ``s`` is the
unwrapped phase within one symbol of zero. ``W`` drops one symbol at a time
the drift that builds up while the loop is open, so the loop closes on an
error of at most about one symbol. ``s`` stays within ±(2^18 + 2^13) and
needs no saturation. The filter shift ``k`` is 4 in the acquisition gear
and 8 in the tracking gear, with the gear ``G`` of section 4.5.9 at the
clock of the update, which is the clock before the new ``s`` is present
(section 4.5.8, step 3). A weak block leaves ``s`` as it is, because its
phase is close to uniform over a symbol and would walk ``s`` by about 1/1024
symbol per block in the tracking gear. It still counts as an update of
``u`` for the lock window. The phase in 1/1024 symbol is
``u = sat16((s + 128) >>> 8)``, and a step of ``W`` moves
it by 1024.

For a block presented at clock ``t_e``, the new ``u`` is used by the words
presented from clock ``t_e + 23 + TL`` on, with ``TL`` as in section 4.4.6.

4.5.5 Interpolator
~~~~~~~~~~~~~~~~~~

The target phase ``g`` is 16 bits signed and resets to 0. The phase applied
to a word presented at clock ``t_w`` comes from ``u`` and ``g`` at that clock:

``r = u - g`` (17 bits), ``rho = clamp(r, -1024, +1024)``

``a = rho >>> 9`` (-2 to +2), ``mu = rho - 512*a`` (9 bits, 0 to 511)

Let ``x[n]`` be one part (I or Q) of one polarization, where the word
presented at ``t_w`` holds ``n = 2P*t_w + k`` for ``k = 0 .. 2P-1`` and the
samples below ``2P*t_w`` are those of the previous valid word. Output sample
``k`` is

``acc = sum over q = -1 .. 2 of w_q(mu) * x[2P*t_w + k - 4 + a + q]``

``y[k] = sat10((acc + 2^11) >>> 12)``

with the Lagrange weights ``w_q(mu) = floor(4096 * L_q(mu/512) + 0.5)``,
14-bit signed, where for ``v = mu/512``:

``L_-1(v) = -v(v-1)(v-2)/6``, ``L_0(v) = (v+1)(v-1)(v-2)/2``,
``L_1(v) = -(v+1)v(v-2)/2``, ``L_2(v) = (v+1)v(v-1)/6``

The weights are exact rationals before rounding. They form a 512-entry
constant table, ``rtl/units/dt_tr_weight_rom.v``, written by
``rtl/units/dt_cde_tr_rom_gen.py``. At ``mu = 0`` the weights are
``(0, 4096, 0, 0)``, so ``y[k] = x[2P*t_w + k - 4 + a]``. Because ``mu`` is
common to every sample of a word, the Farrow polynomials are evaluated once
per word into the four weights, and every sample is a 4-tap filter.

The word leaves at ``t = t_w + DT_LAT_TR`` with ``tr_phase = rho``
(sign-extended to 16 bits), so output sample ``k`` stands for the input at
position ``2P*(t - DT_LAT_TR) + k - DT_TR_DLY_SMP + rho/512`` with
``DT_TR_DLY_SMP = 4``. The window reaches 7 samples into the previous word.
A positive phase takes the samples from a later position, which compensates
a signal that arrives late.

The same formula with ``k = -1`` gives the seam sample of the word, which
leaves with it on ``tr_seam_x`` and ``tr_seam_y``. Its window lies wholly in
the earlier words and reaches 8 samples back, one more than the output
samples. It is formed for every word and used by dt_mimo only at a
recentering move (section 4.5.7).

4.5.6 Timing lock
~~~~~~~~~~~~~~~~~

Lock is judged over windows of 64 updates of ``u``. The first update after
reset opens a window and records ``u`` as its reference. At the 64th update
of a window ``tr_lock`` becomes 1 if the window was clean and
``|u - reference|`` is within the tolerance, and 0 otherwise, and the next
update opens a new window. The tolerance is 64 (1/16 symbol) while
``tr_lock`` is 0 and 256 (1/4 symbol) while it is 1. The wider hold
tolerance keeps the noise of the smoothed phase from dropping the lock. In
the records of ``make test`` (``test_qpsk_cd_fixed_p16``, ``P = 16``, Es/N0
of 10 dB) that phase moves by 26 units RMS across one window, so a single
tolerance of 64 failed a few percent of the windows. A block is weak when
its CORDIC output ``x`` is below 256, which means a faded or missing tone. A
window is not clean when 16 or more of its 64 blocks were weak or when a
word was clamped during it. A lost tone makes every block weak, while a
15 ps DGD channel fades the tone below the limit in single blocks (one in
about 3,100 in the record of ``test_timestamp_across_cd`` at -2,400 ps/nm),
which must not drop the lock. A weak block also leaves ``s``, the loop and
the gear as they are (sections 4.5.4, 4.5.8 and 4.5.9). A clamp (``r`` outside
±1024) sets ``tr_lock`` to 0 at once. Lock therefore needs at least 64
blocks after reset or after a clamp.

An update of ``u`` takes place in the clock after the one at which its new
``s`` is present (step 3 of section 4.5.8), and ``tr_lock`` takes the result
of a window at the end of that clock. For the 64th new ``s`` of a window,
present at clock ``c``, the new ``tr_lock`` is therefore present from clock
``c + 2``, and the loop update of that block (step 4, at ``c + 1``) still
sees the old value. A word presented at ``t_w`` with ``r`` outside ±1024
sets ``tr_lock`` to 0 at the end of ``t_w`` and makes the open window not
clean. A clamp in a clock at which no window is open (between the 64th
update of one window and the first of the next) counts against no window.

dt_cdc forms a block only from valid words, so a gap in ``adc_valid`` makes
no update, and ``tr_lock``, ``s``, the loop and the gear hold through it.
``fe_los`` is high from the clock after ``adc_valid`` falls until a full
power window after the gap (section 4.1.6), and the sequencer leaves its
locked states on it, so the held ``tr_lock`` is never acted on.

Note that blocks formed from noise alone, as in a loss of light with words
still arriving, are not weak at the limit of 256. Their CORDIC ``x`` was
651 or more in the records of ``test_weak_blocks_hold_phase`` at ``P = 16``,
so they update ``s`` and count in the lock window like any other block.

4.5.7 Recentering
~~~~~~~~~~~~~~~~~

``eqa_shift_req`` high at clock ``t_q`` changes the target at the end of
that clock: ``g = sat16(g + 512)`` when ``eqa_shift_dir`` is 1 (the target
moves one sample later) and ``g = sat16(g - 512)`` when it is 0 (one sample
earlier). The first word presented after ``t_q`` is the first to use the new
target. Its applied phase is 512 lower (direction 1) or higher (direction 0)
than it would have been, so its samples come from one input sample earlier
or later. ``tr_shift_ack`` is high with that word's ``tr_valid``, at
``t_q + 1 + DT_LAT_TR`` when words arrive on every clock. Requests on
several clocks before one word all apply to it, with one acknowledge.
``tr_shift_dir`` is the direction of the last of them and is defined only
while ``tr_shift_ack`` is high.

Let ``z[i]`` be the output sample at position ``i`` of the stream at the old
target and ``N`` the position of the acknowledged word's sample 0. In
direction 1 the acknowledged word holds ``z[N-1], z[N], ...``, so it repeats
the position of the last sample of the previous word. In direction 0 it
holds ``z[N+1], z[N+2], ...``, and ``z[N]`` is never output in a word. Its
seam sample (section 4.5.5) is ``z[N-2]`` in direction 1 and ``z[N]`` in
direction 0, because sample ``k = -1`` at a phase 512 higher lies at the
position of sample 0 at the old phase. dt_mimo uses the direction and, in
direction 0, the seam sample to keep the stream that it filters continuous
across the move (section 4.6.5).

These positions hold when the applied phase of the acknowledged word is
exactly 512 away from that of the word before it. The smoothed phase can
change between the two words by its normal update, which moves the seam
sample by the same small amount as the rest of the word. A word that is
clamped (section 4.5.6) moves by less than a sample, and two requests
before one word move it by two, and dt_mimo's edit of its history is then
not exact. dt_eqa makes one request per acknowledge.

dt_tr does not bound ``g`` beyond its 16-bit saturation. Note that the
margin from the applied phase to the clamp is ``1024 - |u - g|``, so it is
512 less the phase at ``|g| = 512``, and at ``|g| = 1024`` about half of the
words in lock clamp and ``tr_lock`` stays 0. With a fixed delay bias ``B``
of the channel (in 1/1024 symbol) the tap centroid settles at ``B - g``, so
the moves keep ``|g|`` at 512 or less while ``|B|`` is below 896. A larger
``|g|`` needs a second net move in the same direction, which only an
equalizer solution about a symbol off center would ask for.

4.5.8 Timing loop
~~~~~~~~~~~~~~~~~

A positive word raises the sampling frequency, which makes the measured
phase grow by ``P * w * 2^-32`` symbol per clock, that is ``w * 2^-PTW`` in
units of 2^-18 symbol with ``PTW = 14 - log2(P)``. The loop works on the
smoothed phase ``s`` and drives it to zero. Because ``s`` is unwrapped, drift
that built up before the loop was enabled is removed as well.

The loop registers change at the end of each clock as listed below. Every
shift is arithmetic (rounding toward minus infinity), and ``sat24`` clamps to
the 24-bit word range.

1. The line ``line[0..63]`` shifts every clock. ``line[0]`` takes
   ``p_sent``, the proportional part of the word in ``synth_freq`` during
   that clock, and ``line[i]`` takes ``line[i-1]``.
2. ``pend`` is the sum of ``line[i]`` for ``i < min(L + D, 64)``, with
   ``line`` and ``L`` taken three clocks earlier (a three-stage adder tree).
   ``D`` is the latency of the receive path given below.
3. At a clock on which a new ``s`` is present (clock ``t_e + 22 + TL`` for a
   block at ``t_e``), ``ep = sat24(s + (pend >>> PTW))``. Otherwise ``ep``
   holds.
4. At the clock after that, if ``ctl_tr_loop_en`` is 1 at that clock and the
   block of that ``s`` was not weak (section 4.5.6), the update below is
   made. Otherwise ``p``, ``I`` and the window registers below hold. The enable is not
   sampled at the clock of step 3, so an update whose ``s`` arrived one
   clock before the loop was enabled is applied.
5. Every clock ``w = sat24((I >>> 16) + p)``, and ``p_w = p``.
6. Every clock ``synth_freq = sat24(ctl_synth_base + w)`` and
   ``p_sent = p_w``.

The update of step 4 takes ``n = -ep`` and the gear ``G`` of section 4.5.9
at the clock of the update. The integrator ``I`` has 16 fractional bits and
clamps to ±``RAIL`` * 2^16, with ``RAIL`` taken at the same clock.

``p = sat24((n * 2^PTW) >>> (KP + 2 + 4G))``

``I = clamp(B + ((n * 2^(PTW+16)) >>> (KI + 5 + 8G)))``

``B`` is ``A`` when ``G`` rose at the end of the previous clock and ``I``
otherwise, so the tracking gear starts from the average of the integrator
rather than from its last value. The update clamps when the sum lies
outside the rail.

The average is formed over windows of 2048 updates in lock. The window
registers are the sum ``S`` (51 bits) and count ``N`` (11 bits) of the open
window, the count ``K`` (0 to 2) of windows completed, the mean ``M`` of the
last window, the average ``A`` and the agreement flag ``E``. ``M`` and ``A``
have 16 fractional bits, as ``I``. With ``I`` and ``M`` taken before the
update, they change as follows:

* if the update clamps, ``S``, ``N`` and ``K`` are set to 0;
* otherwise, if ``tr_lock`` is 1 at that clock and ``N`` is below 2047,
  ``S = S + I`` and ``N = N + 1``;
* otherwise, if ``tr_lock`` is 1, the window completes.
  ``M = (S + I) >>> 11``, ``A = (S + I + 2^11 * M) >>> 12``, ``E`` is 1 when
  ``-2^42 <= S + I - 2^11 * M < 2^42`` and 0 otherwise, ``K = min(K + 1, 2)``,
  and ``S`` and ``N`` are set to 0;
* otherwise the window registers hold.

``S``, ``N`` and ``K`` are also set to 0, and ``M``, ``A`` and ``E`` hold, at
the end of a clock in which ``dd`` falls (``dd`` of section 4.5.9 is 0 and
was 1 in the previous clock) or ``G`` falls by rule 3 of section 4.5.9. This
takes precedence over an update in the same clock.

``A`` is therefore the mean of the integrator over the last two windows,
and ``E`` is 1 when their means agree within 2^15 word units (7.6 ppm).
Consecutive window means of the acquisition gear differed by 1.5 to 5.6 ppm
on the 15 ps DGD channels of ``test_rms_phase_error_requirement_channel``
and ``test_timestamp_two_reacquisitions`` at ``P = 16``, so a tighter bound
would hold the gear back for several windows, while a pull-in or a change
of offset moves them by tens of ppm.
With ``K`` at 2 both windows lie after the last clamp, the last fall of
``dd`` and the last end of the tracking gear. The pull-in after a reset or
a change of the clock offset moves the integrator within one window, so the
means of that window and the next disagree and the tracking gear waits for
a further window. A running average would instead keep a tail of the
pull-in, which left the tracking gear to start 2 to 7 ppm off in the
records of ``test_rms_phase_error_requirement_channel`` and
``test_pull_in_at_range_edge`` at ``P = 16``.

While ``ctl_tr_loop_en`` is 0, ``I``, ``p`` and every window register are 0,
``synth_freq`` takes ``ctl_synth_base`` every clock and ``p_sent`` is 0, so
the line fills with zeros. The reset values of ``TR_CFG`` give
``KP + 2 = 6`` and ``KI + 5 = 13`` at ``L = 16``.

A word in ``synth_freq`` at clock ``t`` sets the sampling period of the ADC
word sampled at ``t + 1 + L``, and it is first seen in a new ``s`` at
``t + 1 + L + DT_LAT_FE + (F + 1) + 22 + TL``, with ``F`` and ``TL`` as in
sections 4.2.8 and 4.4.6. The line entry and the pending sum take four of
those clocks, so the window counts ``D = DT_LAT_FE + F + TL + 20`` clocks
beyond ``L``. The values per build are given in the following table.

====== ===== ==== =====
P      F     TL   D
====== ===== ==== =====
4      5     1    32
8      7     2    35
16     8     2    36
32     10    3    39
64     11    3    40
====== ===== ==== =====

Without the receive latency in the window the loop is unstable at the reset
gains, because about 40 clocks of delay are left outside its model. With
``L + D`` above 64 the oldest words are left out, which the loop tolerates
at the reset gains.

The rail bounds the integrator only. With a clock offset beyond the rail
the proportional part holds the rest, so the loop settles with a constant
smoothed phase of ``(offset - RAIL) * (2^(KP + 2) + min(L + D, 64)) * 2^-PTW``
units of 2^-18 symbol (offset and rail in word units) and keeps its lock.
At ``P = 16`` and the reset gains with ``L = 4``, a 100 ppm offset and a
rail of 80 ppm this is about 34/1024 symbol. Such a loop clamps the
integrator on most updates, so ``K`` never reaches the count that lets the
tracking gear start (section 4.5.9), and the loop stays in the acquisition
gear. The tracking gains would need about 17/1024 symbol for every ppm
beyond the rail. A rail only a little above the offset delays the tracking
gear as well, because the acquisition integrator wanders by tens of ppm on
a 15 ps DGD channel and every clamp restarts the count. ``RAIL`` should
therefore be at least the largest expected clock offset plus 60 ppm, that
is 160 ppm (687,195) for the ±100 ppm range, and even then the integrator
can touch it on the noisiest channels. The reset value of TR_RAIL leaves
the word range as the only limit and is the setting to use unless the
synthesizer needs a tighter one. When the rail is raised or the offset returns inside it,
the integrator moves on from the rail at once, because it was clamped and
not wound up.

4.5.9 Gears
~~~~~~~~~~~

The gear ``G`` (0 acquisition, 1 tracking) and the 8-bit run count ``R`` are
registers that change at the end of a clock. Let ``dd`` be 1 in a clock in
which ``ctl_eq_mode`` is 3, which the sequencer drives in DD, FRAME_LOCK
and LOCKED. Let ``near`` be 1 when ``-2^14 <= s < 2^14`` (within 1/16
symbol) and ``far`` be 1 when ``s >= 2^15`` or ``s < -2^15`` (beyond 1/8
symbol). The rules below are applied in order.

1. If ``dd`` is 0, or ``ctl_tr_loop_en`` is 1 and was 0 in the previous
   clock, ``G`` and ``R`` are set to 0.
2. Otherwise, at a clock at which a new ``s`` from a block that was not weak
   is present (step 3 of section 4.5.8), with ``G`` at 0: ``G`` is set to 1
   when ``near`` is 1 and either ``ctl_tr_loop_en`` is 1, ``K`` is 2, ``E``
   is 1, ``-2^30 <= I - A < 2^30`` and ``-2^12 <= s + (pend >>> PTW) < 2^12``,
   or ``ctl_tr_loop_en`` is 0 and ``tr_lock`` is 1. ``R`` stays 0.
3. Otherwise, at such a clock with ``G`` at 1: ``R`` is set to 0 when
   ``far`` is 0. When ``far`` is 1 and ``R`` is below 255, ``R`` counts up by
   one. When ``far`` is 1 and ``R`` is 255, ``G`` and ``R`` are set to 0.
4. At any other clock ``G`` and ``R`` hold.

``ctl_tr_loop_en``, ``K``, ``E``, ``I``, ``A``, ``pend`` and ``tr_lock`` are
taken at the clock of the new ``s``, which is before the loop update of that
``s``, so ``s + (pend >>> PTW)`` is the ``ep`` that step 3 of section 4.5.8
forms at that clock, before its saturation. The tracking gear therefore
starts only after 4096 updates in lock with the integrator off its rail, which also means only after ``tr_lock`` has been 1
since the last reset, and only at a smoothed phase within 1/16 symbol, so
the change of gear starts near the settled point. It ends when the smoothed
phase has stayed beyond 1/8 symbol for 256 new values in a row. Single
values beyond the limit do not end it, because with 15 ps of DGD the noise
that the acquisition gear leaves on ``s`` can pass the limit at the change
of gear. The end restarts the windows, so the tracking gear starts again
by rule 2 only after 4096 more updates in lock and with the phase back
within 1/16 symbol. A weak block changes neither ``G`` nor ``R``.

The bounds on ``I - A`` (2^14 word units, 3.8 ppm) and on the predicted
phase (1/64 symbol) keep the change of gear away from the moments at which
the acquisition integrator has wandered far from its average or the
proportional parts in flight are large. The words already sent when the
gear changes carry that integrator and those proportional parts. The delay
model of step 2 of section 4.5.8 sums only the proportional parts, which
the tracking gains then pull back at their own slow rate, and the
integrator part it does not see at all. At ``P = 16`` and ``L = 4`` the 44 clocks of words
in flight move the phase by about 0.7/1024 symbol for every ppm of ``I - A``,
so an acquisition integrator 50 ppm from its average would leave the
tracking gear to pull back about 35/1024 symbol. The acquisition
integrator and the predicted phase cross zero error many times in a window,
so the bounds delay the change of gear by a fraction of a window.

Rule 1 also ends the gear when the loop is enabled. With the loop disabled
the gear can rise on ``tr_lock`` alone while ``I`` is 0, and the tracking
gains would otherwise have to pull in the whole clock offset from an empty
integrator. The gears are listed in the following table.

========== ================ ========================== ==========================
gear       smoothing ``k``  proportional shift         integral shift
========== ================ ========================== ==========================
0          4                ``KP + 2``                 ``KI + 5``
1          8                ``KP + 6``                 ``KI + 13``
========== ================ ========================== ==========================

The integral gain falls by the square of the proportional factor, so the
loop keeps its damping while its bandwidth falls by a factor of 16. With the
loop enabled the heavier smoothing is stable only with the tracking gains,
which is why the two change together.

The tracking gear is sized for the tone noise of a 15 ps DGD channel. For
white phase noise of ``sigma`` per block, the smoothing leaves
``sigma * sqrt(2^-k / (2 - 2^-k))`` on ``u``, which is ``sigma / 5.6`` at
``k = 4`` and ``sigma / 22.6`` at ``k = 8``. At 15 ps of DGD and ``P = 16``
``sigma`` is about 245/1024 symbol (section 4.5.3), so the smoothing leaves
about 10.8/1024 symbol in the tracking gear against the 1/50 symbol
(20.5/1024) target. The wrap of the detector at half a symbol and the
wander of the loop add to this, to about 14 to 17/1024 in steady tracking
in the white-noise model of the Design Review, section 7, so the margin is
small. The acquisition
gear leaves about 44/1024 from the smoothing alone, which is why the target
is met only in the tracking gear.

Note that the integrator of the acquisition gear wanders by tens of ppm on
a 15 ps DGD channel. The average ``A`` that the tracking gear starts from
is taken over 4096 updates whose two halves agree, which narrows that error
to a ppm or two and leaves out the pull-in, or the move off the rail, that
opened the windows.
The tracking gains remove the rest over a few thousand clocks, and in that
time the applied phase lags the sampling phase by about 4/1024 symbol per
ppm of the remaining error. A large step of the clock offset in the
tracking gear can carry ``s`` past 1/8 symbol for 256 values, and the
acquisition gear then pulls it in and averages the integrator afresh until
rule 2 applies again.

The gear does not depend on ``ctl_tr_loop_en`` beyond rules 1 and 2. With
the loop disabled the tracking gear sets only the smoothing, whose lag
behind a clock offset grows sixteenfold, to about 4/1024 symbol per ppm at ``P = 16``. An
open-loop drift carries ``s`` past 1/8 symbol in time and ends the tracking
gear, which starts again whenever the drift brings ``s`` back within 1/16
symbol.

4.5.10 Reset
~~~~~~~~~~~~

A reset of dt_tr alone returns every register in the following table to its
value there, whatever the sequencer state. The sample pipeline is not reset,
and its output is ignored while ``tr_valid`` is low.

================ ======= ===================================================
register         reset   function
================ ======= ===================================================
tr_valid         0       output word valid
tr_phase         0       applied phase
tr_shift_ack     0       recentering acknowledge
tr_shift_dir     0       recentering direction
tr_lock          0       timing lock
synth_freq       0       synthesizer word
``s``            0       smoothed phase, loaded by the first block not weak
``g``            0       target phase
lock window      0       count, reference and flags of section 4.5.6
``G``            0       gear
``R``            0       far run count
previous inputs  0       ``dd`` and ``ctl_tr_loop_en`` of the previous clock
``p``, ``I``     0       loop proportional part and integrator
window           0       ``S``, ``N``, ``K``, ``M``, ``A`` and ``E``
line, ``pend``   0       delay model of section 4.5.8
``ep``, ``w``    0       predicted error and loop word
================ ======= ===================================================

The history of the previous word (8 samples per polarization) also resets
to 0. The seam samples belong to the sample pipeline and are not reset.
After a reset the loop runs in the acquisition gear, because the windows
count only updates made with ``tr_lock`` at 1, and the tracking gear needs
4096 of them even when ``ctl_eq_mode`` stays 3 throughout. In the receiver dt_tr
shares the datapath reset with dt_mimo and dt_eqa (section 4.7.9).
