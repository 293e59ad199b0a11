4.4 dt_cde
----------

4.4.1 Design
~~~~~~~~~~~~

dt_cde estimates the chromatic dispersion of the link from the clock tone in
the raw band-edge bins of dt_cdc. An upper bin and the lower bin exactly
``Rs`` below it carry the same transmitted spectrum, so their product
``X(u_j) * conj(X(l_j))`` is the clock tone. Dispersion rotates that product
by a phase that is linear in ``j``, with a slope proportional to the
dispersion. For a candidate dispersion ``D`` the unit removes the ramp that
compensation with ``D`` would remove, sums the products coherently over
``j`` and both polarizations, and takes the power of the sum. The powers of
``2^B`` blocks are added, which makes the metric blind to the timing phase
and to an unlocked clock. The candidate with the largest metric wins.

A scan has two phases. The coarse phase covers 101 candidates from
``-10,000*P/64`` to ``+10,000*P/64`` ps/nm in steps of ``200*P/64`` ps/nm,
and both signs are scanned because a conjugated input shows the negated
dispersion. The refine phase covers 21 candidates in steps of ``20*P/64``
ps/nm from one coarse step below to one coarse step above the coarse peak.
Four candidates are evaluated in parallel from the same blocks, so one round
of ``2^B`` blocks serves four candidates. The coarse phase takes 26 rounds
and the refine phase 6 rounds. A flat coarse metric ends the scan with a
failure and no refine.

The datapath is pipelined and takes one block per clock. No CD bank is
filled for a candidate. At ``P`` = 4 and 8 each edge holds only 3 and 6
bins, and the metric is too flat to locate the dispersion reliably. These
sizes serve for bit-exact and protocol checks.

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
ctl_cde_blocks       in    4             ``B``, blocks per round are ``2^B``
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

4.4.3 Clock-tone products
~~~~~~~~~~~~~~~~~~~~~~~~~

For every ``j`` the tone products of the two polarizations are formed
exactly and added:

``Z(p,j) = U(p,j) * conj(L(p,j))``, that is
``Re Z = uI*lI + uQ*lQ`` and ``Im Z = uQ*lI - uI*lQ`` (33 bits signed)

``S(j) = sat20((Z(0,j) + Z(1,j) + 2^5) >>> 6)``, real and imaginary part
separately.

``sat20`` clamps to [-2^19, 2^19 - 1]. With the bin scale of dt_cdc a typical
``S`` is near 2^13, which leaves a factor of 8 in amplitude before it
saturates. dt_tr uses the same ``S(j)`` on the compensated bins.

4.4.4 Ramp phasors
~~~~~~~~~~~~~~~~~~

A candidate is an integer ``n`` on the refine grid, with the dispersion
``D = n * 20*P/64`` ps/nm. The CD bank for ``D`` multiplies bin ``k`` by
``exp(+j*2*pi*K_P*D*f(k)^2)``, and ``f(u_j)^2 - f(l_j)^2 = 2P*(2j - 2M)``, so
compensation with ``D`` rotates ``S(j)`` by ``n*(2j - 2M)*h`` turns with

``h = K_P * 2P * 20*P/64`` with ``K_P = lambda^2 * (fs/(4P))^2 * 1e-3 / (2*c)``

where ``lambda = 1550 nm``, ``fs = 51.2 GS/s``, ``c = 299,792,458 m/s`` and
the factor 1e-3 converts ps/nm to s/m. The product does not depend on ``P``
and is ``h = 4.1031e-4`` turn. In 2^-24 turn it is the constant
``H = round(h * 2^24) = 6884``. The ramp below uses ``2j - N`` in place of
``2j - 2M``. The two differ only at ``P = 4`` (odd ``N``), by a phase common
to all ``j`` that the power removes. The phase and the table index of
candidate ``n`` at bin ``j`` are

``theta(n,j) = (n * (2j - N) * 6884) mod 2^24``

``idx(n,j) = ((theta(n,j) + 2^15) >> 16) mod 256``

The phasor ``(c, s)`` is entry ``idx`` of a 256-entry constant table,
``c = floor(2047*cos(2*pi*idx/256) + 0.5)`` and
``s = floor(2047*sin(2*pi*idx/256) + 0.5)``, both 12-bit signed. The table
is ``rtl/units/dt_cde_ramp_rom.v``, written by
``rtl/units/dt_cde_tr_rom_gen.py``.

4.4.5 Metric
~~~~~~~~~~~~

For every candidate ``n`` of a round and every block the following steps
are exact up to the stated rounding.

``T(n,j)`` is ``S(j)`` times the phasor ``c + i*s`` of ``(n,j)``, that is
``Re T = Sr*c - Si*s`` and ``Im T = Sr*s + Si*c`` (32 bits signed)

``A(n) = sum over j = 0 .. N-1 of T(n,j)`` (exact)

``A'(n) = (A(n) + 2^13) >>> 14``, each part, which always fits 24 bits signed

``Q(n) = (Re A'^2 + Im A'^2 + 2^15) >> 16`` (32 bits unsigned, never above 2^31)

``M(n) = sum of Q(n) over the 2^B blocks of the round`` (47 bits unsigned)

The accumulator is 47 bits, which holds ``2^15`` blocks of the largest
``Q``, so it cannot overflow. The sums ``A`` are exact, so the adder tree
shape does not matter.

4.4.6 Scan
~~~~~~~~~~

A scan starts at a clock ``t0`` with ``ctl_cde_start`` high. ``B`` and ``R``
are sampled at ``t0`` and held for the scan. A start during a scan abandons
it and starts again.

Coarse round ``r`` (0 to 25) evaluates candidate ``c`` (0 to 3) at
``n = (4r + c - 50) * 10``. Refine round ``r`` (0 to 5) evaluates
``n = n_c + 4r + c - 10``, where ``n_c`` is the coarse peak. Slots with
``4r + c > 100`` (coarse) or ``4r + c > 20`` (refine) are computed and
ignored. The rounds of a phase use consecutive valid blocks. The coarse
phase uses the first ``26 * 2^B`` blocks presented after ``t0``. If the
last coarse block is presented at clock ``t_c``, the refine phase uses the
first ``6 * 2^B`` blocks presented at or after clock ``t_c + 13 + TL``, where
``TL = ceil(ceil(log2 N) / 2)`` is the number of adder tree stages. Blocks
outside these sets are ignored, and a missing block (``cdc_edge_valid``
low) delays the scan without other effect.

In each phase the peak is the candidate with the largest ``M``. A candidate
replaces the running peak only if its metric is strictly larger, so a tie
goes to the smaller ``n``.

4.4.7 Flat test and result
~~~~~~~~~~~~~~~~~~~~~~~~~~

After the coarse phase the metric is flat when

``1616 * M(n_c) < R * (sum of M over the 101 coarse candidates)``

which is the peak below ``R/16`` times the mean of the coarse metrics
(1616 = 16 * 101). The compare is exact with no division. A flat metric
ends the scan with ``cde_fail`` set and the coarse peak in
``cde_cd_value``. ``R = 0`` never fails. Otherwise the refine phase runs,
and its peak ``n_f`` is the result. The reported value is

``cde_cd_value = (5P * n + 8) >>> 4``

which is ``n * 20*P/64`` ps/nm, exact for ``P >= 16`` and rounded half up at
``P`` = 4 and 8.

4.4.8 Outputs and timing
~~~~~~~~~~~~~~~~~~~~~~~~

``cde_busy`` is high from ``t0 + 1`` to the clock before ``cde_done``.
``cde_done`` is high for one clock. ``cde_fail`` and ``cde_cd_value`` change
only when ``cde_done`` rises and hold until the next one. ``cde_fail`` is
low after a refine. The clocks of the end of a scan, with ``t_c`` the clock
of the last coarse block and ``t_f`` that of the last refine block, are given
in the following table.

============== ==========================
event          clock of ``cde_done``
============== ==========================
flat metric    ``t_c + 13 + TL``
refine done    ``t_f + 12 + TL``
============== ==========================

With blocks on every clock a full scan takes ``32 * 2^B + 24 + 2*TL``
clocks from ``t0`` to ``cde_done``, that is 2,078 clocks at ``P = 64`` and
``B = 6``, within the 2,100-clock budget of the acquisition plan. The
checker asserts this bound whenever ``cdc_edge_valid`` stays high through a
scan.

4.4.9 Accuracy
~~~~~~~~~~~~~~

Two effects move the refine peak away from the true dispersion. Both are
properties of the estimator as specified, and the bit-accurate model shows
them in the same way as the RTL.

The first is the spread from the transmitted data. The clock tone of a block
depends on the symbols in it, and candidates of different rounds are
compared on different blocks. A round whose blocks happen to carry a strong
tone lifts all four of its candidates, and near the peak the metric is flat
enough that this decides the winner. With ``2^6`` blocks per round the
refine result therefore scatters by several refine steps from run to run,
and by up to about one coarse step, at an Es/N0 of 10 dB and of 30 dB
alike. Only more
blocks per candidate reduce it, which the scan budget does not allow at
``B = 6``.

The second is a bias toward zero dispersion. A bin of the block transform
sees the spectrum through the window kernel, whose main lobe is two bins
wide. The tone occupies only the roll-off band of ±0.1 ``Rs`` around each
band edge, and its amplitude falls to zero at the edges of that band. The
kernel averages the dispersion phase over neighbouring frequencies weighted
by that amplitude, which pulls the phase of every bin toward the middle of
the band and flattens the ramp. The expected metric, computed from the
roll-off spectrum and the kernel, peaks about one refine step short of the
true value at ``P = 64`` (20 to 30 ps/nm over the range) and about 20 refine
steps short at ``P = 16`` (about 100 ps/nm), where the bins are four times
wider. Removing bins outside the roll-off band reduces the bias only at
small frequency offsets, because the tone moves with the carrier, so every
bin is kept.

The scan finds the sign of the dispersion in every case, including the
negated dispersion of a conjugated input (IQ swap). A residual of one
coarse step at ``P = 64`` (200 ps/nm) spreads the band over about 1.3
symbols, which the 15 half-symbol taps of the equalizer can take up.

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
