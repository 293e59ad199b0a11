# Dittany-DSP reference model

## 1 Design

`dtmodel` is the bit-accurate, transaction-level model of the receiver. It is
written from the Design Specification alone, in Python 3.11 with NumPy and
SciPy. Each unit class takes the unit's input words in order, with the clock
of each word where timing matters, and returns its output words. State is
kept between calls. Widths and latencies are read from the shared include
files, so the model follows them without copies.

The modules are listed in the following table.

| module | content |
|---|---|
| `frame` | PRBS generators, training and pilots, superframe layout, Gray mapping |
| `theory` | closed-form BER of Gray QPSK and 16QAM over AWGN, its inverse, and linear receivers behind a 2x2 channel |
| `pack`, `params` | hex bus values to integer arrays, include-file parameters |
| `record`, `recwrite` | reader and writer of the testbench stream records |
| `fe`, `cdc`, `cdg`, `cde`, `tr`, `mimo`, `eqa` | front end to tap adaptation |
| `eqdet` | delay and DGD engine of dt_eqa, and `eqa_delay` by clock |
| `fsync`, `foe`, `cpr`, `dmap` | frame sync to output stream |
| `ctl` | SNR, CD_CHANNEL, FREQ_OFFSET and DGD monitor values from their inputs |
| `check` | stage-by-stage replay of recorded DUT streams |
| `float_model` | floating-point twin of the datapath units |
| `tr_float` | floating-point clock-tone estimators, coherence test and timing loop, and the error split of a recorded timing run |

The state of each unit model is given in the following table. A unit output
that is not listed is not modelled.

| unit | modelled exactly | not modelled |
|---|---|---|
| dt_fe | samples, skew interpolator, DC, gain and Gram-Schmidt loops | `fe_los`, `fe_power` |
| dt_cdc | FFT, bank multiply, IFFT, band-edge bins, bank swap and acknowledge | |
| dt_cdg | bank writes and swap requests, restart on load | `cdg_busy` |
| dt_cde | tone matrix, metric, coarse and refine scan, flat test, result clock | `cde_busy` |
| dt_tr | tone matrix and determinant, coherence test of weak blocks, smoothing with its half-symbol wrap about the loop centre, interpolator with its seam sample, recentering target and direction, loop centre, lock windows and `tr_lock`, PI timing loop with its pending window and integrator rail, and `synth_freq` | |
| dt_mimo | butterfly filter, history edit at a recentering move | |
| dt_eqa | CMA, RDE and decision-directed errors, gradient, averaging per mode, the DD out-of-band leak from the taps of the clock before the update, update timing, init, singularity reinitialization by the parallel and row delay tests, recentering request and tap move, row move with its deferral and cancellation, error power, centroid, and the delay engine with `eqa_delay` | `eqa_singular` as a port |
| dt_fsync | sector search with the training mean removed, frame state, tag, swap, conjugation, lag check of the search with `fsync_lagged`, lag sums and lag decision at dt_cpr's output, quadrant, row move requests and their count, `fsync_miss_count`, timestamp with its superframe average | `fsync_lock` as a port |
| dt_foe | NCO rotator, phasors, coarse estimate, its loading and the discard of lagged trainings, `foe_lock`, which the stage check does not compare because the testbench does not record it | |
| dt_cpr | fourth power, blind phase search, window, test phase, unwrap, pilot decisions, decision error, lock score per word, `cpr_test_phase`, `cpr_dec_err`, `cpr_pilot_err`, the decision-error power `cpr_err_power_x/y` | the clock at which `cpr_lock` changes, `cpr_slip_count` |
| dt_dmap | alignment, QPSK and 16QAM LLRs with the sign of small terms, noise scale from every pilot two superframes on, beat timing, marker, abort beat | drop counter, noise and pilot monitors |
| dt_ctl | time base `ctl_symtime`, the SNR, CD_CHANNEL, FREQ_OFFSET and DGD values as functions of their inputs, and the outcome of the power test at the end of CMA and of the decision-error test at the end of DD (`cma_exits`, `dd_exits`) | registers, the rest of the sequencer |

## 2 Stage check

`check_stages` replays, for each unit, the DUT's recorded inputs of that unit
through its model and compares the outputs word for word, including the
clock of each word. Closed loops are cut at every unit, because each model
takes the DUT's own inputs.

```python
from dtmodel.check import check_stages
mismatches = check_stages(rec_dir, P, FRAME_LEN, TRAIN_LEN, PILOT_GAP, stages=None)
```

The result is a list of dicts `{stage, cycle, word, field, expected,
actual}`, at most five per field. A field name with an index (`cdc_x[17]`)
names the first differing element, and the values are then that element's.
A missing, empty or unparsable record, or a stage without a model, gives one
entry with the field `error`, never an empty list. From the shell, with
`dv/model` on `PYTHONPATH`:

```
python3 -m dtmodel.check REC_DIR --P 16 [--FRAME_LEN 8192 --TRAIN_LEN 64 --PILOT_GAP 32] [--stages fe,cdc]
```

prints one line per stage and exits with 1 on any mismatch or error.

The stages and the records that each one reads are listed in the following
table.

| stage | inputs | compared |
|---|---|---|
| fe | adc, cfg | fe |
| cdc | fe, cdg, events `cdg_swap_req` | cdc, cdc_edge, events `cdc_swap_ack` |
| cdg | events `ctl_cd_load` | cdg, events `cdg_swap_req` |
| cde | cdc_edge, cfg, events `ctl_cde_start` | events `cde_done` |
| tr | cdc, cdc_edge, cfg (with `ctl_tr_rail`, or its reset value when the build records none), events `eqa_shift_req` | tr, synth, events `tr_shift_ack` |
| mimo | tr, taps | mimo |
| eqa | tr, mimo, cfg, events `tr_shift_ack` and `fsync_move`, and in DD mode cpr_eq, foe, fsync | taps, events `eqa_shift_req` |
| fsync | mimo, cpr, tr, taps, cfg, events `foe_coarse_done`, `tr_shift_ack`, `fsync_move` and `fsync_lagged` (for `eqa_delay` and the stamp's frequency) | fsync, events `fsync_quad_valid`, `fsync_move`, `fsync_lagged`, `fsync_miss_count`, `fsync_ts_valid` |
| foe | fsync, cfg, events `fsync_lagged` | foe, events `foe_coarse_done` |
| cpr | foe, cfg, events `fsync_quad_valid` | cpr, cpr_eq, events `cpr_pilot_valid` and `cpr_err_power` |
| dmap | cpr, cfg, events `fsync_ts_valid` | axis |
| ctl | cfg | `ctl_symtime` adds `P` at every clock from its first step |

The replay follows the datapath resets. The hard reset reaches the units
through one reset synchronizer released on the same edge as the register
file's, so they take their first word at cycle 2.
A datapath soft reset (`ctl_dp_reset` in `cfg.rec`) ends a stretch, and the
next one starts two clocks after its release, with fresh models. Words that
would leave a unit after the last recorded cycle are not expected.

The records are read as the testbench writes them: one file per stream,
`<cycle> <field> ...` with every field in hex at its full width, and
`events.rec` and `cfg.rec` as `<cycle> <name> <value> ...`. A field with the
wrong digit count is an error.

## 3 Unit call forms

Words are NumPy arrays of complex numbers with integer parts, one row per
word. `pack.unpack_cpx` and `pack.pack_cpx` convert between these and
`{Q, I}` hex bus values, and `pack.unpack_real` and `pack.pack_real` handle
real vectors.

The call forms that the unit testbenches use are listed in the following
table.

| call | returns |
|---|---|
| `Cdc(P).step(fe_x, fe_y, cycles=None, banks=None)` | `cdc_x, cdc_y, raw_edge, cmp_edge`, edges as (n, 4*DT_NEDGE) |
| `BankTimeline(4*P, writes, swap_request_cycles)` | the `banks` argument, with `swaps` and `swap_acks()` |
| `Cdg(P).run([(cycle, cd_value)])` | `writes` as (cycle, addr, data) and swap request clocks |
| `Mimo(P).step(tr_x, tr_y, taps)` | `mimo_x, mimo_y`, taps (4, 15) or one set per word |
| `Eqa(P).run(tr_x, tr_y, mimo_x, mimo_y, mimo_cycles, config, init_cycles)` | tap bus changes (cycle, taps) and error power changes |
| `MimoEqa(P, EqaConfig(...)).step(tr_x, tr_y)` | closed loop on a gap-free stream: `mimo_x, mimo_y` and the taps each word met |
| `eqa.centroid(taps)` | `eqa_centroid` of one tap set |

`config` is any callable `config(name, cycle)` that returns the value of a
`ctl_*` net at a clock.

## 4 Floating-point model and theory

`float_model` repeats the datapath units with floating-point arithmetic and
ideal tables and runs them from the same ADC words, with the same control
values (bank dispersion, timing phase, taps, NCO word). It reports the SNR
of each fixed-point stage output against its float twin and the SNR penalty
that this adds at a given Es/N0. It also compares the symbol error rate of
the fixed and the float phase estimator.

```
python3 -m dtmodel.float_model --P 16 --esn0 15
python3 -m dtmodel.float_model --P 16 --rec REC_DIR
```

The first form drives both chains from a synthetic signal. The second drives
each float twin with the recorded inputs of its stage in a testbench run and
compares it with the recorded output. The dt_fe twin fits the loop state (DC,
gain and the Gram-Schmidt term) per block of 64 words by least squares, so
it needs loop steps of 2^-6 or smaller. The dt_foe twin turns by the exact
unit phasor at the angle of each recorded phasor, and the dt_cpr twin is a
floating-point Viterbi-Viterbi estimator whose output is turned to the
nearest quarter turn of the recorded one, so that only the continuous phase
and the rounding are compared. A stage whose twin cannot run on that record
(dt_fe with fast loops, dt_cdc without a loaded bank, a record without
dt_foe or dt_cpr) is reported as skipped, with the reason.

`chain_losses` and `equalizer_bound` measure a recorded run against the
symbols that the emulator sent. The first gives the data-aided SNR and the
slicer BER of the payload at dt_foe's output with a genie phase (the angle of
a 129-symbol moving mean of the received symbol times the conjugate of the
sent one) and at dt_cpr's output. The second fits the least-squares 2x2
equalizer of dt_mimo's shape to the recorded dt_tr output and compares its
SNR with that of the recorded taps. `test_top_carrier.py::test_qpsk_penalty_split`
uses both to split the implementation penalty by stage.

`theory.ber_qpsk` and `theory.ber_16qam` give the per-bit BER with Gray
mapping. The SNR is Es/N0 per polarization, the mean symbol energy of one
polarization over the complex noise power of that polarization.
`theory.esn0_for_ber` inverts them, and `theory.implementation_penalty`
gives the penalty of a BER measured at a known Es/N0.

Behind PMD and PDL the reference is a linear receiver that knows the
channel. `theory.folded_gram` forms the matched-filter Gram matrix of a
channel of 2x2 Jones matrices (from `emu.channel.static_polarization`),
folded to one symbol-rate period with the raised-cosine weights.
`theory.linear_receiver_snr_db` gives each polarization's SNR behind the
unconstrained zero-forcing or unbiased MMSE equalizer, and
`theory.reference_ber`, `reference_esn0` and `reference_penalty` use the
closed-form curve at those SNRs. The Verification Plan, section 7.3, gives
the formulas.

`ideal_front_end`, `least_squares_equalizer` and `carrier_float_loss` form a
float receiver on an emulator field. CD and the frequency offset are
removed exactly, a data-aided 2x2 filter of dt_mimo's shape is fitted, and
the 33-symbol Viterbi-Viterbi window is compared with a genie phase, the
quadrant being set per pilot interval from the sent symbols. For DP-16QAM
(`--field-split qam16`) `qam16_carrier_loss` compares blind phase search
variants and slicer thresholds, and `dd_float` adapts a float DD-LMS of
dt_eqa's structure from the least-squares start.

```
cd dv && PYTHONPATH=.:model python3 -m dtmodel.float_model --field-split pdl
```

## 5 Tests

`dv/tests/test_model_*.py` test the model against facts that do not depend
on the RTL: the PRBS sequences against a bit-serial form, the training
property of the Design Specification, section 2.2, the FFT against NumPy,
the tables against their formulas, the BER curves against textbook values
and a Monte Carlo run, and each unit against its float twin. The linear
receivers are tested against closed forms and a Monte Carlo run, the Jones
matrices against the emulator's own filtering, the float filter against the
MMSE reference on a PDL field, and the blind phase search against a
symbol-by-symbol sum written from its formulas. The delay and DGD engine is tested on tap sets with known answers (a
spike one sample late gives 512, spikes a sample either side one symbol of
DGD less the arcsine's 2.4%) and its delay line on moves and a reset. The
checker is
tested on records that the models write, with single-bit errors, late words
and missing or empty files.

## 6 Known issues

The following issues are known. A failing test is marked as an expected
failure so that it does not fail CI, and is listed here.

| issue | test |
|---|---|
| A hard reset after cycle 0 is not visible in the records and is not modelled, so a record that contains one mismatches from that point. | none |
| The move count of the search check holds only its own moves, not those of the check at dt_cpr's output. The two can differ only when `ctl_quad_en` falls while `found` stays 1 after a move at dt_cpr's output, and no test makes that sequence. | none |

## 7 Open questions

Where a section of the Design Specification left a choice, the model takes
the interpretation given in the following table.

| section | question | interpretation in the model |
|---|---|---|
| 4.5.6 | The reference of a lock window opened by a weak block | the `u` of that update, which a weak block leaves unchanged |
| 4.7.8 | A `ctl_eq_init` that is high for several clocks | every high clock acts as one pulse |
| 4.8.5 | Clock at which `ctl_fsync_en` is sampled | the clock at which the state acts on the candidate word, and any low clock since the previous one |
| 4.8.7 | `foe_nco_freq` for the timestamp | the value of the last `foe_coarse_done`, or 0 after `ctl_foe_en` was low |
| 4.8.5 | Clock from which `ctl_fsync_en` low clears `fsync_lagged` | the clock after the first low clock, also when no word arrives in it |
| 4.8.5 | Clock at which `ctl_quad_en` is sampled for a row move of the search check | the clock in which the check acts on its word, one clock before `fsync_move` |
| 4.9.5 | A fine-loop step whose pilot comes less than three clocks before the loop is cleared | the clear wins and the step never reaches `foe_nco_freq` |
| 4.9.7 | When `ctl_foe_en` low forces `F` to 0 | from the clock after `ctl_foe_en` is seen low |
| 4.10.7 | Negation of -512 in the quarter turn of the output | saturates to 511 |
| 4.10.9 | Which `fsync_quad_valid` is the first after `ctl_cpr_en` rises | the first at or after the input clock of the first enabled word, and a low `ctl_cpr_en` resets the state on every clock, valid or not |
| 4.10.8 | "The previous word with pilots" whose first `kappa_free` must match before `R` is loaded | the previous word in which pilots were decided, in the same stretch of `ctl_cpr_en` |
| 4.10.4 | Window history when `ctl_cpr_en` is low | kept, because only reset clears it and a low `ctl_cpr_en` returns only the state that section 4.10.9 lists |
| 4.10.8 | Disagreeing words while `R` is not valid | counted only while `R` is valid, because only a valid `R` gives a `kappa` |
