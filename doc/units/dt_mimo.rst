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
previous valid word. At a recentering move the stream is edited by one
sample before the acknowledged word (section 4.6.5). The products are
complex (no conjugation of the taps).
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
tr_shift_ack in    1                  first word after a recentering move
tr_shift_dir in    1                  direction of the move
tr_seam_x    in    DT_CPX_W           X seam sample of the word
tr_seam_y    in    DT_CPX_W           Y seam sample of the word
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

4.6.5 History and recentering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

dt_mimo keeps the last 14 samples of each polarization of the stream that
it filters in a history register. The samples ``x[-1]`` to ``x[-13]`` of a
word come from it (at ``P = 4`` they span two earlier words), and the 14th
is kept for a move in direction 1. The history advances only with words that
have ``tr_valid`` high, and a word with ``tr_valid`` low changes nothing.
After a word the history holds the last 14 samples of the stream up to the
end of that word.

A word with ``tr_shift_ack`` high (which is only high with ``tr_valid``) is
the first that dt_tr took at a target one sample away, and dt_eqa moves the
taps by one position for that same word (section 4.7.9). Before it is
filtered the stream is edited so that the history is what dt_tr would have
output at the new target:

- ``tr_shift_dir = 1``: the last sample before the word is removed. The
  word's ``x[-j]`` is the ``x[-(j+1)]`` of the unedited history for ``j = 1
  .. 13``.
- ``tr_shift_dir = 0``: the word's seam sample (``tr_seam_x``,
  ``tr_seam_y``) is inserted before it. The word's ``x[-1]`` is the seam
  sample and its ``x[-j]`` is the ``x[-(j-1)]`` of the unedited history for
  ``j = 2 .. 13``.

Both polarizations are edited alike. The edit stays in the stream, so the
history after the word holds the last 14 samples of the edited stream, and
at ``P = 4`` the next word still reaches back into it. The seam samples are
ignored in every other word.

The following table works the edit through with ``z[i]`` the sample that dt_tr
gives at position ``i`` at the old target and ``N`` the position of the
acknowledged word's first sample (section 4.5.7).

========= ================= ========================= ==============================
direction end of last word  acknowledged word         stream filtered, ``|`` at N
========= ================= ========================= ==============================
1         z[N-2], z[N-1]    z[N-1], z[N], z[N+1] ...  z[N-3], z[N-2] | z[N-1], z[N]
0         z[N-2], z[N-1]    z[N+1], z[N+2] ...        z[N-1], z[N] | z[N+1], z[N+2]
========= ================= ========================= ==============================

In direction 0 the inserted ``z[N]`` is the seam sample. In both directions
the filtered stream is ``z`` without a gap or a repeat, delayed or advanced
by one sample from the word on, and the moved taps take up exactly that
sample. Every symbol of the acknowledged word therefore equals the symbol
that the unmoved taps would give on the unmoved stream, apart from the one
tap position that the move clears and the normal change of dt_tr's phase
between two words. The edit does not change the symbol count or the latency.
The stream is edited at every acknowledged word, also when dt_eqa does not
move its taps for it because an initialization cleared the request (section
4.7.9). The taps are then the center spike, and the edit only keeps the
stream continuous.

Reset clears the history to zero and ``mimo_valid`` to 0. The first valid
word after reset therefore sees zero samples before it. ``mimo_x`` and
``mimo_y`` are defined only when ``mimo_valid`` is high.
