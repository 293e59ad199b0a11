4.2 dt_cdc
----------

4.2.1 Design
~~~~~~~~~~~~

dt_cdc compensates chromatic dispersion by overlap-save filtering in the
frequency domain, one block per clock for each polarization. At every clock
the window of ``N = 4P`` complex samples made of the previous input word and
the current one (previous first) is transformed by a fully parallel
pipelined FFT, each bin is multiplied by its coefficient from the active
bank, and a pipelined IFFT returns to the time domain. Samples ``P`` to
``3P - 1`` of the IFFT output form the output word. The bank has zero group
delay at the local oscillator, so this range is free of circular wrap for
any dispersion that the bank can represent.

Both transforms are built from radix-2^2 groups (two radix-2 levels with
only a trivial quarter-turn rotation between them, then one general twiddle
multiply). Each butterfly level and each twiddle multiply is its own
pipeline stage. The FFT takes its input in natural order and leaves the
bins in bit-reversed order. The bank is stored in that order and the IFFT
takes bit-reversed input and returns natural order, so no reordering
network is needed.

In this section ``n = log2(N)``, ``bitrev(p)`` reverses the ``n``-bit index
``p``, ``G = ceil(n/2)`` is the number of groups, and group ``g`` (0 to
``G - 1``) works on blocks of ``S_g = N / 4^g`` points. When ``n`` is odd
the last group has ``S = 2`` and is a single radix-2 level. ``sat_w(v)``
clamps ``v`` to the ``w``-bit two's complement range, ``>>`` is an
arithmetic shift (floor), and rounding is always ``(v + 2^(s-1)) >> s``.
Every operation below acts on the I and Q parts separately unless it is a
complex product.

4.2.2 Ports
~~~~~~~~~~~

The ports are listed in the following table. Widths use the names of the
shared parameter file.

================ ==== ================ ========================================
port             dir  width            meaning
================ ==== ================ ========================================
clk              in   1                word clock
rst_n            in   1                datapath reset, active low
fe_valid         in   1                input word valid
fe_x, fe_y       in   DT_SMP_BUS_W     2P complex 10-bit samples per pol
cdg_bank_we      in   1                shadow bank write
cdg_bank_addr    in   DT_BANK_ADDR_W   pair index ``a`` (0 to 2P - 1)
cdg_bank_data    in   DT_BANK_DATA_W   coefficients of slots 2a+1 and 2a
cdg_swap_req     in   1                swap request
cdc_valid        out  1                output word valid
cdc_x, cdc_y     out  DT_SMP_BUS_W     2P complex 10-bit samples per pol
cdc_edge_valid   out  1                band-edge bins valid
cdc_raw_edge     out  DT_EDGE_BUS_W    band-edge bins after the FFT
cdc_cmp_edge     out  DT_EDGE_BUS_W    band-edge bins after the bank multiply
cdc_bank_sel     out  1                active bank
cdc_swap_ack     out  1                one-clock pulse, new bank in use
================ ==== ================ ========================================

4.2.3 Window and input scaling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A previous-word register per polarization loads the input word at every
clock on which ``fe_valid`` is high and holds otherwise. It resets to zero.
The window of the block that enters at clock ``t`` is

``w[i] = prev[i]`` for ``i < 2P`` and ``w[i] = in[i - 2P]`` for
``i >= 2P``

where ``prev`` is the register's value at clock ``t`` and ``in`` the word on
``fe_x`` or ``fe_y`` at clock ``t``. Every clock starts a block whether or
not the input is valid. Only blocks whose input word was valid leave with
``cdc_valid`` high. Each 10-bit part enters the FFT as ``32 w[i]`` in 16
bits, which leaves one bit of headroom for the growth of a part under a
twiddle rotation.

4.2.4 FFT
~~~~~~~~~

The FFT is the radix-2 decimation-in-frequency graph with the twiddles of
each pair of levels merged. For a full group of block size ``S`` and
``Q = S/4``, every block base ``b`` (a multiple of ``S``) and every
``i = 0 .. Q - 1``, the four elements at positions ``b + i + mQ``
(``m`` = 0 to 3) are processed as follows, with ``a_m`` the group input.

The first level (16-bit inputs, 17-bit results) gives

``u_0 = a_0 + a_2``, ``u_1 = a_1 + a_3``, ``u_2 = a_0 - a_2``,
``u_3 = a_1 - a_3``.

The second level (18-bit results) gives

``v_0 = u_0 + u_1``, ``v_1 = u_0 - u_1``,
``v_2 = (u_2.I + u_3.Q, u_2.Q - u_3.I)``,
``v_3 = (u_2.I - u_3.Q, u_2.Q + u_3.I)``

which is ``u_2 -/+ j u_3``. Each ``v_m`` stays at position ``b + i + mQ``.
Every group except the last is followed by a twiddle stage that multiplies
``v_m`` by ``W(e)`` with

``e = i * r(m) * 256 / S``, ``r(0) = 0``, ``r(1) = 2``, ``r(2) = 1``,
``r(3) = 3``

and rounds back to 16 bits with a scale of 1/4:

``out.I = sat16((v.I * W.I - v.Q * W.Q + 2^13) >> 14)``

``out.Q = sat16((v.I * W.Q + v.Q * W.I + 2^13) >> 14)``

Every element passes through this stage, including those with ``e = 0``.
When ``n`` is odd the last group is one level on pairs ``(b, b + 1)``,
``t_0 = a_0 + a_1`` and ``t_1 = a_0 - a_1`` (17-bit results).

The FFT result ``V[p]`` is the last group's output at position ``p``, 18
bits when ``n`` is even and 17 bits when it is odd. It holds bin
``k = bitrev(p)``. The final scale shift ``c`` is 2 for even ``n`` and 1 for
odd ``n``. The product of all scale factors is ``1/N``, and the magnitude of
a value never exceeds that of the largest window sample (plus rounding), so
no FFT stage saturates for any input. ``V[p] / 2^c`` approximates
``(32/N) X[bitrev(p)]``, where ``X`` is the DFT of the window in input LSBs.

The twiddle table holds ``W(e) = exp(-j 2 pi e / 256)`` for ``e = 0 .. 255``
as 14-bit signed parts with 12 fractional bits:

``W.I = floor(4096 cos(2 pi e / 256) + 0.5)``,
``W.Q = floor(-4096 sin(2 pi e / 256) + 0.5)``

so unity is 4096. The table is generated by
``rtl/include/dt_cdc_twiddle.py`` into ``rtl/include/dt_cdc_twiddle.vh``.

4.2.5 Bank multiply and band-edge bins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Coefficient slot ``p`` of a bank multiplies FFT position ``p``, that is bin
``bitrev(p)``. A coefficient is a pair of 12-bit signed parts with unity
at 2^10 (1024). In a single pipeline stage the bank multiply gives

``C[p].I = sat16((V.I * H.I - V.Q * H.Q + 2^(9+c)) >> (10+c))``

``C[p].Q = sat16((V.I * H.Q + V.Q * H.I + 2^(9+c)) >> (10+c))``

with ``H = H[p]`` from the active bank. In the same stage the raw bin is
rounded to the export format, ``B[p] = sat16((V[p] + 2^(c-1)) >> c)``. ``B``
and ``C`` have the same scale, ``(32/N) X`` at unity coefficients.

The band-edge bins are taken from ``B`` (``cdc_raw_edge``) and ``C``
(``cdc_cmp_edge``) for the natural bin numbers given in the following
table, with ``j = 0 .. DT_NEDGE - 1`` and ``DT_NEDGE/2`` rounded down.

====== =========== ============================ ==============================
edge   frequency   natural bin                  FFT position
====== =========== ============================ ==============================
0      +Rs/2       ``P - DT_NEDGE/2 + j``       ``bitrev(bin)``
1      -Rs/2       ``3P - DT_NEDGE/2 + j``      ``bitrev(bin)``
====== =========== ============================ ==============================

Bin ``j`` of edge ``e`` for polarization ``pol`` (0 for X, 1 for Y) is
element ``(pol*2 + e)*DT_NEDGE + j`` of the bus, a ``{Q, I}`` pair of
``DT_BIN_W`` = 16-bit parts. Both buses are registers loaded in the bank
multiply stage.

4.2.6 IFFT and output
~~~~~~~~~~~~~~~~~~~~~

The IFFT is the transpose of the FFT graph with conjugated twiddles and no
scaling. It runs the groups in reverse order, ``g = G - 1`` down to 0. For
a full group the input ``a_m`` (16 bits) at positions ``b + i + mQ`` is
first rotated by ``conj(W(e))``, with ``e`` as in 4.2.4, unless ``g`` is the
group ``G - 1``:

``a.I = sat16((x.I * W.I + x.Q * W.Q + 2^11) >> 12)``

``a.Q = sat16((x.Q * W.I - x.I * W.Q + 2^11) >> 12)``

The first level (17-bit results) is

``y_0 = a_0 + a_1``, ``y_1 = a_0 - a_1``, ``y_2 = a_2 + a_3``,
``y_3 = a_2 - a_3``

and the second level (18-bit results) is

``z_0 = y_0 + y_2``, ``z_2 = y_0 - y_2``,
``z_1 = (y_1.I - y_3.Q, y_1.Q + y_3.I)``,
``z_3 = (y_1.I + y_3.Q, y_1.Q - y_3.I)``

which is ``y_1 +/- j y_3``. The input of group ``G - 1`` is ``C`` and its
rotation is skipped. When ``n`` is odd that group is one level on pairs
``(b, b + 1)`` as in the FFT. The result ``Z[i]`` of group 0 is 18 bits in
natural order and equals ``32`` times the circular convolution of the window
with the filter, in input LSBs.

Output sample ``k`` (0 to ``2P - 1``) of each polarization is

``out[k] = sat10((Z[P + k] + 16) >> 5)``

The IFFT rotations are the only internal narrowing that can saturate, and
only when a partial sum exceeds twice the output range.

4.2.7 Coefficient banks
~~~~~~~~~~~~~~~~~~~~~~~

Two banks of ``N`` coefficients are held in flops, since the multiply reads
every coefficient at every clock. ``cdc_bank_sel`` is the active bank and
the other one is the shadow. A write at a clock with ``cdg_bank_we`` high
stores ``cdg_bank_data`` into the shadow bank as selected at that clock, at
slots ``2a`` (bits ``[23:0]``) and ``2a + 1`` (bits ``[47:24]``), where ``a``
is ``cdg_bank_addr``. Each coefficient is ``{Q, I}`` with I in the low 12
bits. The active bank is never written.

A pulse on ``cdg_swap_req`` sets a pending swap. A swap is performed at the
end of every clock on which a swap is pending (set earlier, or requested at
that clock) and ``cdg_bank_we`` is low. It inverts the bank select and
clears the pending swap. A request made while writes continue is therefore
held until the first clock without a write, which is the end of the fill.
The writer must not leave a gap in a fill while a swap is pending.
``cdc_swap_ack`` is high for the one clock after each swap, which is the
first clock in which the new bank is active.

The multiply reads the active bank in one pipeline stage only, so every
block is multiplied with the coefficients of one bank. A block whose input
word entered at clock ``t`` is multiplied with the bank that is active at
clock ``t + F`` (``F`` from 4.2.8). The first block filtered with a new bank
is the one that entered ``F`` clocks before ``cdc_swap_ack`` is high.

At reset both banks hold unity (I = 1024, Q = 0) in every slot, bank 0 is
active, and no swap is pending, so the unit passes the signal through until
the first fill.

4.2.8 Latency and reset
~~~~~~~~~~~~~~~~~~~~~~~

The FFT has ``F = n + G - 1`` pipeline stages (one per level and one per
twiddle stage) and the IFFT the same number. The bank multiply and the
output rounding take one stage each, and a delay line pads the total to
``DT_LAT_CDC`` = 24 clocks. The counts per build are given in the following
table.

====== ===== ==== ============== ============== =================
P      N     F    core stages    delay line     edge latency
====== ===== ==== ============== ============== =================
4      16    5    12             12             6
8      32    7    16             8              8
16     64    8    18             6              9
32     128   10   22             2              11
64     256   11   24             0              12
====== ===== ==== ============== ============== =================

``cdc_valid`` at clock ``t`` equals ``fe_valid`` at clock ``t - 24``.
Output sample ``k`` of that word stands for input sample
``2P (t - 24) + k - P`` on the grid of words, which is the sample-grid delay
``DT_CDC_DLY_SMP = P``. ``cdc_edge_valid`` at clock ``t`` equals
``fe_valid`` at clock ``t - (F + 1)``, and the bins are those of the block
that entered at that clock.

Reset clears the valid pipeline, the previous-word registers, the bank
select and the pending swap, and loads both banks with unity. The data
pipeline registers are not reset, because nothing leaves them with a valid
bit set until they hold a valid block.

4.2.9 Verification
~~~~~~~~~~~~~~~~~~

The unit has its own testbench (``dv/unit/cdc``), driven by
``dv/tests/test_cdc_unit.py`` under ``make test``, except for the ``P = 64``
case, which runs under ``make sweep``. The cases are listed in the following
table.

=================================== ===== =====================================
case                                P     reference
=================================== ===== =====================================
FFT alone: impulses, tones, random  8     numpy FFT, error bound per case
IFFT alone: bins, constant, random  8     numpy inverse FFT, error bound per case
whole unit with two bank fills      8     model class ``Cdc``, bit-exact
whole unit with one bank fill       4, 16 model class ``Cdc``, bit-exact
whole unit                          64    model class ``Cdc``, bit-exact
unity banks after reset             8     input delayed by ``P``, within 1 LSB
swap in traffic, all-pass to delay  8     each block equals one bank's run
swap requested during a fill        8     acknowledge timing and model
reset in traffic after a part fill   8     fresh model after the reset
=================================== ===== =====================================

Every register of the harness starts from a random value, and the reset case
writes the shadow bank in the first clock after the reset ends.

The error bound of a transform case is the sum over its twiddle stages of
one rounding (half an LSB per part) and the twiddle table error times the
peak magnitude at that stage, with the growth of the later levels for the
IFFT. In the swap case the delay bank is also checked against the input
delayed by ``P + 3`` samples.

The bound checker ``dv/checkers/dt_cdc_chk.sv`` keeps its own copy of both
banks from the swap rule of 4.2.7 and asserts at every clock that the
coefficients read by the multiply equal the active bank, that the select and
acknowledge follow the rule, and that ``cdc_valid`` and ``cdc_edge_valid``
keep their latencies. Every saturating narrowing (twiddle stages, bank
multiply, raw bins and output) is checked to equal the clamp of its full
value.

``make formal`` proves with ``formal/dt_cdc_bank.sby`` at ``P = 4``, without
a depth bound (PDR), that the coefficient vector read by the multiply always
equals the active bank of a reference record kept from the swap rule, that it
changes only with ``cdc_swap_ack``, and that the acknowledge and select
follow the rule. The proof covers the bank and swap logic. That the multiply
reads the vector in one stage only is a property of the structure and is
checked in simulation by the bound checker.
