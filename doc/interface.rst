====================================
Dittany-DSP Receiver Interface
====================================

1 Overview
==========

The receiver top level is ``dt_rx``. It has one clock, one asynchronous
active-low reset, a parallel ADC input, a frequency word to the ADC clock
synthesizer, an AXI4-Stream master for LLRs, an APB4 slave and an interrupt.
All ports are synchronous to ``clk`` except ``rst_n``. Widths below are given
at the product size ``P = 64`` with their formula.

2 Ports
=======

2.1 Port list
-------------

The ports are listed in the following table.

================ ===== ================= =========================================
port             dir   width             description
================ ===== ================= =========================================
clk              in    1                 ADC word clock, 400 MHz at P = 64
rst_n            in    1                 hard reset, asynchronous, active low
adc_valid        in    1                 ADC word valid, low only on loss of signal
adc_data         in    4096 (4*2P*8)     ADC word, section 2.2
synth_freq       out   24                synthesizer frequency word, section 2.3
m_axis_tvalid    out   1                 LLR beat valid
m_axis_tready    in    1                 sink ready, section 2.4
m_axis_tdata     out   2560 (2*P*4*5)    LLRs, section 2.4
m_axis_tuser     out   58 (3+CNT_W+48)   marker, abort, count, timestamp
m_axis_tlast     out   1                 last beat of a superframe
paddr            in    13                APB address, byte address
psel             in    1                 APB select
penable          in    1                 APB enable
pwrite           in    1                 APB write
pwdata           in    32                APB write data
pstrb            in    4                 APB write byte strobes
pprot            in    3                 APB protection, ignored
prdata           out   32                APB read data
pready           out   1                 APB ready
pslverr          out   1                 APB error
irq              out   1                 interrupt, level, active high
================ ===== ================= =========================================

2.2 ADC word
------------

Each clock with ``adc_valid`` high carries ``2P`` consecutive samples of each
of the four lanes XI, XQ, YI and YQ at two samples per symbol. Lane ``l``
(0 XI, 1 XQ, 2 YI, 3 YQ) sample ``k`` is at bits ``[(l*2P + k)*8 +: 8]`` in
two's complement, and sample 0 is the earliest. A low ``adc_valid`` is a loss
of signal, never a bubble. The receiver flushes and re-acquires after it.

2.3 Synthesizer word
--------------------

``synth_freq`` is a signed offset of the ADC sampling frequency from nominal
in units of 2^-32 of the nominal frequency (about 0.00023 ppm per LSB, range
±1953 ppm). The synthesizer samples the word every clock and applies it after
its own latency, which the timing loop models with TR_CFG.SYNTH_LAT. The word
is the sum of SYNTH_BASE and, while the timing loop is enabled, the loop's
output. During either reset it is 0.

2.4 AXI4-Stream output
----------------------

Each beat carries the payload symbols of one superframe-aligned word of ``P``
symbols per polarization, packed from slot 0. The LLR of bit ``b`` of slot
``s`` of polarization ``p`` (0 X, 1 Y) is at ``tdata[((p*P + s)*4 + b)*5 +:
5]`` in two's complement, and a positive LLR favours bit value 0. QPSK fills
``b`` = 0 and 1 and sends zeros in ``b`` = 2 and 3. Slots past the beat's
symbol count are zero. Words that hold only training produce no beat.

The ``tuser`` fields are listed in the following table, with ``CNT_W =
log2(P) + 1``.

=============== ================= ============================================
bits            field             meaning
=============== ================= ============================================
0               SOF               first beat of a superframe
1               ABORT             closing beat of an interrupted superframe
2 +: CNT_W      COUNT             payload symbols per polarization in the beat
2+CNT_W +: 48   TIMESTAMP         training arrival on a SOF beat with
                                  TS_VALID, else zero
2+CNT_W+48      TS_VALID          SOF beat whose training has a timestamp
=============== ================= ============================================

``tlast`` marks the last beat of a superframe. The timestamp is in units of
1/64 symbol on the receiver's time base, defined in the Design Specification,
section 3.4, and wraps at 2^48. A SOF beat with TS_VALID low carries a
superframe whose training gave no timestamp, because the equalizer had not
yet measured taps that it had just replaced (Design Specification, section
4.8.7). TS_VALID covers the timestamp only. After a singular
reinitialization with LOL_CFG.SING_EN clear, the Y LLRs can be wrong from
the reinitialization until a training check clears the frame lock (Design
Specification, section 4.8.6), so software that needs every superframe
correct must set SING_EN.

The output does not follow the AXI4-Stream rule that a beat is held until it
is accepted, because the downstream FEC must always accept it. A beat
offered while ``tready`` is low is dropped, DROP_COUNT increments and
IRQ_STATUS.DROP is set. The next beat leaves at its normal clock. ``tvalid``
never depends on ``tready``.

When the sequencer leaves the locked state, or software stops it, requests a
mode change or sets the datapath soft reset, LLRs stop at once. If a
superframe is open, the next clock carries a closing beat with SOF clear,
ABORT set, COUNT zero and ``tlast`` set, whether or not ADC words still
arrive. ``tvalid`` then stays low until the first SOF beat after frame lock.

2.5 APB4 slave
--------------

Registers are 32 bits wide at word-aligned byte addresses, and ``paddr[1:0]``
is ignored. Register accesses complete with no wait state (``pready`` high in
the access phase). A read of the snapshot window takes one wait state. Byte
lanes whose ``pstrb`` bit is low are not written. Reads ignore ``pstrb``,
and ``pprot`` is ignored. A read returns the register's value in the clock
in which it completes.

``pslverr`` is raised, and a write has no effect, for an address in 0x000 to
0xFFF that the register map does not list, for any write to the snapshot
window, and for a read of the snapshot window while a capture runs (``prdata``
is zero). A write to a read-only register is ignored without error.

2.6 Port timing
---------------

Every port except ``clk`` is timed against the rising edge of ``clk`` at
400 MHz (2,500 ps). The delays outside the receiver that the constraints of
synthesis and layout assume are given in the following table. An input
delay is the time after the clock edge at which the input changes, and an
output delay is the time that the logic outside needs before the next edge
(maximum) or after the same edge (minimum).

=============================== ========= ========= ==============================
ports                           minimum   maximum   applies to
=============================== ========= ========= ==============================
input delay                     50 ps     500 ps    every input, ``rst_n`` included
output delay                    50 ps     500 ps    every output
driving cell                    BUFx2     BUFx2     every input
load                            2 fF      2 fF      every output
=============================== ========= ========= ==============================

The release of ``rst_n`` is timed like any input, although the receiver
synchronizes it (section 3), and a unit's own reset port is timed the same
way when the unit is laid out alone.

3 Resets
========

The hard reset ``rst_n`` is asserted asynchronously and released through a
two-stage synchronizer. It resets every unit, the register file, the
sequencer and the time base. While it or its synchronizer is active,
``pready`` is low so no APB transfer completes, ``m_axis_tvalid`` is low,
ADC words are discarded and ``synth_freq`` is 0. The first APB access
completes in the first clock after the synchronized reset is released. The
datapath reset is released on the same edge, so STATUS reads its reset value
from the first clock in which ``pready`` is high. The first ADC word taken
after a hard reset is that of the first clock in which ``pready`` is high.

A hard reset meets the other interfaces as follows.

- An APB transfer in progress when ``rst_n`` is asserted is held by
  ``pready`` and completes in the first clock after the release, against the
  reset register file. A write then takes effect and a read returns the
  reset value. This includes a transfer whose access phase is the clock in
  which ``rst_n`` falls, because ``pready`` falls in that clock. A transfer
  that completed at the edge before ``rst_n`` fell has completed normally,
  and a write it made is then reset. Note that ``pready`` falls through the
  clear of the reset synchronizer, a path that no timing run bounds
  (Verification Plan, section 12.3).
- A superframe open on the output gets no closing beat, because
  ``m_axis_tvalid`` is low from the assertion on. The sink must drop a
  superframe whose ``tlast`` it has not seen when the receiver is reset.
- A snapshot capture stops, and SNAP_STATUS reads zero after the release.
  The snapshot memory is not reset.

The datapath soft reset (CTRL.DP_RESET) resets every unit except the
register file, the sequencer's counters and the time base. When software
sets the bit, the LLR gate closes first, an open superframe is closed with an
abort beat, and then the datapath reset is asserted. It stays asserted while
the bit is set and is released through its own synchronizer when software
clears it. During it APB keeps working, configuration registers keep their
values, status registers read the datapath's reset values, STATUS.DP_RESET
reads 1, the sequencer holds in IDLE, ``m_axis_tvalid`` is low, ADC words
are discarded and ``synth_freq`` is 0. After release the sequencer starts
from FLUSH if CTRL.RUN is set. RETRY_COUNT, STATUS.FAIL_STATE,
STATUS.CAUSE, IRQ_STATUS and the snapshot are kept, and a capture goes on.
It takes no word from the clock in which the datapath reset is asserted
until the reset is released, so that no entry is sampled while the reset
clears the stream, and after the release it is suspended while its stream
is not valid. The monitor registers read zero (section 4.9).

The datapath reset is asserted between 4 and 16 clocks after the write that
sets CTRL.DP_RESET, once the abort beat has left. A write that clears the
bit before then cancels the reset. The sequencer has already gone to IDLE
and the LLR gate has closed, so an open superframe still ends with its abort
beat, but the datapath is not reset, STATUS.DP_RESET never reads 1 and the
sequencer starts again from FLUSH if CTRL.RUN is set.

4 Registers
===========

4.1 Register map
----------------

The registers are listed in the following table. Access types are RW (read
and write), RO (read only), W1C (write one to clear) and RC (read only,
cleared by any write).

======= =============== ====== ============ ======================================
offset  name            access reset        fields
======= =============== ====== ============ ======================================
0x000   ID              RO     0x44540100   identification
0x004   CTRL            RW     0x00000000   RUN, DP_RESET, MOD16, CD_FIXED, TR_LOOP
0x008   STATUS          RO     0x00000010   sequencer state and lock flags
0x00C   IRQ_STATUS      W1C    0x00000000   sticky interrupt flags
0x010   IRQ_ENABLE      RW     0x00000000   interrupt enables
0x014   CD_SET          RW     0x00000000   [15:0] dispersion for CD_FIXED, ps/nm
0x018   CD_APPLIED      RO     0x00000000   [15:0] dispersion of the active bank
0x01C   CDE_CFG         RW     0x00002006   [3:0] BLOCKS, [15:8] FLAT_RATIO
0x020   CDE_RESULT      RO     0x00000000   [15:0] CD, [16] FAIL, [17] VALID
0x024   SYNTH_BASE      RW     0x00000000   [23:0] base synthesizer word
0x028   TR_CFG          RW     0x00001084   [3:0] KP, [7:4] KI, [13:8] SYNTH_LAT
0x02C   TR_PHASE        RO     0x00000000   [15:0] timing phase, 1/1024 symbol
0x030   FE_SKEW01       RW     0x00000000   [8:0] XI skew, [24:16] XQ skew
0x034   FE_SKEW23       RW     0x00000000   [8:0] YI skew, [24:16] YQ skew
0x038   FE_CFG          RW     0x7A880060   section 4.6
0x03C   FE_LOS          RW     0x00000100   [15:0] loss-of-signal threshold
0x040   EQ_CFG          RW     0x00000007   [3:0] MU, [6:4] AVG, [8] INIT
0x044   EQ_CMA_R2       RW     0x00004000   [15:0] CMA radius squared
0x048   FOE_CFG         RW     0x00000046   [3:0] KP, [7:4] KI
0x04C   FOE_FREQ        RO     0x00000000   [23:0] NCO frequency word
0x050   CPR_SLIPS       RC     0x00000000   [15:0] slip corrections
0x054   FSYNC_STAT      RO     0x00000000   section 4.7
0x058   TS_LO           RO     0x00000000   timestamp [31:0]
0x05C   TS_HI           RO     0x00000000   [15:0] timestamp [47:32]
0x060   DROP_COUNT      RC     0x00000000   [15:0] dropped beats
0x064   RETRY_COUNT     RO     0x00000000   [15:0] acquisition retries
0x068   NOISE_VAR       RO     0x00000000   [15:0] X, [31:16] Y
0x06C   PILOT_ERR_X     RO     0x00000000   [15:0] pilot bit errors, X
0x070   PILOT_ERR_Y     RO     0x00000000   [15:0] pilot bit errors, Y
0x074   EQ_STATUS       RO     0x00000000   [15:0] error power, [31:16] centroid
0x078   FE_POWER        RO     0x00000000   [15:0] input power
0x080   TIMEOUT0        RW     0x000000C8   [23:0] FLUSH settle, clocks
0x084   TIMEOUT1        RW     0x00001000   [23:0] CD_SCAN limit, clocks
0x088   TIMEOUT2        RW     0x00000200   [23:0] CD_LOAD limit, clocks
0x08C   TIMEOUT3        RW     0x00002000   [23:0] TIMING limit, clocks
0x090   TIMEOUT4        RW     0x00001000   [23:0] CMA dwell, clocks
0x094   TIMEOUT5        RW     0x00002000   [23:0] FRAME_SRCH limit, clocks
0x098   TIMEOUT6        RW     0x00002000   [23:0] CARRIER limit, clocks
0x09C   TIMEOUT7        RW     0x00002000   [23:0] FRAME_LOCK limit, clocks
0x0A0   SNAP_CTRL       RW     0x00000000   section 4.8
0x0A4   SNAP_STATUS     RO     0x00000000   section 4.8
0x0A8   TR_RAIL         RW     0x007FFFFF   [22:0] timing-loop integrator rail
0x0B0   EQ_DD_CFG       RW     0xFF000606   section 4.11
0x0B8   SNR             RO     0x00000000   [15:0] X, [31:16] Y, section 4.9
0x0BC   CD_CHANNEL      RO     0x00000000   [15:0] channel dispersion, section 4.9
0x0C0   FREQ_OFFSET     RO     0x00000000   [23:0] carrier offset, section 4.9
0x0C4   DGD             RO     0x00000000   [15:0] differential group delay, section 4.9
0x0E0   TIMEOUT8        RW     0x00000800   [23:0] RDE dwell, clocks
0x0E4   TIMEOUT9        RW     0x00002000   [23:0] COARSE limit, clocks
0x0E8   TIMEOUT10       RW     0x00002000   [23:0] PLL limit, clocks
0x0EC   TIMEOUT11       RW     0x00000200   [23:0] DD dwell, clocks
0x0F0   LOL_CFG         RW     0x01104010   section 4.10
0x1000  SNAP_DATA       RO     undefined    1,024 snapshot entries
======= =============== ====== ============ ======================================

Unlisted bits read as zero and ignore writes. STATUS resets to 0x00000010
because loss of signal is reported while ``adc_valid`` is low. Signed fields are two's
complement. A status register that reflects the datapath reads the
datapath's reset value while the datapath is in reset.

4.2 CTRL
--------

The CTRL fields are listed in the following table.

===== ========== ================================================================
bit   field      meaning
===== ========== ================================================================
0     RUN        1 runs the acquisition sequencer, 0 returns it to IDLE
1     DP_RESET   datapath soft reset, section 3
2     MOD16      0 DP-QPSK, 1 DP-16QAM
3     CD_FIXED   1 loads CD_SET instead of scanning
4     TR_LOOP    1 closes the timing loop onto ``synth_freq``
===== ========== ================================================================

A change of MOD16 or CD_FIXED while RUN is set is a mode change. It drops the
LLR gate like a loss of lock (with the abort beat) and restarts acquisition
from FLUSH, without setting LOCK_LOST. The mode change takes effect in the
clock after its write completes, the first clock in which CTRL holds the new
value. A loss of lock in that clock loses to the mode change, so it sets no
LOCK_LOST, loads nothing into STATUS.CAUSE and adds nothing to RETRY_COUNT.
RETRY_COUNT is cleared when RUN rises.

4.3 STATUS
----------

STATUS bits [3:0] hold the sequencer state (the ``DT_SEQ_*`` encoding of the
register include file: 0 IDLE, 1 FLUSH, 2 CD_SCAN, 3 CD_LOAD, 4 TIMING,
5 CMA, 6 RDE, 7 FRAME_SRCH, 8 COARSE, 9 PLL, 10 CARRIER, 11 DD,
12 FRAME_LOCK, 13 LOCKED, 14 FAIL). The other bits are listed in the
following table.

===== ============ ============================================================
bit   field        meaning
===== ============ ============================================================
4     LOS          loss of signal
5     CD_DONE      a bank for the current acquisition is active
6     TR_LOCK      timing lock
7     EQ_LOCK      the equalizer has passed its CMA dwell
8     CAR_LOCK     carrier lock
9     FRAME_LOCK   frame lock
10    ACQ_FAIL     the last acquisition attempt timed out
11    BANK_SEL     active CD bank
12    CDG_BUSY     a bank fill is running
13    DP_RESET     the datapath is in reset
14    CDE_BUSY     a CD scan is running
19:16 FAIL_STATE   the state whose timeout, test or scan failure last went to FAIL
26:20 CAUSE        the causes of the last loss of lock, one bit each
===== ============ ============================================================

The CAUSE bits are, from bit 20: LOS, TR (timing lock lost), CAR (carrier
lock lost), FRAME (frame lock lost), MISS (training misses reached
LOL_CFG.MISS_LIMIT), SLIP (slip corrections reached LOL_CFG.SLIP_LIMIT) and
SING (equalizer singularity). FAIL_STATE and CAUSE are zero after reset and
clear when CTRL.RUN rises. The conditions and their timing are given in the
Design Specification, section 4.12.3.

4.4 Interrupts
--------------

IRQ_STATUS bits are set by events and cleared by writing one. An event in the
same clock as a clearing write leaves the bit set. ``irq`` is high while any
bit of IRQ_STATUS AND IRQ_ENABLE is set. The bits are listed in the following
table.

===== ============ ============================================================
bit   field        event
===== ============ ============================================================
0     DROP         a beat was dropped with ``tready`` low
1     LOCK_LOST    loss of lock while LOCKED, section 4.10
2     ACQ_FAIL     a sequencer state timed out
3     FRAME_LOCK   the sequencer reached LOCKED
4     SNAP_DONE    a snapshot capture finished
===== ============ ============================================================

4.5 Counters and shared values
------------------------------

The following outcomes hold wherever software and hardware meet on one
register.

- RETRY_COUNT adds one for every attempt that ends in FAIL and for every
  loss of lock, and saturates at 0xFFFF. It clears when CTRL.RUN rises.
- DROP_COUNT saturates at 0xFFFF. A beat offered while ``tready`` is low at
  clock ``t`` is counted, and sets IRQ_STATUS.DROP, at the end of clock
  ``t + 1``, so a read sees it from clock ``t + 2``. A write clears
  the count, and a drop counted in the same clock as the clearing write is
  counted after the clear, so the register reads 1.
- CPR_SLIPS behaves the same way for slip corrections.
- CD_SET is sampled when the sequencer enters CD_LOAD. A write during a bank
  fill does not change the fill in progress and is used at the next load.
- CD_APPLIED changes only when the bank swap takes effect.
- CD_SET, CD_APPLIED, CDE_RESULT.CD and CD_CHANNEL hold dispersion as
  ``D = d(tau)/d(lambda)`` in ps/nm, positive for standard single-mode
  fiber at 1550 nm. The bank for a value ``D`` undoes a fiber of dispersion
  ``D`` (Design Specification, section 4.3.1).
- TS_LO holds bits [31:0] of the timestamp of the last training that gave
  one. TS_HI
  returns bits [47:32] of the timestamp that TS_LO returned at its last
  read, and 0 before the first, so a TS_LO then TS_HI read pair is
  consistent even if a new training arrives in between.
- CD_SET is loaded for CD_FIXED at the transition from FLUSH to CD_LOAD.
  A write that completes in the last clock of FLUSH is not loaded and is used
  at the next load.
- A TIMEOUTn write takes effect in the next clock. The timer of the current
  state is compared with "greater than or equal", so a timeout lowered below
  the clocks already spent in its state ends the state within three clocks
  of the write, as if it had been reached.
- RETRY_COUNT, STATUS.FAIL_STATE and STATUS.CAUSE clear when CTRL.RUN rises.
  The sequencer is then in IDLE, where none of them can change, so the clear
  meets no update.
- A loss of signal and a state timeout in the same clock return the
  sequencer to FLUSH with no failure (Design Specification, dt_ctl section
  4.12.3).
- A write that sets EQ_CFG.INIT and the equalizer reload that FLUSH makes
  may fall in the same clock or in either order. Each reloads the initial
  taps, and the order is free.
- Configuration registers other than CTRL may be written at any time. A new
  value takes effect at the unit's next use of it, except that the frame,
  equalizer and carrier settings written while LOCKED take effect without a
  re-acquisition.

4.6 FE_CFG
----------

The FE_CFG fields are listed in the following table. The loop steps are
powers of two, ``2^-shift``.

======== ============ =========================================================
bits     field        meaning
======== ============ =========================================================
9:0      GAIN_TARGET  target mean absolute value per real lane, output LSBs
19:16    DC_SHIFT     DC loop step
23:20    GAIN_SHIFT   gain loop step
27:24    GS_SHIFT     orthogonalization loop step
28       DC_EN        DC loop enable
29       GAIN_EN      gain loop enable
30       GS_EN        orthogonalization loop enable
======== ============ =========================================================

4.7 FSYNC_STAT
--------------

The FSYNC_STAT fields are listed in the following table.

======== ============ =========================================================
bits     field        meaning
======== ============ =========================================================
0        FOUND        training found three times one superframe apart
1        LOCK         frame lock
2        SWAP         X and Y are exchanged
3        CONJ         the input is conjugated
7:4      QUAD         quadrant sent to phase recovery, X in [5:4]
15:8     MISS         training misses in lock, saturating
======== ============ =========================================================

4.8 Snapshot
------------

The snapshot captures one complex element of each polarization per captured
word of a chosen stream into a 1,024-entry memory of 32-bit words (4 KiB),
which software then reads over APB. The SNAP_CTRL fields are listed in the
following table.

======== ============ =========================================================
bits     field        meaning
======== ============ =========================================================
0        START        write 1 to start a capture, reads as BUSY
3:1      TAP          0 fe, 1 cdc, 2 tr, 3 mimo, 4 cpr
11:4     LANE         element index within the word, modulo the word's width
15:12    DECIM        capture every 2^DECIM valid words
16       TRIG         0 capture at once, 1 center the capture on a loss of lock
======== ============ =========================================================

The SNAP_STATUS fields are listed in the following table.

======== ============ =========================================================
bits     field        meaning
======== ============ =========================================================
0        BUSY         a capture is running or waiting for its trigger
1        DONE         the last capture finished
2        TRIGGERED    the loss of lock of a TRIG = 1 capture has been seen
25:16    FIRST        entry index of the oldest entry of the last capture
======== ============ =========================================================

Entry ``n`` is read at 0x1000 + 4n and holds ``{Y.Q, Y.I, X.Q, X.I}``, each
the eight most significant bits of the 10-bit part. A write of SNAP_CTRL
with START set (and its byte strobe set) and TAP at most 4 starts a capture
with the TAP, LANE, DECIM and TRIG values of the same write, clears DONE,
TRIGGERED and FIRST and sets BUSY. A write while no capture runs stores TAP,
LANE, DECIM and TRIG, whether or not it starts a capture. Any write of
SNAP_CTRL during a capture is ignored, and a START with TAP above 4 starts
nothing. A capture is
suspended while the tap point's stream is not valid.

With TRIG = 0 the capture writes entries 0 to 1,023 in order, and FIRST
stays 0. With TRIG = 1 the capture writes the memory as a ring, wrapping
from entry 1,023 to entry 0, until the sequencer reports a loss of lock
(IRQ_STATUS.LOCK_LOST). TRIGGERED is set in the clock after it, and the
capture then writes 512 more entries and stops, so that the 512 entries
before the loss of lock are kept. FIRST is then the entry after the last one
written, and the entry at index ``(FIRST + k) mod 1024`` is the ``k``-th
oldest. If fewer than 512 entries were written before the trigger, the
oldest entries are left from an earlier capture.

When a capture ends, BUSY clears and DONE and IRQ_STATUS.SNAP_DONE are set
in the same clock. A TRIG = 1 capture waits without limit, and software can
end the wait only by a hard reset. A read of the snapshot window takes one
wait state. While BUSY is set, such a read completes with ``pslverr`` and
``prdata`` zero (section 2.5), because the capture owns the memory port.
A read whose two clocks meet the end of a capture completes either that way
or with the stored entry, and a SNAP_CTRL write that completes as BUSY
clears is either ignored or starts the next capture. Software that needs one
outcome waits for DONE.
Writes to the window always fail. The snapshot runs on the hard reset only,
so a datapath reset neither stops a capture nor changes the memory.

4.9 Monitors
------------

The monitor registers hold values that dt_ctl derives from the datapath.
Each is zero after the hard reset and while the datapath is in reset, and
each block count restarts when either reset ends. They are listed in the
following table, where T is the symbol period.

============ ========= ==================================================================
register     unit      value
============ ========= ==================================================================
SNR          1/256 dB  Es/N0 per polarization from the pilot estimate of dt_dmap
CD_CHANNEL   ps/nm     dispersion of the fiber, CD_APPLIED with the conjugation undone
FREQ_OFFSET  kHz       carrier frequency removed by dt_foe, coarse word and pilot loop
DGD          1/1024 T  differential group delay of the equalizer taps
============ ========= ==================================================================

**SNR.** Let ``a`` and ``N`` be the amplitude and the clamped noise variance
that dt_dmap estimated from the pilots of one superframe (Design
Specification, section 4.11.5), where ``N`` is the value shown in NOISE_VAR.
With the approximate base-2 logarithm ``L``, defined for an unsigned
integer ``v`` with leading one at bit ``e`` as ``L(v) = 256 e + f``, where
``f`` is the eight bits below the leading one (bits ``e-1`` to ``e-8``,
zero-filled below bit 0), and ``L(0) = 0``, the field of each polarization
is

.. code-block:: none

   S   = 2 * a * a
   D   = ((L(S) - L(N)) * 771) >>> 8
   SNR = 0                                  if a = 0 or N = 0
   SNR = clamp(D - 654 * MOD16, 0, 65535)   otherwise

where ``MOD16`` is CTRL.MOD16. The constant 771/256 converts an octave to
decibels, and 654/256 dB is the ratio 9/5 between the power of the 16QAM
corner pilots and the mean 16QAM symbol power. The field follows NOISE_VAR
two clocks after it changes, so it holds the estimate of the superframe
before the one on the output and is zero while LLRs are disabled. The
logarithm is low by at most 0.086 octave, so the field is within 0.26 dB of
``10 log10(2a^2/N)`` less the 16QAM ratio.

**CD_CHANNEL.** The field is CD_APPLIED while FSYNC_STAT.CONJ is 0 and its
negation while CONJ is 1, because a conjugated input turns the dispersion of
the fiber into its negative. The negation of -32768 is 32767. The field is
registered, so it follows either input one clock later. With frame lock the
field holds the dispersion of the fiber.

**FREQ_OFFSET.** The clocks after the hard reset is released are split into
blocks of 1,024. At the last clock of each block, with ``F`` the signed
value of ``foe_nco_freq`` (Design Specification, section 4.9.3) in every
clock of the block,

.. code-block:: none

   M           = floor(sum of F over the block / 1024)
   FREQ_OFFSET = clamp(floor(M * 100000 / 65536), -2^23, 2^23 - 1)

and the register shows the new value from the next clock. A positive value
means that the carrier lies above the local oscillator. The factor
100000/65536 is 25.6 GHz over 2^24 in kHz. The word ``F`` is the coarse
word plus the pilot loop's integral and proportional terms, and the mean
over a block removes most of the proportional term. Before COARSE and
after a loss of lock ``F`` is zero.

**DGD.** The estimate treats the 2x2 tap set of dt_eqa (Design
Specification, section 4.7) as a Jones matrix ``W(f)`` and takes the
difference of the group delays of its two principal states from the
eigenvalues of ``W(+f) adj W(-f)`` at ``f`` = 1/8 of the symbol rate. For
first-order PMD this is the DGD that the equalizer undoes, and PDL, the SOP
and the common delay do not change it. The computation is given bit for bit
in the Design Specification, section 4.7.11.

The clocks after either reset ends are numbered from 0 in blocks of 128.
The taps on ``eqa_taps`` at clock 0 of a block give the value that DGD
shows from clock 83 of that block on. On taps that the equalizer converged
on a channel of 0 to 30 ps DGD with up to 6 dB PDL at Es/N0 10 dB, the
reading was within 3% plus 51/1024 symbol (2 ps) of the channel's DGD
(``make test``, ``test_ctl_dgd_unit.py::test_engine_against_channel``).
Noise on the taps sets a floor of about 20 to 45/1024 symbol at zero DGD.
In a top-level run at ``P = 16`` with 10 ps DGD (262/1024 symbol) and Es/N0
9 dB, four reads in lock gave 243, 264, 261 and 241
(``test_top_monitor.py::test_pilot_monitors_and_channel_figures``).

4.10 Loss-of-lock configuration
-------------------------------

LOL_CFG sets the loss-of-lock causes that are counted in LOCKED. Frame
misses and slip corrections are counted as given in the Design
Specification, section 4.12.3. The fields are listed in the following
table.

======== ============ ======= ====================================================
bits     field        reset   meaning
======== ============ ======= ====================================================
7:0      MISS_LIMIT   16      training misses in LOCKED that lose lock, 0 off
15:8     SLIP_LIMIT   64      slip corrections per window that lose lock, 0 off
20:16    SLIP_WIN     16      slip window of 2^SLIP_WIN clocks
24       SING_EN      1       an equalizer singularity in LOCKED loses lock
======== ============ ======= ====================================================

4.11 EQ_DD_CFG
--------------

EQ_DD_CFG holds the equalizer settings of the radius-directed and
decision-directed modes and the decision level of phase recovery. Their use
is given in the dt_eqa and dt_cpr sections of the Design Specification. The
fields are listed in the following table.

======== ============ ======= ==================================================================
bits     field        reset   meaning
======== ============ ======= ==================================================================
3:0      RDE_MU       6       step exponent in RDE mode
6:4      RDE_AVG      0       blocks per gradient average minus one in RDE mode
11:8     DD_MU        6       step exponent in DD mode
14:12    DD_AVG       0       blocks per gradient average minus one in DD mode
23:16    DD_LEVEL     0       decision level per part, symbol LSB, 0 for the modulation's level
31:24    DD_LIMIT     255     limit of each part of the decision error, symbol LSB
======== ============ ======= ==================================================================

A DD_LEVEL of 0 selects the level that pairs with the reset value of
EQ_CMA_R2, which is 91 when CTRL.MOD16 is 0 and 35 when it is 1. The reset
values thus serve both modulations, and a DP-16QAM receiver needs no
register other than CTRL to be written. RDE_MU and RDE_AVG are used only
in the equalizer's RDE mode, which a DP-QPSK attempt never enters. The RDE
step of 6 follows the SOP rotation of the requirements from RDE to CARRIER,
as the dt_eqa section of the Design Specification gives. A nonzero DD_LEVEL is used as it
is in both modulations, and it must then pair with EQ_CMA_R2 by the rule of
the dt_eqa section of the Design Specification. The level in use follows a
change of DD_LEVEL or CTRL.MOD16 one clock later than the field itself,
and a read of EQ_DD_CFG returns the field as written.

TR_RAIL[22:0] is the unsigned limit of the timing loop's integrator in
synthesizer word units (section 2.3), and the integrator is clamped to
±RAIL. The reset value leaves the word range as the only limit, and
100 ppm is 429,497. A new TR_RAIL or EQ_DD_CFG value is used from the
unit's next loop update.
