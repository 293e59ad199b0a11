4.3 dt_cdg
----------

4.3.1 Design
~~~~~~~~~~~~

dt_cdg turns a dispersion value into the ``N = 4P`` coefficients of a CD
bank and writes them into dt_cdc's shadow bank, then asks for a swap. The
coefficient of natural bin ``k`` is

``H(k) = A exp(-j 2 pi phi(k))``, ``phi(k) = K_P D f(k)^2`` turns

with ``f(k) = k`` for ``k < 2P`` and ``f(k) = k - 4P`` otherwise, ``D`` the
dispersion in ps/nm and ``A = 1`` (1024 in the coefficient format of
4.2.7). ``D`` is ``d(tau)/d(lambda)``, positive for standard single-mode
fiber at 1550 nm. With ``I + jQ`` carrying a carrier above the local
oscillator at a positive frequency, a fiber of dispersion ``D`` has the
field transfer ``exp(+j pi lambda^2 D f^2 / c)`` and the group delay
``-lambda^2 D f / c``, so higher frequencies arrive first. ``H`` is the
exact inverse of that fiber at ``lambda = 1550 nm``, sampled at
``fs = 51.2 GS/s`` with a bin spacing of ``fs / (4P)``:

``K_P = lambda^2 * 10^-3 * (fs / (4P))^2 / (2c)`` turns per ps/nm and bin^2

with ``c = 299,792,458 m/s`` and ``10^-3`` converting ps/nm to s/m^2.
``A`` leaves the coefficient parts near half of their 12-bit range.

Each clock one pair of slots is issued, and two pipelined CORDIC lanes
compute its two coefficients. Pair ``a`` covers slots ``2a`` and
``2a + 1`` of the bank, which hold bins ``k0 = bitrev(2a)`` and
``k1 = k0 + 2P`` (``bitrev`` reverses ``log2(4P)`` bits, see 4.2.4). Since
``k0 < 2P``, lane 0 uses ``f^2 = k0^2`` and lane 1 uses
``f^2 = (2P - k0)^2``.

4.3.2 Ports
~~~~~~~~~~~

The ports are listed in the following table.

================ ==== ================ ========================================
port             dir  width            meaning
================ ==== ================ ========================================
clk              in   1                word clock
rst_n            in   1                datapath reset, active low
ctl_cd_value     in   DT_CD_W          dispersion ``D``, signed, 1 ps/nm
ctl_cd_load      in   1                start a fill with ``ctl_cd_value``
cdc_swap_ack     in   1                swap performed by dt_cdc
cdg_bank_we      out  1                shadow bank write
cdg_bank_addr    out  DT_BANK_ADDR_W   pair index ``a``
cdg_bank_data    out  DT_BANK_DATA_W   ``{H(k1), H(k0)}``, each ``{Q, I}``
cdg_swap_req     out  1                one-clock swap request
cdg_busy         out  1                fill in progress or swap not yet acked
================ ==== ================ ========================================

4.3.3 Phase
~~~~~~~~~~~

``K_P`` is held as the integer ``K = round(K_P * 2^40)``, given for each
build in the following table.

====== ============== ===============
P      K_P            K
====== ============== ===============
4      4.10311e-05    45114119
8      1.02578e-05    11278530
16     2.56444e-06    2819632
32     6.41110e-07    704908
64     1.60278e-07    176227
====== ============== ===============

No other build of ``P`` is supported. At a load, ``D`` is the two's
complement value of ``ctl_cd_value``. The fill gain is
``G = (-K * D) mod 2^40``, an unsigned 40-bit number, which carries the
negative sign of ``H``. For each lane with its ``f^2`` (unsigned, at most
``4P^2``) the phase is

``phi40 = (G * f^2) mod 2^40``

``ph = phi40 >> 24``, 16 bits in units of 2^-16 turn (truncated).

The phase splits into a quarter turn and a residual of at most 1/8 turn:

``t = (ph + 2^13) mod 2^16``, ``q = t >> 14``,
``r = (t mod 2^14) - 2^13`` (signed, -8192 to 8191).

4.3.4 CORDIC
~~~~~~~~~~~~

Each lane is a rotation-mode CORDIC of 14 iterations with 16-bit ``x`` and
``y`` and an 18-bit angle ``z`` in units of 2^-18 turn. The start vector is
``j^q`` times ``x0 = 9949`` and the start angle is ``z = 4r``, as given in
the following table.

===== ========= =========
q     x         y
===== ========= =========
0     9949      0
1     0         9949
2     -9949     0
3     0         -9949
===== ========= =========

``x0 = round(16384 / 1.6467602540)``, where the divisor is the gain of 14
iterations, so the CORDIC ends with a magnitude of 16384 (``A`` times 1024,
with four guard bits). Iteration ``i`` (0 to 13) computes, with
``s = +1`` when ``z >= 0`` and ``s = -1`` otherwise,

``x' = x - s (y >> i)``, ``y' = y + s (x >> i)``, ``z' = z - s T_i``

where ``>>`` is an arithmetic shift and
``T_i = round(2^18 atan(2^-i) / (2 pi))``, given in the following table.

==== ======= ==== ======= ==== ======= ==== =======
i    T_i     i    T_i     i    T_i     i    T_i
==== ======= ==== ======= ==== ======= ==== =======
0    32768   4    2604    8    163     12   10
1    19344   5    1303    9    81      13   5
2    10221   6    652     10   41
3    5188    7    326     11   20
==== ======= ==== ======= ==== ======= ==== =======

The coefficient is ``H.I = sat12((x14 + 8) >> 4)`` and
``H.Q = sat12((y14 + 8) >> 4)``, which rotates the start vector by
``+2 pi ph / 2^16``. Its parts stay within about 1025, so the saturation is
never reached.

4.3.5 Fill sequence and timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pulse on ``ctl_cd_load`` at clock ``t0`` samples ``ctl_cd_value`` and
starts a fill. The pair ``a`` (0 to ``2P - 1``) is written at clock
``t0 + 21 + a`` with ``cdg_bank_we`` high, so the writes are contiguous.
``cdg_swap_req`` is high for the single clock ``t0 + 21 + 2P``, one clock
after the last write. dt_cdc performs the swap at the end of that clock, so
``cdc_swap_ack`` comes at ``t0 + 22 + 2P``. At ``P = 64`` the request is at
``t0 + 149``, within the fill budget of 256 clocks.

``cdg_busy`` is high from clock ``t0 + 1`` up to and including the clock of
the acknowledge that follows the fill's own request. It then falls.

A load while busy restarts the fill. The new value is sampled, every pair
still in the pipeline is discarded, and the writes restart from pair 0 at
``t0 + 21``. A write or request that is on the outputs at the clock of the
load still takes place, and every later one of the old fill is dropped. A
request that was already made is not withdrawn. Its swap
takes place in dt_cdc as usual, the acknowledge is ignored by dt_cdg, and
the restarted fill then writes the other bank and asks for its own swap.
A load at the clock of an acknowledge restarts the fill too.

Reset clears the pipeline valid bits, the request and the busy flag. No
write or request leaves dt_cdg until the first load.

4.3.6 Verification
~~~~~~~~~~~~~~~~~~

``dv/tests/test_cdc_unit.py`` (``make test``) runs dt_cdg with dt_cdc's
banks at ``P = 8`` and ``P = 64`` for dispersions of 0, ``+/-8000 P/64``,
32767 and -32768 ps/nm. Every write is compared bit-exactly with the model
class ``Cdg``, every coefficient is within 2 LSB of
``1024 exp(-j 2 pi K_P D f^2)`` computed in floating point, and the write,
request, acknowledge and busy clocks are those of 4.3.5. A second case loads
a new value in the middle of a fill and checks the restart, and a third
resets the unit in the middle of a fill and loads in the first clock after
the reset. The bound checker
``dv/checkers/dt_cdg_chk.sv`` asserts the request time after every load,
contiguous writes, the busy flag and the coefficient saturation.
