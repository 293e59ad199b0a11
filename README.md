# Dittany-DSP

Dittany-DSP is the receive datapath of a dual-polarization coherent receiver
for 25.6 GBd DP-QPSK and DP-16QAM, written in Verilog-2005. It takes four
8-bit ADC lanes at two samples per symbol, 128 samples per lane per 400 MHz
clock, and delivers 5-bit LLRs on AXI4-Stream with a PTP-grade timestamp of
every superframe's training arrival.

## Block diagram

```
 adc_data ─► dt_fe ─► dt_cdc ─► dt_tr ─► dt_mimo ─► dt_fsync ─► dt_foe ─► dt_cpr ─► dt_dmap ─► m_axis
              │        │  ▲      │  ▲     ▲   │        │  │                 │
              │        │  │      │  │     │   ▼        │  └─ timestamp ─────┘
              │        │ dt_cdg  │  └── dt_eqa ◄───────┴── swap, phasors, decisions
              │        ▼  ▲      ▼
              │      dt_cde   synth_freq
              ▼
            dt_ctl ◄──► APB, irq  (sequencer, registers, monitors, snapshot)
```

## Features

The parallelism parameter `P` (symbols per polarization per clock) is 64 in
the product, and every unit also builds at 4, 8, 16 and 32. The design is
described in the Design Specification, the ports and registers in the
Interface Specification, the review findings in the Design Review and the
test plan in the Verification Plan, all in `doc/`.

| unit | built |
|---|---|
| dt_fe | per-lane skew over ±4 samples at 1/64 sample (8-tap interpolator from a generated table), DC removal, gain control, Gram-Schmidt orthogonalization, loss-of-signal detector |
| dt_cdc | overlap-save CD compensation with a fully parallel 4P-point FFT and IFFT per polarization, double-buffered flop banks swapped on block boundaries, band-edge bin export |
| dt_cdg | two pipelined CORDIC lanes filling a bank from a dispersion value |
| dt_cde | clock-tone CD metric, coarse scan of ±10,000·P/64 ps/nm in 101 steps and a refine at a tenth of the step, both signs for a conjugated input |
| dt_tr | Godard clock-tone phase, cubic Farrow interpolator over ±2 samples, PI loop steering the synthesizer word with a delay model over the synthesizer latency and the receive path, programmable integrator rail, lock detect, an acquisition and a tracking gear, and the seam sample of a recentering move for dt_mimo |
| dt_mimo | 2x2 butterfly of four 15-tap T/2-spaced filters, whose history is re-indexed at a recentering move so that the moved taps see a continuous stream |
| dt_eqa | CMA, radius-directed LMS (16QAM) and decision-directed LMS (both modulations) with block-averaged gradients and a 23-clock loop at P ≥ 16, swap and conjugation undone on the decision error, singularity detection and reinitialization, centroid recentering handshake with dt_tr in every adapting mode |
| dt_fsync | differential training search with the training mean removed over X/Y swap and conjugation, frame tags, initial quadrant, training timestamps from the superframe-average timing phase |
| dt_foe | coarse offset from the training, pilot-aided fine loop, 24-bit NCO rotator |
| dt_cpr | Viterbi-Viterbi (QPSK) and 32-phase blind phase search (16QAM) over 33 symbols, decision error for dt_eqa taken before the unwrap, parallel prefix unwrap, joint X/Y slip correction at pilots confirmed by the next pilot |
| dt_dmap | superframe alignment with constant marker latency, max-log QPSK and 16QAM LLRs scaled by the noise variance from every pilot (16QAM start values from the decision level), AXI4-Stream with markers, abort beats and drop counting |
| dt_ctl | APB4 register file, acquisition sequencer (CD scan, timing, CMA, RDE entered only at the expected output power, frame search, coarse offset, pilot PLL, carrier, DD, frame lock) with per-state timeouts, loss-of-lock causes and re-acquisition, soft-reset handshake, SNR, pilot error, CD, DGD and frequency-offset monitors, 4 KiB snapshot with a loss-of-lock trigger |

The register header for software is `sw/dt_regs.h`.

## Build and test

The test command is `make ci`, which runs `make lint`, `make test` and
`make elab`. CI runs `.ci/run`, which installs the Python packages and runs
`make ci` with `make mutants-ci` beside it. It needs Verilator 5.052, slang, Yosys with `read_slang` and
SymbiYosys from the machine image, and Python 3.11 with the packages in
`dv/requirements.txt`, which `.ci/run` installs.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the P = 64, 16, 8 and 4 builds |
| `make test` | pytest: model, unit and top-level tests at P = 16 (and P = 4 and 8 in the unit tests) |
| `make elab` | Yosys elaboration with latch, loop and driver checks at P = 16 and 4 |
| `make elab-product` | Yosys per-module checks at P = 64 (about ten minutes) |
| `make formal` | SymbiYosys proofs at P = 4 |
| `make coverage` | line and branch coverage of the top-level tests |
| `make mutants` | the planted-fault run of `dv/mutants/table.tsv` |
| `make mutants-ci` | the rows of the table that the last full run killed, each built at the size its test needs |
| `make penalty` | the stage split of the DP-QPSK and DP-16QAM penalties (floating-point receiver, then the `P = 16` runs) |
| `make synth` | Yosys synthesis and slow-corner timing per module (sizes in the Verification Plan, section 9) |
| `make acq` | acquisition time on the eight named seeds at P = 64 |
| `make sweep` | the release tests at P = 64 |

## Measured results

The figures below come from single runs of the named tests at `P = 16`
(the product frame of 8,192 symbols, DP-QPSK, Es/N0 10 dB per polarization,
decision-directed LMS adapting in lock, unless stated), taken from the
`make ci` run of this design. In every run listed as passing, each stage
matched the bit-accurate model word for word. Figures marked (a) come from
runs on the branch of one unit before the final merge, and figures marked
(p) from the previous design, where the test now passes without a new
figure being read. The targets are the requirements' figures at `P = 64`,
which `make sweep` and `make acq` are meant to measure. `make acq` ran
six of its eight seeds on this design, and `make sweep` has not run.

| quantity | target | measured | test |
|---|---|---|---|
| DP-QPSK penalty at BER 1e-3, CD 1,500 ps/nm, +0.8 GHz | 0.5 dB | 0.26 dB (BER 1.07e-3) (a) | `test_top_e2e.py::test_qpsk_cd_fixed_p16` |
| DP-QPSK penalty, CD found by the scan | 0.5 dB | 0.48 dB (BER 1.39e-3) (p) | `test_top_e2e.py::test_qpsk_cd_scan_p16` |
| DP-QPSK penalty, X/Y swap, IQ swap, +2.5 GHz, -2.5 GHz | 0.5 dB | 0.20, 0.32, 0.19, 0.28 dB (p) | `test_top_impairments.py::test_qpsk_swaps_and_offsets` |
| DP-QPSK, X/Y and IQ swap with DD | 0.5 dB | 0.35 and 0.19 dB | `test_top_carrier.py::test_swapped_inputs_dd` |
| DP-QPSK penalty split by stage, CD only (seed 1304) | 0.5 dB | 0.46 dB (a) | `make penalty` (`test_qpsk_penalty_split`) |
| DP-QPSK, 15 ps DGD, 2 dB PDL, static SOP, against the linear MMSE reference | 0.5 dB | 0.34 dB (BER 1.49e-3 at Es/N0 9.90 dB) | `test_top_channel.py::test_qpsk_dgd_pdl_sop_rotation` |
| DP-QPSK, 15 ps DGD, 2 dB PDL, 500 krad/s SOP, DD on | 0.5 dB, lock held | lock held, 0.29 dB (BER 1.4e-3) | `test_top_carrier.py::test_qpsk_dgd_pdl_sop_dd` |
| DP-16QAM penalty at BER 2e-2, CD by the scan, +1.5 GHz, 200 kHz | 0.8 dB | (failing) 0.91 dB (BER 3.07e-2) | `test_top_carrier.py::test_qam16_cd_scan_end_to_end` |
| DP-16QAM, X/Y and IQ swap with DD | 0.8 dB | 0.68 and 0.67 dB | `test_top_carrier.py::test_swapped_inputs_dd` |
| DP-16QAM penalty split by stage (seed 2101) | 0.8 dB | 0.90 dB: equalizer taps in DD 0.46, dt_cpr search 0.25, ahead of dt_mimo 0.14, arithmetic 0.02, LLR signs 0.00 (a) | `make penalty` (`test_qam16_penalty_split`) |
| RMS interpolation phase error, fixed phase | 20.48/1024 symbol | 16.5 and 18.4/1024 symbol | `test_top_channel.py::test_sampling_phase_removed` |
| RMS interpolation phase error, loop on, +80 ppm | 20.48/1024 symbol | 3.79/1024 symbol | `test_top_timing.py::test_rms_phase_error_loop_80ppm` |
| RMS interpolation phase error on the requirements' channel (2,000 ps/nm, 15 ps DGD, 500 krad/s SOP, +1.5 GHz, 200 kHz, +80 ppm, loop on) | 20.48/1024 symbol | (failing) 29.73/1024 symbol, lock held | `test_top_timing.py::test_rms_phase_error_requirement_channel` |
| Timing pull-in at +100 and -100 ppm | ±100 ppm, word within 1 ppm | locked both ways; word 0.80 ppm from the offset at +100 ppm and (failing) 1.19 ppm at -100 ppm | `test_top_timing.py::test_pull_in_at_range_edge` |
| Training timestamp error, CD only | ±2/64 symbol | -1 to +1/64 symbol (p) | `test_top_e2e.py`, `test_top_impairments.py` |
| Training timestamp error, +2.5 GHz | ±2/64 symbol | worst 1.31/64 (a) | `test_top_timing.py::test_timestamp_frequency_offset` |
| Training timestamp error, 15 ps DGD, +80 ppm, loop on, two re-acquisitions | ±2/64 symbol | (failing) worst 2.39/64, standard deviation 0.98/64 | `test_top_timing.py::test_timestamp_two_reacquisitions` |
| Training timestamp error, 15 ps DGD, +80 ppm, loop on, across CD | ±2/64 symbol | (failing) +3.53/64 at -2,400 ps/nm and 2.09/64 at +2,450 ps/nm, timing lock held (a) | `test_top_timing.py::test_timestamp_across_cd` |
| Training timestamp error, ten re-acquisitions | ±2/64 symbol | (failing) worst 4.80/64, standard deviation 1.92/64 (p) | `test_top_timing.py::test_timestamp_ten_reacquisitions` (sweep) |
| ADC word to marker latency, three start lanes, re-acquisitions and recentering | one constant | 73 clocks | `test_top_review.py::test_marker_latency_across_start_lanes`, `test_top_timing.py` |
| Tap recentering in lock, each way | no bit error, one constant latency | no bit error over 3,370,072 bits, latency 73 clocks; (failing) timestamps up to 8.25/64 next to the moves | `test_top_timing.py::test_recentering_each_way_in_lock` |
| False slip corrections, DP-QPSK | none | 0 over 6,622 pilot decisions (p) | `test_top_review.py::test_no_false_slip_corrections` |
| Acquisition from signal to first LLR, CD unknown, two seeds | 24,000 clocks at P = 64 | 10,273 and 10,270 clocks at P = 16 (p) | `test_top_acq.py::test_acquisition_sequence_p16` |
| Acquisition from signal to first LLR at `P = 64`, CD unknown, six of the eight named seeds | 24,000 clocks | 8,129, 7,978, 7,987, 7,994 and 8,184 clocks (cd_m9600, cd_m3400, cd_m0600, cd_p1800, cd_p4400), and (failing) 23,416 clocks after one retry on cd_m6800 | `make acq` |
| Equalizer loop from filter to updated taps, CMA, RDE and DD | 24 clocks | 23 clocks at P = 16 and 64, 24 at P = 8 | `test_eq_unit.py::test_loop_latency` |
| Mutant rows | 30 killed or proved, at most 2 waived | 23 killed by tests, 2 proved by eqy, 2 waived, 3 survive | `make mutants`, `make mutants-ci` |
| CI run time (`.ci/run`, 8 cores) | 30 minutes | 33 minutes (276 passed, 13 expected failures, 1 unexpected pass of a test whose mark was then removed, 23 mutant rows killed) | `.ci/run` |

`make formal` proves at `P = 4` that no block is filtered with a mixed
coefficient bank (PDR, unbounded), that the parallel unwrap equals a
sequential unwrap (k-induction, depth 8), that the sequencer reaches LOCKED
or reports failure within the sum of its timeouts (k-induction, depth 8),
and that the superframe marker keeps its latency for every start lane
(k-induction, depth 40). It was not run whole on this design. The unwrap
proof was rerun after the last change to dt_cpr.

`make synth` times each module at the slow ASAP7 corner and 400 MHz before
placement, with a short ABC script whose slacks are expected to be
pessimistic. Whole units run at `P = 4`, where every per-lane path is the
same as at the product size, and the modules that hold trees or prefixes
across the lanes run alone at `P = 64`. The runs below were made on this
design or, for the rows marked (p), on the previous one with the same flow.
The Verification Plan, section 9, gives every run and what did not run.

| module | P | cells | worst setup slack |
|---|---|---|---|
| dt_cdc (p) | 4 | 294,904 | 391 ps |
| dt_cde (p) | 4 | 156,278 | 793 ps |
| dt_cde_tree | 64 | 9,294 | 628 ps |
| dt_cdg | 64 | 14,711 | 1,124 ps |
| dt_cpr_pilot | 64 | 449 | 1,369 ps |
| dt_cpr_slip | 64 | 5,761 | 52 ps |
| dt_cpr_unwrap | 64 | 3,160 | 877 ps |
| dt_cpr_bps (first stage alone, outside `make synth`) | 4 | | (failing) -358 ps |
| dt_ctl (p) | 4 | 97,776 | 11 ps |
| dt_ctl_dgd | 64 | 86,863 | 240 ps |
| dt_ctl_mon | 64 | 3,444 | 90 ps |
| dt_dmap (p) | 4 | 49,906 | 958 ps |
| dt_dmap_noise | 64 | 19,869 | 550 ps |
| dt_eqa, RAMs as register-file macros, without dt_eqa_grad | 4 | 515,805 | 361 ps |
| dt_eqa_upd | 64 | 115,014 | 562 ps |
| dt_eqa_cent | 64 | 112,359 | 507 ps |
| dt_eqa_sing | 64 | 210,701 | 370 ps |
| dt_fe (p) | 4 | 272,150 | 489 ps |
| dt_fe_loop | 64 | 265,034 | 480 ps |
| dt_fe_los | 64 | 176,493 | 1,011 ps |
| dt_foe (p) | 4 | 44,711 | 631 ps |
| dt_foe_coarse | 64 | 212,384 | 758 ps |
| dt_fsync (p) | 4 | 70,169 | 455 ps |
| dt_mimo (p) | 4 | 763,450 | 561 ps |
| dt_tr (p) | 4 | 191,365 | 438 ps |
| dt_tr_loop | 64 | 15,155 | 348 ps |

## Known issues

Failing tests, kept in the suite as expected failures:

- `test_top_carrier.py::test_qam16_cd_scan_end_to_end`: DP-16QAM at 0.91 dB against 0.8 dB (BER 3.07e-2 against 2.00e-2, seed 2101). The split gives 0.46 dB to the equalizer taps in DD, which sit at a noise floor that a floating-point DD-LMS of the same structure does not show (0.05 dB) and whose cause is not found, 0.25 dB to the 33-symbol blind phase search, and 0.14 dB ahead of dt_mimo. The run over the nine superframes of the requirement lost carrier lock before the lock score's 16QAM step was lowered, and has not been run since.
- `test_top_carrier.py::test_cycle_slips_corrected_at_pilot[qam16]`: every injected slip is corrected at its pilot, but 3 isolated symbol errors of Y lie outside the jump windows at Es/N0 22 dB, from the same DD tap floor.
- `test_top_timing.py::test_rms_phase_error_requirement_channel`: 29.73/1024 symbol RMS against 20.48/1024 on the requirements' channel with the loop on. Within each 256-clock window the jitter is 3 to 13/1024, but the tracking gear starts from an integrator average a few ppm off and swings the phase by about 55/1024 over 3,000 clocks.
- `test_top_timing.py::test_pull_in_at_range_edge[minus100]`: the word settles 1.19 ppm from the -100 ppm offset against 1 ppm. This test passed with the earlier tracking gear (0.71 ppm), so it is a regression of the reworked gears, kept because they hold timing lock on the requirements' channel, where the earlier gear lost it.
- `test_top_timing.py::test_timestamp_two_reacquisitions`: worst -2.39/64 symbol against ±2/64. This also passed with the earlier gear (1.73/64) and is a regression of the same change.
- `test_top_timing.py::test_timestamp_across_cd`: with 15 ps DGD, +80 ppm and the loop on, timestamps of +3.53/64 at -2,400 ps/nm and -2.09/64 at +2,450 ps/nm. Timing lock is now held. The loop's share of the error and the timestamp formula's have not been separated.
- `test_top_timing.py::test_timestamp_ten_reacquisitions` (sweep): worst 4.80/64 on the previous design. Its emulator record takes 14 minutes and 5 GB to write, so it runs outside CI, and it was not run on this design.
- `test_top_timing.py::test_recentering_each_way_in_lock`: the moves themselves cost no bit error and change the stamp by at most 1.1/64, but the timestamps next to them reach -5.33 and +8.25/64, because the tap centroid follows a change of the channel's delay about 5,000 clocks behind the timing loop and the moves fall inside that lag.
- `test_top_channel.py::test_cd_found_by_scan`: the scan is 13 to 16% low at `P = 16` (-1,140 for -1,365 ps/nm), and the model agrees. The window smooths the roll-off band, which biases the estimate toward zero by about 100 ps/nm at `P = 16`, and candidates of different rounds are compared on different blocks, which scatters it by ±200 ps/nm at `P = 64` in model runs.
- `test_top_acq.py::test_protection_switch_to_new_cd`: after the switch the scan gives -1,650 for -1,900 ps/nm (250 against the 200 ps/nm the dt_cde section allows). The receiver relocks with no bit error and a marker latency of 73 clocks.
- `test_top_acq.py::test_acquisition_sequence_p16[cd_p4400]`: BER 1.27e-4 against 1e-4 in the first two superframes after lock.
- `test_top_los.py::test_singularity_in_lock_loses_lock`: DD adaptation never collapses the two rows with 12 or 20 dB PDL (row correlation 0.36 and 0.65 against the 3/4 threshold), so the SING loss-of-lock cause has no working top-level test. A singularity firing in DD is tested in the unit harness only.

Missed targets and checks not met:

- `make acq` ran six of its eight seeds at `P = 64`. On cd_m6800 the first attempt timed out in the carrier state (8,194 clocks) and the retry locked, so the first LLR came at 23,416 clocks, inside 24,000 but with a retry, and that test failed. Its failing check was not read, and seeds seven and eight did not run. The ten re-acquisitions and the corner cases at `P = 64` (`make sweep`) and the DP-16QAM penalty over 131,072 symbols have not been measured.
- Three mutant rows survive (M07, M13 and M24), so `make mutants` fails. M07 needs an ADC gap just before the last word of a scan phase, which no test makes, and the miter proofs of M13 and M24 did not finish. M03 and M10 are waived on reasoning, without a proof. `test_qpsk_coarse_offset_p4`, which kills M33, runs at +7 GHz, outside the specified coarse range, because offsets inside it never reach the faulty branch.
- The first stage of dt_cpr's blind phase search misses 400 MHz by 358 ps at `P = 4` in a run of that stage alone. Registering the products fixes it but adds a clock to the equalizer loop, which has none to spare at `P = 8` and below, and it is not built. dt_cpr_bps has no `make synth` figure after its last change, because its run passed the 45-minute limit on a loaded machine.
- dt_eqa_grad is untimed at both sizes, and dt_eqa whole at `P = 4` has no timing figure (its timing run was killed for memory). The 128-term error-energy sum of dt_eqa and the NCO lane offsets of dt_foe have no `P = 64` figure. No unit is synthesized whole at `P = 64`, and dt_cdc and the frame-search heap are untimed at `P = 64`. RAM paths are timed only for the dt_eqa delay lines at `P = 4`, against a typical-corner register-file model. A full `make synth` over the whole list has never run in one go.
- Coverage has not been measured. The coverage build of the top-level testbench did not finish compiling in earlier attempts.
- `.ci/run` takes 33 minutes against an aim of 30 minutes, with the 23 killed mutant rows beside `make ci`.
- The equalizer loop is 24 clocks at `P = 8` and 26 at `P = 4`, against 24, because dt_cpr's window waits for more words at small sizes.

Other weaknesses:

- The review of the reworked timing gears (Design Review, section 7) found seven faults that are not fixed: the integrator average is kept across a fall-back and across leaving DD, so a re-entry after a change of clock offset loads a stale integrator (high); the entry transient of the tracking gear (medium, narrowed by the full-average start); weak blocks still update the smoothed phase (medium); the target phase has no bound; enabling the loop in the tracking gear starts from an empty integrator; no minimum rail is stated; and `tr_lock` can stay 1 through a gap.
- The marker latency of `test_timestamp_frequency_offset[p2p5]` is 72 clocks where other locks give 73. The arrival there sits 0.1 sample after an ADC word boundary, and the carrier's delay through the CD bank moves the compensated training start into the previous word, so the count in clocks drops by one while no stage's latency changes.
- The recentering edit of dt_mimo is exact only for a move of one whole sample. A clamped word, or two requests before one word, is not corrected, and dt_eqa never makes the second. The gradient history of dt_eqa is not edited at a move, so at `P = 4` the acknowledged word and the next adapt with 13 and 5 samples one position off. The edit is never exercised at `P = 4`, because no `P = 4` run makes a recentering.
- The RDE entry check of the sequencer (Design Review, row 34) has no model and no top-level record, so it is checked by the outcome of `test_rde_entry_power_p4` only. A 16QAM attempt whose CMA has not settled by its timeout now fails and starts again, and the effect on acquisition time was not measured.
- The 16QAM start values of dt_dmap are set for the 16QAM operating point, so at Es/N0 22 dB their level threshold lies below the signal and the first two superframes after a lock carry a few level-bit errors (9 in the slip test). Their three-clock pipeline is exercised only by the model's unit tests.
- The summed clock tone fades as cos(π·DGD/T) and vanishes at 19.5 ps of DGD, and PDL biases it. A tone formed from the determinant of the 2x2 tone matrix does not fade, but it gives the phase modulo half a symbol. The dt_tr section states it, and it is not built.
- The 16QAM search grid of dt_cpr is fixed to the decision level and does not follow the signal level.
- dt_cpr costs 0.10 to 0.14 dB of the DP-QPSK penalty, almost all of it the 33-symbol Viterbi-Viterbi window itself (0.10 to 0.13 dB in the floating-point receiver). An amplitude-weighted estimate would recover at most about 0.045 dB in synthetic runs, and is not built.
- At the integrator rail the timing loop holds lock with a constant phase offset (34/1024 symbol at +100 ppm with an 80 ppm rail) instead of reporting loss.
- The MISS loss-of-lock test never sees an open superframe when the gate falls, so its abort-beat branch is covered by the SLIP test only.
- The fine frequency loop has one gain set (no gear shift), and reads only the lowest pilot of a word at `P = 64`.
- A slip correction at the last pilot of a superframe is applied without confirmation.
- The SNR monitor uses a log approximation within 0.26 dB. The DGD monitor reads 172/1024 symbol for a 10 ps (262/1024) channel and is checked only against the model.
- A snapshot armed for a loss of lock waits until a hard reset if none comes.
- The frame search scores the candidate 14 symbols after the true start at up to 0.8 of the true peak, above the threshold, and the frame state's choice of the strongest candidate is what keeps it out.
- At `P = 4` and 8 the CD metric is too flat for the scan to work. Those builds serve bit-exact and protocol checks, and the dt_cde mutant rows are checked against the model only.
- The model does not follow a hard reset after cycle 0 of a record.
