4.4 dt_cde
----------

4.4.1 Design
~~~~~~~~~~~~

dt_cde estimates the chromatic dispersion of the link from the clock tone in
the raw band-edge bins of dt_cdc. An upper bin and the lower bin exactly
``Rs`` below it carry the same transmitted spectrum, so the product of an
upper bin of one polarization and the conjugate of a lower bin of either
polarization holds the clock tone. The four products of a bin form the 2x2
tone matrix. Dispersion rotates the whole matrix by a phase that is linear
in the bin index ``j``, with a slope proportional to the dispersion. For a
candidate dispersion ``D`` the unit removes the ramp that compensation with
``D`` would remove, sums each of the four entries coherently over ``j`` and
takes the sum of their powers, which is the squared Frobenius norm of the
summed matrix. The powers of ``2^B`` blocks are added, which makes the
metric blind to the timing phase and to an unlocked clock. The candidate
with the largest metric wins.

With the two transmitted polarizations uncorrelated and of equal power, the
expected tone matrix is ``s * J(u) * J(l)^H``, where ``J`` is the Jones
matrix of the link at the upper and lower frequency. Under first-order PMD
without PDL ``J(u) * J(l)^H`` is unitary for every ``j``, so its Frobenius
norm does not depend on the DGD, the SOP or the principal states. The trace
of the matrix, which is the sum over the two polarizations, would fade as
``cos(pi * Rs * DGD)`` when the principal states split the power, to 0.36 at
15 ps. Noise and the data pattern are incoherent over ``j`` in all four
entries, so a signal of noise alone still gives a flat metric.

PDL ``T`` makes the matrix ``s * T * V * T^H`` with ``V`` unitary, and its
norm then depends on where the principal states lie against the PDL axis.
With 15 ps of DGD and the principal states at 45 degrees to that axis, the
tone power is 0.83 times that of aligned states at 3 dB of PDL, 0.54 at
6 dB and 0.30 at 10 dB. The invariance is therefore stated for first-order
PMD without PDL.

A scan has two phases. The coarse phase covers 101 candidates from
``-10,000*P/64`` to ``+10,000*P/64`` ps/nm in steps of ``200*P/64`` ps/nm,
and both signs are scanned because a conjugated input shows the negated
dispersion. The refine phase covers 21 candidates in steps of ``20*P/64``
ps/nm from one coarse step below to one coarse step above the coarse peak.
Four candidates are evaluated in parallel, so one round of ``2^B`` blocks
serves four candidates. The coarse phase takes 26 rounds and the refine
phase 6 rounds. A flat coarse metric ends the scan with a failure and no
refine.

Every candidate of a scan is measured on the same ``2^B`` blocks. The first
round takes live blocks and writes their raw band-edge bins into a block
store, and every later round of both phases replays the store, one block per
clock, through the same tone products. Rounds therefore differ only in their
candidates, and a block that carries a strong tone lifts every candidate
alike. The refine peak is then mapped through a constant table that removes
the bias of the metric toward zero dispersion (section 4.4.7).

The datapath is pipelined and takes one block per clock. No CD bank is
filled for a candidate. At ``P`` = 4 and 8 each edge holds only 3 and 6
bins, and the metric is too flat to locate the dispersion reliably. These
sizes serve for bit-exact and protocol checks. At ``P = 16`` each edge holds
12 bins, and the peak metric of a clean signal is less than twice the
mean of the coarse metrics, so a scan at that size passes the flat test
only with ``R`` below its reset value of 32.

4.4.2 Ports
~~~~~~~~~~~

The ports are listed in the following table.

==================== ===== ============= =======================================
port                 dir   width         function
==================== ===== ============= =======================================
clk                  in    1             clock
rst_n                in    1             asynchronous reset, active low
cdc_edge_valid       in    1             band-edge block valid
cdc_raw_edge         in    DT_EDGE_BUS_W raw band-edge bins from dt_cdc
ctl_cde_start        in    1             start pulse
ctl_cde_blocks       in    4             ``B``, blocks per round are ``2^B``, at most 6
ctl_cde_flat_ratio   in    8             ``R``, flat threshold in 1/16 of mean
cde_busy             out   1             scan running
cde_done             out   1             one-clock pulse at the end of a scan
cde_fail             out   1             flat metric, valid with cde_done
cde_cd_value         out   DT_CD_W       estimated dispersion, signed ps/nm
==================== ===== ============= =======================================

With ``N = DT_NEDGE``, element ``(p*2 + e)*N + j`` of ``cdc_raw_edge`` is bin
``j`` of edge ``e`` of polarization ``p`` (0 X, 1 Y). Edge 0 is the upper
edge (bin ``P - M + j``), edge 1 the lower edge (bin ``3P - M + j``), with
``M = floor(N/2)``.
Each element is ``{Q, I}`` with both parts 16-bit two's complement. Below,
``U(p,j)`` is the upper and ``L(p,j)`` the lower element.

4.4.3 Tone matrix
~~~~~~~~~~~~~~~~~

For every ``j`` the four entries of the tone matrix are formed exactly, for
``a`` and ``b`` in {0, 1} (0 X, 1 Y):

``Z(a,b,j) = U(a,j) * conj(L(b,j))``, that is
``Re Z = uI*lI + uQ*lQ`` and ``Im Z = uQ*lI - uI*lQ`` (33 bits signed)

and each is rounded to a 20-bit entry:

``W(a,b,j) = sat20((Z(a,b,j) + 2^5) >>> 6)``, real and imaginary part
separately.

``sat20`` clamps to [-2^19, 2^19 - 1]. A part of ``Z`` is at most
``|U| * |L|``, so ``W`` saturates only when that product reaches
``2^25 - 32``, for example with both bins above 5,792 in magnitude.

4.4.4 Ramp phasors
~~~~~~~~~~~~~~~~~~

A candidate is an integer ``n`` on the refine grid, with the dispersion
``D = n * 20*P/64`` ps/nm. The CD bank for ``D`` multiplies bin ``k`` by
``exp(-j*2*pi*K_P*D*f(k)^2)`` (section 4.3.1), and
``f(u_j)^2 - f(l_j)^2 = 2P*(2j - 2M)``, so compensation with ``D`` rotates
every entry ``W(a,b,j)`` by ``-n*(2j - 2M)*h`` turns with

``h = K_P * 2P * 20*P/64`` with ``K_P = lambda^2 * (fs/(4P))^2 * 1e-3 / (2*c)``

where ``lambda = 1550 nm``, ``fs = 51.2 GS/s``, ``c = 299,792,458 m/s`` and
the factor 1e-3 converts ps/nm to s/m. The product does not depend on ``P``
and is ``h = 4.1031e-4`` turn. In 2^-24 turn it is the constant
``H = round(h * 2^24) = 6884``. The ramp below uses ``N - 2j`` in place of
``2M - 2j``. The two differ only at ``P = 4`` (odd ``N``), by a phase common
to all ``j`` that the power removes. The phase and the table index of
candidate ``n`` at bin ``j`` are

``theta(n,j) = (n * (N - 2j) * 6884) mod 2^24``

``idx(n,j) = ((theta(n,j) + 2^15) >> 16) mod 256``

The phasor ``(c, s)`` is entry ``idx`` of a 256-entry constant table,
``c = floor(2047*cos(2*pi*idx/256) + 0.5)`` and
``s = floor(2047*sin(2*pi*idx/256) + 0.5)``, both 12-bit signed. The table
is ``rtl/units/dt_cde_ramp_rom.v``, written by
``rtl/units/dt_cde_tr_rom_gen.py``.

4.4.5 Metric
~~~~~~~~~~~~

For every candidate ``n`` of a round and every block the following steps
are exact up to the stated rounding. The same phasor ``c + i*s`` of
``(n,j)`` rotates all four entries of bin ``j``.

``T(a,b,n,j)`` is ``W(a,b,j)`` times the phasor, that is
``Re T = Wr*c - Wi*s`` and ``Im T = Wr*s + Wi*c`` (32 bits signed)

``A(a,b,n) = sum over j = 0 .. N-1 of T(a,b,n,j)`` (exact, 38 bits signed)

``A'(a,b,n) = (A(a,b,n) + 2^13) >>> 14``, each part, which always fits
24 bits signed

``Q(n) = (sum over a, b of (Re A'^2 + Im A'^2) + 2^7) >> 8`` (41 bits
unsigned)

``M(n) = sum of Q(n) over the 2^B blocks of the round`` (47 bits unsigned)

Each part of ``T`` is below ``2^31`` in magnitude, so with ``N`` at most 48
each part of ``A'`` is at most ``48 * 2^17`` in magnitude and needs no
saturation. The eight squares and the rounding constant of ``Q`` sum to
below ``2^49``, so ``Q`` is below ``2^41``. The accumulator is 47 bits, which
holds the ``2^6`` blocks of a round of the largest ``Q``, so it cannot
overflow. The sums ``A`` are exact, so the adder tree shape does not
matter.

The scale of ``Q`` keeps the metric of noise alone many LSBs above zero
down to low bin levels. For lanes of rms ``sigma`` at the input of dt_cdc
the bins of a flat spectrum have an rms of ``32 * sigma * sqrt(2/(4P))``,
about 2.8 ``sigma`` at ``P = 64``, and the band-edge bins of a signal are
somewhat lower because of the roll-off. At the reset gain target of dt_fe
(mean absolute value 96, ``sigma`` near 120) that is a few hundred LSBs.
Noise alone of 32 LSB rms in the band-edge bins gives a mean ``M`` near
200 at ``P = 64`` and ``B = 6``.

4.4.6 Scan
~~~~~~~~~~

A scan starts at a clock ``t0`` with ``ctl_cde_start`` high. ``B`` and ``R``
are sampled at ``t0`` and held for the scan. A value of ``ctl_cde_blocks``
above 6 is taken as 6, the depth of the block store (64 blocks). A start
during a scan abandons it and starts again, so ``ctl_cde_start`` must be a
one-clock pulse. Held high it restarts the scan at every clock. A scan whose
round 0 never receives its blocks stays busy, and the sequencer's timeout of
CD_SCAN (section 4.12) ends it.

Coarse round ``r`` (0 to 25) evaluates candidate ``c`` (0 to 3) at
``n = (4r + c - 50) * 10``. Refine round ``r`` (0 to 5) evaluates
``n = n_c + 4r + c - 10``, where ``n_c`` is the coarse peak. Slots with
``4r + c > 100`` (coarse) or ``4r + c > 20`` (refine) are computed and
ignored.

Coarse round 0 uses the first ``2^B`` blocks presented after ``t0``, that
is at clocks after ``t0`` with ``cdc_edge_valid`` high. Block ``b`` of the
round (``b`` = 0 to ``2^B - 1``) is written to store entry ``b``. If the last
of these blocks is presented at clock ``t_l``, the clock ``t_l + 1`` is
idle, and coarse rounds 1 to 25 replay the store at clocks ``t_l + 2`` to
``t_c = t_l + 1 + 25 * 2^B``, one entry per clock in the order ``b`` = 0 to
``2^B - 1`` for every round. After the coarse peak is known, refine rounds 0
to 5 replay the store in the same order at clocks ``t_c + 13 + TL`` to
``t_f = t_c + 12 + TL + 6 * 2^B``, where ``TL = ceil(ceil(log2 N) / 2)`` is
the number of adder tree stages. Blocks presented after ``t_l`` are ignored,
and a missing block (``cdc_edge_valid`` low) during round 0 delays the scan
without other effect. The store returns the raw bins exactly, so the
replayed blocks give the ``W(a,b,j)`` of section 4.4.3 that they gave when
live, and ``M(n)`` of every candidate of the scan is the sum of ``Q(n)``
over the same ``2^B`` blocks.

In each phase the peak is the candidate with the largest ``M``. A candidate
replaces the running peak only if its metric is strictly larger, so a tie
goes to the smaller ``n``.

4.4.7 Flat test and result
~~~~~~~~~~~~~~~~~~~~~~~~~~

After the coarse phase, with ``Ms`` the sum of ``M`` over the 101 coarse
candidates, the metric is flat when ``R`` is not 0 and either

``1616 * M(n_c) < R * Ms``

which is the peak below ``R/16`` times the mean of the coarse metrics
(1616 = 16 * 101), or

``Ms < 2^13``

which holds for an input of zeros and for bins too weak to carry a tone
through the rounding of section 4.4.5 (noise alone below about 26 LSB rms
in the band-edge bins at ``P = 64``). ``R = 0`` never fails. The compares
are exact with no division. ``Ms`` is below ``101 * 2^47`` and is held in
54 bits, ``1616 * M(n_c)`` in 58 bits and ``R * Ms`` in 62 bits. A flat
metric ends the scan with ``cde_fail`` set and the coarse peak ``n = n_c``
in ``cde_cd_value``, with no correction.

Otherwise the refine phase runs, and its peak ``n_f`` (from -510 to +510)
is corrected to

``n = sign(n_f) * Tb(P, |n_f|)``

where ``Tb`` is the constant table ``dt_cde_bias`` in
``rtl/include/dt_cde_bias.vh``, 511 entries of 10 bits for each size ``P``
(4, 8, 16, 32 and 64), written by ``rtl/include/dt_cde_bias.py``. An entry is
the true dispersion whose expected refine peak is ``|n_f|``. The generator
forms the expected clock tone ``E[S(j)]`` of one polarization of random unit
symbols for a fiber of every true ``n`` from 0 to 510 in floating point
(root-raised-cosine pulses of roll-off 0.2, the link dispersion, the
4P-sample window of dt_cdc and the band-edge bins), takes the continuous
peak of ``|sum of E[S(j)] * exp(i*2*pi*theta(n,j))|^2`` averaged over
carrier offsets of -1.25, 0 and +1.25 GHz, and inverts that curve by linear
interpolation, rounded to the nearest integer. The expected peak of
``n = 510`` lies below 510, and the entries above it continue with unit
slope, ``Tb = 510 + |n_f| - peak(510)``. The expected tone matrix is
``E[S(j)]`` times a matrix that does not depend on ``j`` (the identity
without PMD, a unitary matrix under first-order PMD), so the expected
metric of section 4.4.5 has the same peak and the table serves it
unchanged. The band-edge bins do not lie symmetrically about the two band
edges, so the expected peak of a negative dispersion differs slightly from
that of the positive one. The table is formed for positive dispersion, the
sign of standard fiber, and serves both signs.

In both cases the reported value is

``cde_cd_value = (5P * n + 8) >>> 4``

which is ``n * 20*P/64`` ps/nm, exact for ``P >= 16`` and rounded half up at
``P`` = 4 and 8.

4.4.8 Outputs and timing
~~~~~~~~~~~~~~~~~~~~~~~~

``cde_busy`` is high from ``t0 + 1`` to the clock before ``cde_done``.
``cde_done`` is high for one clock. ``cde_fail`` and ``cde_cd_value`` change
only when ``cde_done`` rises and hold until the next one. ``cde_fail`` is
low after a refine. The clocks of the end of a scan, with ``t_c`` and
``t_f`` from section 4.4.6, are given in the following table.

============== ==========================
event          clock of ``cde_done``
============== ==========================
flat metric    ``t_c + 13 + TL``
refine done    ``t_f + 13 + TL``
============== ==========================

The stages of the metric pipeline are given in the following table for a
block taken at clock ``t``, live or replayed. The phasors of the candidates
come from their index register at ``t + 2`` and the table output register at
``t + 3``, in step with ``W``.

=================== ==============================================
clock               step
=================== ==============================================
``t + 1``           input register (live) or store read data (replayed)
``t + 2``           ``Z(a,b,j)``, two 16 x 16 products per part in one
                    carry-save tree and one carry-propagate add
``t + 3``           ``W(a,b,j)``, rounded and saturated
``t + 4``           ``T(a,b,n,j)``, two 20 x 12 products per part in one
                    carry-save tree and one carry-propagate add
``t + 4 + TL``      ``A(a,b,n)``, two tree levels per stage
``t + 5 + TL``      ``A'(a,b,n)``
``t + 6 + TL``      the eight squares of each candidate
``t + 7 + TL``      ``Q(n)``, a carry-save tree of the eight squares and
                    the rounding constant, then one carry-propagate add
``t + 8 + TL``      ``M(n)``
=================== ==============================================

The stages of the end of the coarse phase are given in the following
table, with ``t_c`` the clock of the last replayed coarse block.

=================== ==============================================
clock               step
=================== ==============================================
``t_c + 8 + TL``    ``M(n)`` of the last coarse round
``t_c + 9 + TL``    pairwise compare and pair sums of ``M``
``t_c + 10 + TL``   round winner and round sum of ``M``
``t_c + 11 + TL``   coarse peak ``n_c``, ``M(n_c)`` and ``Ms``
``t_c + 12 + TL``   ``1616 * M(n_c)`` and ``R * Ms``
``t_c + 13 + TL``   ``cde_done`` if flat, else the first refine block
=================== ==============================================

The stages of the end of the refine are given in the following table, with
``t_f`` the clock of the last replayed block.

=================== ==============================================
clock               step
=================== ==============================================
``t_f + 1``         input stage of the metric pipeline
``t_f + 7 + TL``    ``Q(n)`` of the last block
``t_f + 8 + TL``    ``M(n)`` of the last round
``t_f + 9 + TL``    pairwise compare of the four candidates
``t_f + 10 + TL``   round winner
``t_f + 11 + TL``   running peak ``n_f``
``t_f + 12 + TL``   table entry and sign of ``n``
``t_f + 13 + TL``   ``cde_done``, ``cde_cd_value``
=================== ==============================================

With blocks on every clock a full scan takes ``32 * 2^B + 26 + 2*TL``
clocks from ``t0`` to ``cde_done``, that is 2,080 clocks at ``P = 64`` and
``B = 6``, within the 2,100-clock budget of the acquisition plan. Only the
``2^B`` live blocks of round 0 can be delayed by missing blocks. The
checker asserts this bound whenever ``cdc_edge_valid`` stays high through
round 0.

The block store is a one-port RAM wrapper (``dt_ram_1p``) of 64 words of
``DT_EDGE_BUS_W = 128 * N`` bits, 6,144 bits at ``P = 64``. A live block of
round 0 is written from the input register at the clock after it is
presented, at the entry given by its index ``b``. A replayed block is read
at the clock of its round slot, and the registered read data of the wrapper
stand in the place of the input register at the next clock, so live and
replayed blocks enter the tone products at the same stage. The idle clock
``t_l + 1`` takes the write of the last live block, so the store is never
written and read in the same clock, which the checker asserts.

4.4.9 Accuracy
~~~~~~~~~~~~~~

Two effects move the refine peak away from the true dispersion.

The first is the spread from the transmitted data. The clock tone of a block
depends on the symbols in it, and near the peak the metric is flat. With
every candidate measured on the same blocks the spread comes only from the
2^B blocks themselves, and the noise is not the main part of it. The data
pattern adds incoherent power to all four entries of the tone matrix, and at
``P = 16`` each edge has a quarter of the bins of ``P = 64``, so the spread
is larger there. Only more blocks per scan would reduce it, which the store
depth and the scan budget do not allow at ``B = 6``. First-order PMD does
not move the expected peak, because it gives the same tone matrix for every
``j``.

The second is a bias toward zero dispersion, which the table of section
4.4.7 removes. A bin of the block transform sees the spectrum through the
window kernel, whose main lobe is two bins wide. The tone occupies only the
roll-off band of ±0.1 ``Rs`` around each band edge, and its amplitude falls
to zero at the edges of that band. The kernel averages the dispersion phase
over neighbouring frequencies weighted by that amplitude, which pulls the
phase of every bin toward the middle of the band and flattens the ramp. The
expected peak lies about 1.5 refine steps short of the true value at
``P = 64`` and about 24 refine steps (120 ps/nm) short at ``P = 16``, where
the bins are four times wider. At ``P = 64`` the expected peak moves by
less than one refine step over carrier offsets of ±2.5 GHz. At ``P = 16`` it
moves by up to about 15 refine steps (75 ps/nm) over ±2.5 GHz and about 7
within ±1.25 GHz, which the table, averaged over -1.25, 0 and +1.25 GHz,
leaves as an error of the ``P = 16`` scan.

The scan finds the sign of the dispersion in every case, including the
negated dispersion of a conjugated input (IQ swap). A residual of one
coarse step at ``P = 64`` (200 ps/nm) spreads the band over about 1.3
symbols, which the 15 half-symbol taps of the equalizer can take up. The
measured errors at ``P = 64`` and ``P = 16`` are listed with the unit test
of the Verification Plan.

4.4.10 Reset
~~~~~~~~~~~~

The reset values are given in the following table. The datapath registers
are not reset. Their contents are ignored until a scan uses them.

================ =======
signal           reset
================ =======
cde_busy         0
cde_done         0
cde_fail         0
cde_cd_value     0
================ =======
