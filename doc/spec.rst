==========================================
Dittany-DSP Receiver Design Specification
==========================================

1 Design
========

The receiver is one synchronous pipeline clocked by the ADC word clock
(``clk``, 400 MHz at the product size), which also runs the APB port. Every
clock it takes one ADC word of ``2P`` samples on each of the lanes XI, XQ, YI
and YQ and emits at most one AXI4-Stream beat of LLRs. The datapath has no
backpressure. Every unit has a fixed latency, a word never waits, and a unit
that needs state keeps it for itself.

All units are written for the parallelism parameter ``P``, the symbols per
polarization per clock. The product is ``P = 64``. Every unit also builds at
``P`` = 4, 8, 16 and 32 with ``2P`` samples per lane per clock and an
overlap-save FFT of ``4P`` points. The ADC always runs at two samples per
symbol, so the clock rate scales as ``64/P`` times 400 MHz and the CD range
as ``P/64`` times ±10,000 ps/nm. The frame lengths are parameters as well.
At ``P`` = 4 and 8 the clock tone has 3 and 6 bins per band edge and the
timing recovery does not hold the sampling phase, so these builds serve
bit-exact, protocol and formal checks. Lock, BER and timestamp figures are
stated for the product.

The following table lists the module parameters that every unit takes.

============ ======= ==============================================
parameter    product meaning
============ ======= ==============================================
P            64      symbols per polarization per clock
FRAME_LEN    8192    symbols per superframe
TRAIN_LEN    64      training symbols at the start of a superframe
PILOT_GAP    32      symbol spacing of pilots after the training
============ ======= ==============================================

The shared widths, field positions and unit latencies are localparams in
``rtl/include/dt_params.vh``, and the register offsets, fields and sequencer
states in ``rtl/include/dt_regs.vh``. Both files are included in every module
body, so a value given there is not repeated here.

2 Frame
=======

2.1 Superframe
--------------

The transmitter sends superframes of ``FRAME_LEN`` symbols per polarization.
Symbols 0 to ``TRAIN_LEN - 1`` are the training sequence. Every symbol ``n``
with ``n >= TRAIN_LEN`` and ``n mod PILOT_GAP = 0`` is a pilot, and all other
symbols are payload. The product superframe has 64 training symbols, 254
pilots and 7,874 payload symbols per polarization. The transmit pulse is
root-raised-cosine with a roll-off of 0.2.

2.2 Sequence generators
-----------------------

Training and pilot symbols come from Fibonacci PRBS generators that restart
from their seeds at every superframe. At each step the generator forms the
new bit ``b`` from the two taps given below, shifts its state left by one
with ``b`` entering at bit 0, and outputs ``b``. Symbol ``m`` of a sequence
uses output bits ``2m`` (``b0``) and ``2m + 1`` (``b1``).

The generators are listed in the following table.

================ ================== ================ =========== ===========
sequence         polynomial         new bit          seed X      seed Y
================ ================== ================ =========== ===========
training         x^15 + x^14 + 1    s[14] ^ s[13]    15'h0001    15'h2AAB
pilots           x^9 + x^5 + 1      s[8] ^ s[4]      9'h1FF      9'h0AA
================ ================== ================ =========== ===========

Pilot ``m`` is the symbol at ``n = TRAIN_LEN + m * PILOT_GAP``. Training and
pilots are QPSK points ``I = 1 - 2 b0`` and ``Q = 1 - 2 b1``. In 16QAM they
are the corner points, three times the QPSK point on the 16QAM grid. The
X and Y training sequences differ, and neither equals a quarter-turn rotation
of the other or of its conjugate, which the model test checks.

2.3 Bit mapping
---------------

Payload bits are Gray mapped per dimension. QPSK carries ``b0`` on I and
``b1`` on Q, with a zero bit mapped to the positive level. 16QAM carries
``b0 b1`` on I and ``b2 b3`` on Q as given in the following table.

===== ====== ======
bits  level  note
===== ====== ======
00    +3     outer
01    +1     inner
11    -1     inner
10    -3     outer
===== ====== ======

The transmitted constellation has unit average power per polarization
(QPSK points divided by the square root of 2, 16QAM levels by the square
root of 10).

3 Formats and streams
=====================

3.1 Vectors
-----------

A complex value is packed as ``{Q, I}`` with I in the low half, both two's
complement. Element ``k`` of a vector of elements of width ``W`` sits at bits
``[k*W +: W]``, and element 0 is the earliest in time. Two polarizations
travel on separate buses with the suffixes ``_x`` and ``_y``.

The ADC word packs lane ``l`` (0 XI, 1 XQ, 2 YI, 3 YQ) sample ``k`` at bits
``[(l*2P + k)*8 +: 8]``, two's complement.

3.2 In-line streams
-------------------

Every in-line stream is a ``valid`` bit and data. A low ``valid`` is a gap,
which only a loss of signal produces. The streams between units are listed in
the following table. The latency column is the unit's fixed latency from its
input word to its output word in clocks, and each value is the one in
``dt_params.vh``.

=========== =================================== ============ =========
stream      content                             element      latency
=========== =================================== ============ =========
adc         4 lanes of 2P real samples          8 bits       
fe          2P complex samples per pol          2 x 10 bits  DT_LAT_FE
cdc         2P complex samples per pol          2 x 10 bits  DT_LAT_CDC
tr          2P complex samples per pol          2 x 10 bits  DT_LAT_TR
mimo        P complex symbols per pol           2 x 10 bits  DT_LAT_MIMO
fsync       P complex symbols per pol, tag      2 x 10 bits  DT_LAT_FSYNC
foe         P complex symbols per pol, tag      2 x 10 bits  DT_LAT_FOE
cpr         P complex symbols per pol, tag      2 x 10 bits  DT_LAT_CPR
axis        LLR beat                            5 bits       DT_LAT_DMAP
=========== =================================== ============ =========

3.3 Frame tag
-------------

From dt_fsync on, each word carries a tag ``{valid, start lane L, word
index k}`` with the field positions of ``dt_params.vh``. Lane ``i`` of the
word with index ``k`` holds superframe symbol ``(P*k + i - L) mod FRAME_LEN``.
The word with index 0 holds the first training symbol at lane ``L``, and the
index counts up to ``FRAME_LEN/P - 1``. A unit that delays the stream delays
the tag by exactly its data latency. The tag's valid bit is low until frame
lock.

3.4 Time base
-------------

The receiver's time base is a 42-bit symbol counter in dt_ctl. It is cleared
by the hard reset only, advances by ``P`` at every clock after reset release,
and wraps. The ADC word presented at the clock with counter value ``T`` holds
the receive-grid samples ``2T`` to ``2T + 2P - 1``, so sample ``s`` sits at
symbol time ``s/2``.

3.5 Side channels
-----------------

Besides the in-line streams, the units exchange the side channels listed in
the following table. A channel that travels with a word of a stream is
valid in the clock of that word's ``valid`` and describes that word. The
others have the timing given in the sections named. The ``ctl_*`` outputs
of dt_ctl are listed in section 4.12.5, and the status that dt_ctl reads
from the units is given in the sections of its monitors and sequencer. Of
that status, the table lists ``eqa_out_power`` and ``cpr_err_power_x/y``,
which steer the sequencer.

============================================ ========= ========= ============================================ =======
signals                                      from      to        content and timing                           section
============================================ ========= ========= ============================================ =======
cdc_edge_valid, cdc_raw_edge, cdc_cmp_edge   dt_cdc    dt_cde,   band-edge bins of one block, raw to dt_cde   4.2
                                                       dt_tr     and compensated to dt_tr
cdg_bank_we, cdg_bank_addr, cdg_bank_data    dt_cdg    dt_cdc    writes to the idle coefficient bank          4.3
cdg_swap_req                                 dt_cdg    dt_cdc    one-clock bank swap request                  4.2
cdc_swap_ack                                 dt_cdc    dt_cdg    bank swapped on a block boundary             4.2
eqa_shift_req, eqa_shift_dir                 dt_eqa    dt_tr     recentering request and its direction        4.7.9
tr_shift_ack                                 dt_tr     dt_mimo,  with the tr word, first word at a new target 4.5.7
                                                       dt_eqa
tr_shift_dir, tr_seam_x, tr_seam_y           dt_tr     dt_mimo   with the tr word, direction of the move and  4.5.7
                                                                 sample ``k = -1`` at the word's phase
tr_phase                                     dt_tr     dt_fsync  with the tr word, applied phase              4.5.5
eqa_taps                                     dt_eqa    dt_mimo   taps used by dt_mimo's multiply              4.6.4
eqa_centroid                                 dt_eqa    dt_fsync  tap-energy centroid                          4.7.7
eqa_delay, eqa_curv, eqa_curv_valid          dt_eqa    dt_fsync  delay and filtered curvature of the taps     4.7.11
eqa_delay_valid                              dt_eqa    dt_fsync  ``eqa_delay`` is a result on the taps in use 4.7.11
eqa_reload                                   dt_eqa    dt_fsync  taps reloaded, engine not started since      4.7.11
eqa_out_power                                dt_eqa    dt_ctl    mean output power over 2,048 symbols         4.7.5
fsync_swap, fsync_conj                       dt_fsync  dt_eqa    with the fsync word, exchange and conjugate  4.7.3
fsync_quad, fsync_quad_valid                 dt_fsync  dt_cpr    quadrant found in the training               4.10
fsync_move, fsync_move_row, fsync_move_dir   dt_fsync  dt_eqa    one-clock request to move a filter row by    4.7.9
                                                                 one symbol, the row and its direction
foe_phasor                                   dt_foe    dt_eqa    with the foe word, NCO phasor per lane       4.7.3
cpr_eq_valid, cpr_test_phase, cpr_dec_err    dt_cpr    dt_eqa    decision error and test phase per symbol     4.7.3
cpr_pilot_valid, cpr_pilot_err               dt_cpr    dt_foe    pilot errors of the word                     4.10.9
cpr_err_power_x, cpr_err_power_y             dt_cpr    dt_ctl    mean decision-error power over 2,048 symbols 4.10.6
                                                                 of each polarization
============================================ ========= ========= ============================================ =======

4 Units
=======

Each unit's algorithm, fixed-point format, rounding, saturation and latency
are given in its own section below. Unless a section says otherwise, rounding
is round half up (add half an LSB, then shift right arithmetically) and every
narrowing saturates to the two's complement range of the result.

.. include:: units/dt_fe.rst
.. include:: units/dt_cdc.rst
.. include:: units/dt_cdg.rst
.. include:: units/dt_cde.rst
.. include:: units/dt_tr.rst
.. include:: units/dt_mimo.rst
.. include:: units/dt_eqa.rst
.. include:: units/dt_fsync.rst
.. include:: units/dt_foe.rst
.. include:: units/dt_cpr.rst
.. include:: units/dt_dmap.rst
.. include:: units/dt_ctl.rst
