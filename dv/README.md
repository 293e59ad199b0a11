# Dittany-DSP verification

## 1 Testbench

The top-level testbench runs `dt_rx` in Verilator with assertions on. A
NumPy/SciPy channel emulator (`dv/emu`) writes the received optical field,
and a DPI-C model of the synthesizer and ADC (`dv/tb/dt_adc_model.c`)
samples it every clock at the instants that the DUT's `synth_freq` sets. An
FEC sink checks the output framing, a bound checker (`dv/checkers/dt_rx_chk.sv`)
holds the AXI4-Stream, APB and frame-tag invariants, and a bound recorder
writes every unit's boundary stream for the bit-accurate model (`dv/model`).
Each test in `dv/tests/test_top_*.py` builds what it needs through
`dv/tb/tbrun.py`, which caches one Verilator build per parameter set under
`build/tb` and holds a file lock so that parallel tests do not build twice.
The cache key is a digest of the sources, each named by its path within its
own tree, with the flags and parameters, so a build folder stays valid when
it is copied to another checkout of the same sources.

The unit tests in `dv/tests/test_*_unit.py` drive the harnesses of
`dv/unit` one clock per stimulus line. The cdc, cpr, cde and ctl tests build
and run them through `dv/tb/unitrun.py`, which keeps a harness binary while
it is newer than its sources and includes. `DT_TB_BUILD_JOBS` sets the
compile jobs of these builds too. Every run starts from random register
values and must answer each stimulus line with one response row. The
readers of the records that several top-level tests share are placed in
`dv/tb/tbcheck.py`.

The tests drive the testbench with a script of commands. They are listed in
the following table.

| command | arguments | action |
|---|---|---|
| `wait` | clocks | wait |
| `wait_until` | cycle | wait until the cycle count is reached |
| `write` | address, data, strobes, expected PSLVERR | APB write |
| `read` | address, value, mask, expected PSLVERR | APB read, fails on a mismatch under the mask |
| `log` | address, name | APB read written to the results file with the `irq` level |
| `poll` | address, mask, value, limit | read until the masked value matches, fails at the limit |
| `trace` | address, mask, value, limit | as `poll`, and writes every new value read to the results file |
| `watch` | address, clocks | reads for the given clocks and writes every new value read, never fails |
| `hard_reset` | clocks | assert `rst_n` at a falling edge and release it at one |
| `tready` | mode, period, length, seed | 0 always high, 1 one low clock per period, 2 a low burst of the given length per period, 3 low with probability period/256 |
| `los` | mode, word | 0 signal, 1 `adc_valid` low, 2 light lost (noise only); at the given word after the next training arrival, or at once for -1 |
| `wait_sof`, `wait_beats` | count, limit | wait for sink markers or beats |
| `mark` | name | write the cycle to the results file |
| `end` | | finish |

Requests are driven and DUT outputs sampled half a clock from the rising
edge. A command that cannot be parsed, a failed check, an assertion, the
cycle watchdog (`+max_cycles`) and a crash all fail the run.

## 2 Cycle count and records

Cycle 0 is the first rising edge that samples `rst_n` high after the first
reset. The count keeps running through later resets. The ADC word sampled by
the DUT at cycle `c` is generated at cycle `c - 1`, with the sampling period
set by the `synth_freq` that was present at cycle `c - 1 - L`, where `L` is
the model's synthesizer latency (`latency` in the ADC settings). Cycle 0
carries `adc_valid` low.

With `+rec_dir=DIR` the recorder writes one file per stream. A line is
`<cycle> <field> ...` with each field in hex, MSB first, zero-padded to the
field's full width. The streams are listed in the following table.

| file | fields | written when |
|---|---|---|
| `adc.rec` | adc_data | adc_valid |
| `fe.rec` | fe_x fe_y | fe_valid |
| `cdc.rec` | cdc_x cdc_y | cdc_valid |
| `cdc_edge.rec` | cdc_raw_edge cdc_cmp_edge | cdc_edge_valid |
| `cdg.rec` | cdg_bank_addr cdg_bank_data | cdg_bank_we |
| `tr.rec` | tr_x tr_y tr_phase | tr_valid |
| `synth.rec` | synth_freq | every clock |
| `mimo.rec` | mimo_x mimo_y | mimo_valid |
| `taps.rec` | eqa_taps | first clock and every change |
| `fsync.rec` | fsync_x fsync_y fsync_tag fsync_swap fsync_conj | fsync_valid |
| `foe.rec` | foe_x foe_y foe_tag foe_phasor | foe_valid |
| `cpr.rec` | cpr_x cpr_y cpr_tag | cpr_valid |
| `cpr_eq.rec` | cpr_test_phase cpr_dec_err | cpr_eq_valid |
| `axis.rec` | m_axis_tdata m_axis_tuser m_axis_tlast m_axis_tready | m_axis_tvalid |
| `events.rec` | name and values | each one-clock event |
| `cfg.rec` | name and value of each `ctl_*` net | first clock and every change |

Events carry `ctl_cd_value` on `ctl_cd_load`, `cde_cd_value` and `cde_fail`
(two fields) on `cde_done`, `fsync_ts`, `fsync_quad`, `foe_nco_freq` and
`cpr_pilot_err` on their valid strobes, `eqa_shift_dir` on
`eqa_shift_req`, `fsync_move_row` and `fsync_move_dir` on `fsync_move`, and
`tr_shift_dir`, `tr_seam_x` and `tr_seam_y` on `tr_shift_ack`. `tr_lock`,
`eqa_out_power` and `fsync_miss_count` are written with their new value at
every change, and `cpr_err_power` with the new values of
`cpr_err_power_x` and `cpr_err_power_y` (two fields) at every change from
65535.
The other events, `eqa_singular` among them, carry 1. The ADC model also writes
`truth.txt`, one line per training arrival with the superframe number and
its receive-grid sample position, counted from sample 0 of the word at
cycle 0.

## 3 Channel emulator

The transmitter sends whole superframes of the Design Specification,
section 2, from a seeded generator, shaped by a root-raised-cosine pulse
with a roll-off of 0.2 at 25.6 GBd and 8 samples per symbol, with unit
average power per polarization. The channel is applied to a periodic record
in the frequency domain, then in time. The impairments are listed in the
following table in the order they are applied.

| impairment | model |
|---|---|
| chromatic dispersion | `exp(+j pi lambda^2 D f^2 / c)` at 1550 nm, `f` from the transmit carrier, so a positive `D` delays the lower frequencies |
| first-order PMD | principal states rotated by an angle, delayed by -DGD/2 and +DGD/2 |
| PDL | power ratio in dB between two axes at an angle |
| SOP rotation | Jones rotation at half the given Stokes rate in rad/s, from a start angle, with an optional phase `p` that gives `[[c, -s e^-jp], [s e^jp, c]]` |
| oscillator | start phase, frequency offset plus a Wiener phase of the combined linewidth, and phase jumps at chosen symbols |
| AWGN | complex noise of density `N0` from Es/N0 per polarization, flat up to 25.6 GHz either side of the oscillator |

The `garbled_trainings` setting names superframes, by the numbers that
`arrivals.txt` gives them, whose training symbols off the pilot grid are
sent as random points at the training's level from a generator of their
own. The symbols on the pilot grid, the payload and every other draw are
those of the same seed without it.

The field is written as I + jQ of a baseband `exp(+j 2 pi f t)`, and a
positive frequency offset places the carrier above the local oscillator.
This is the convention of the receiver's FREQ_OFFSET register, in which a
fiber of positive dispersion has the group delay `-lambda^2 D f / c`.

The `pattern` setting replaces the superframes by an unmodulated stream:
`constant` sends one QPSK point, and `dotting` turns it by a half turn per
symbol on X and a quarter turn on Y, which keeps a clock tone while every
differential product of a polarization is the same.

Records of up to 2^23 emulator samples (about a million symbols) are
transformed whole. A longer record is written in overlap-save blocks of 2^21
samples with a guard of 1,024 symbols either side. Only the symbols are then
held whole, and the 4-million-symbol record of a P = 64 acquisition run
takes 0.9 GB. Without noise the blocks agree with the
whole-record field to within 1e-4 of unit amplitude. The noise and the
Wiener phase of a blocked record are drawn per block from generators of
their own, so it carries the same payload bits as a whole record of its seed
but other noise.

Es/N0 is the energy of a unit-power symbol of one polarization over `N0`,
the same definition as the model's closed-form BER. The true arrival of
each training sequence is the instant of its first symbol at the transmit
carrier, at which the dispersion and the PMD add no mean delay.

## 4 ADC model

The model reads `field.bin` (a 40-byte header and float32 XI, XQ, YI, YQ per
emulator sample). The ADC runs at two samples per symbol times
`1 + ppm*1e-6 + synth_freq*2^-32`, and a word's `2P` samples share one
period. The setting `ppm_steps` (`CYCLE:PPM` pairs separated by commas)
changes the clock offset from the word sampled at each given cycle. Each lane is interpolated with an 8-point Lagrange interpolator,
whose error on a tone at 0.7 times the symbol rate is below -100 dB (the C
self-test measures it). Per-lane skew (in ADC samples), IQ phase imbalance
`Q' = Q cos(phi) - I sin(phi)`, gain, DC offset, IQ swap and X/Y swap
follow. Samples are scaled by `scale` (40 LSB per unit amplitude by
default), rounded half up and saturated to 8 bits. With the light lost the
lanes carry noise of the record's own variance. A run that needs field past
the end of the record fails.

A second field of the same length can be named with `field_switch`. It is
written by the emulator from the same seed through another channel, so the
symbols, noise and oscillator are those of the first field. The model takes
it in one of three ways, listed in the following table.

| setting | the second field is used |
|---|---|
| none | from the end of a loss of signal (`los 0 -1`), as after a protection switch |
| `field_switch_cycle` | from the word sampled at the given cycle |
| `field_blend` | blended in with a weight that is linear between `CYCLE:WEIGHT` points |

## 5 Running

`make test` runs `pytest dv/tests`. A single test is run with, for example,
`python3 -m pytest dv/tests/test_top_e2e.py -k cd_fixed_p16 -s`, which
prints the measured BER against theory. Work files and records go to
`build/tb/runs/<module>/<test>`. Setting `DT_TB_RTL_ROOT` to a folder that holds a
copy of `rtl/` builds the testbench against that copy instead of the working
tree.
