4.6 dt_mimo
-----------

4.6.1 Design
~~~~~~~~~~~~

dt_mimo is the 2x2 butterfly equalizer. It takes ``2P`` samples per
polarization per clock from dt_tr and delivers ``P`` symbols per polarization
per clock. Four complex FIR filters of ``DT_NTAP = 15`` taps at half-symbol
spacing (``h_xx``, ``h_xy``, ``h_yx``, ``h_yy``) form the outputs:

.. code-block:: none

   y_X[n] = sum_{m=0}^{14} ( h_xx[m] * x[2n+1-m] + h_xy[m] * y[2n+1-m] )
   y_Y[n] = sum_{m=0}^{14} ( h_yx[m] * x[2n+1-m] + h_yy[m] * y[2n+1-m] )

for ``n = 0 .. P-1``. Here ``x[i]`` and ``y[i]`` are sample ``i`` of the
current input word (``tr_x``, ``tr_y``), and a negative ``i`` reaches back
into the earlier words of the stream, so ``x[-1]`` is the last sample of the
previous valid word. The products are complex (no conjugation of the taps).
With the center tap ``m = 7``, symbol ``n`` sits on input sample ``2n - 6``,
which is the sample-grid delay ``DT_MIMO_DLY_SMP = 6``.

The taps come from dt_eqa on ``eqa_taps`` and are used as dt_eqa registers
them. dt_mimo has no tap register of its own.

4.6.2 Ports
~~~~~~~~~~~

The ports are listed in the following table.

============ ===== ================== =========================================
port         dir   width              function
============ ===== ================== =========================================
clk          in    1                  clock
rst_n        in    1                  asynchronous reset, active low
tr_valid     in    1                  input word valid
tr_x         in    DT_SMP_BUS_W       X samples, ``2P`` x {Q, I} of 10 bits
tr_y         in    DT_SMP_BUS_W       Y samples, ``2P`` x {Q, I} of 10 bits
eqa_taps     in    DT_TAPS_BUS_W      60 complex taps from dt_eqa
mimo_valid   out   1                  output word valid
mimo_x       out   DT_SYM_BUS_W       X symbols, ``P`` x {Q, I} of 10 bits
mimo_y       out   DT_SYM_BUS_W       Y symbols, ``P`` x {Q, I} of 10 bits
============ ===== ================== =========================================

Tap ``m`` of filter ``f`` (0 xx, 1 xy, 2 yx, 3 yy) is element ``f*15 + m``
of ``eqa_taps``, that is bits ``[(f*15 + m)*24 +: 24]``. Each element is
``{Q, I}`` with both parts ``DT_TAP_W = 12`` bits two's complement and
``DT_TAP_FRAC = 10`` fractional bits, so 1.0 is 1024 and the range is
[-2, 2).

4.6.3 Arithmetic
~~~~~~~~~~~~~~~~

Samples and symbols are integers in the same LSB. The filter is exact up to
one rounding at the end. The formats are given in the following table.

=================== ========= =========================================
quantity            format    note
=================== ========= =========================================
sample part         s10       ``tr_x``, ``tr_y``
tap part            s12.10    ``eqa_taps``
real product        s22.10    exact, 10 x 12 bits
complex product     s23.10    ``hI*sI - hQ*sQ`` and ``hI*sQ + hQ*sI``
sum of 30 products  s28.10    exact, no overflow is possible
rounded sum         s18       ``(sum + 2^9) >>> 10``
output part         s10       saturated to [-512, 511]
=================== ========= =========================================

For output ``n`` of polarization X the real part is the sum over the 15 taps
of ``h_xx`` and the 15 taps of ``h_xy`` of the complex products' real parts,
and the imaginary part likewise. The 30 complex products per output and part
are added in one carry-save tree with one carry-propagate add. The magnitude
of the sum is below ``60 * 2^20``, so 28 bits hold it exactly and the order
of addition does not matter. The sum is rounded once, half up at ``2^-10``
(add ``2^9``, then shift right arithmetically by 10), and saturated to 10
bits. Polarization Y is the same with ``h_yx`` and ``h_yy``.

4.6.4 Pipeline and tap timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The latency is ``DT_LAT_MIMO = 4`` clocks. A word presented with
``tr_valid`` at clock ``t`` leaves with ``mimo_valid`` at clock ``t + 4``.
The stages are listed in the following table.

======= ========================================================
clock   stage
======= ========================================================
t       input window formed from ``tr_x``, ``tr_y`` and the history
t+1     complex multiply with ``eqa_taps`` as they are at this clock
t+2     carry-save sum of 30 products and carry-propagate add
t+3     rounding and saturation
t+4     ``mimo_valid``, ``mimo_x``, ``mimo_y``
======= ========================================================

The word on ``tr_x`` at clock ``t`` meets the taps in the multiply at clock
``t + DT_LAT_TR_MIMO`` (``DT_LAT_TR_MIMO = 1``). Every product of a word uses
the same tap set. A tap set that first appears on ``eqa_taps`` at clock ``c``
is therefore first used by the word presented on ``tr_x`` at clock ``c - 1``,
and the word presented at ``c - 2`` is the last one filtered with the
previous set.

4.6.5 History and reset
~~~~~~~~~~~~~~~~~~~~~~~

dt_mimo keeps the last 13 samples of each polarization in a history
register, which supplies ``x[-1]`` to ``x[-13]`` (at ``P = 4`` these span
two earlier words). The history advances only with words that have
``tr_valid`` high, and a word with ``tr_valid`` low changes nothing.

Reset clears the history to zero and ``mimo_valid`` to 0. The first valid
word after reset therefore sees zero samples before it. ``mimo_x`` and
``mimo_y`` are defined only when ``mimo_valid`` is high.
