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
| dt_tr | Godard clock-tone phase, cubic Farrow interpolator over ±2 samples, PI loop steering the synthesizer word with a delay model over the synthesizer latency and the receive path, programmable integrator rail, lock detect |
| dt_mimo | 2x2 butterfly of four 15-tap T/2-spaced filters |
| dt_eqa | CMA, radius-directed LMS (16QAM) and decision-directed LMS (both modulations) with block-averaged gradients and a 23-clock loop at P ≥ 16, swap and conjugation undone on the decision error, singularity detection and reinitialization, centroid recentering handshake with dt_tr in every adapting mode |
| dt_fsync | differential training search with the training mean removed over X/Y swap and conjugation, frame tags, initial quadrant, training timestamps from the superframe-average timing phase |
| dt_foe | coarse offset from the training, pilot-aided fine loop, 24-bit NCO rotator |
| dt_cpr | Viterbi-Viterbi (QPSK) and 32-phase blind phase search (16QAM) over 33 symbols, decision error for dt_eqa taken before the unwrap, parallel prefix unwrap, joint X/Y slip correction at pilots confirmed by the next pilot |
| dt_dmap | superframe alignment with constant marker latency, max-log QPSK and 16QAM LLRs scaled by the noise variance from every pilot, AXI4-Stream with markers, abort beats and drop counting |
| dt_ctl | APB4 register file, acquisition sequencer (CD scan, timing, CMA, RDE, frame search, coarse offset, pilot PLL, carrier, DD, frame lock) with per-state timeouts, loss-of-lock causes and re-acquisition, soft-reset handshake, SNR, pilot error, CD, DGD and frequency-offset monitors, 4 KiB snapshot with a loss-of-lock trigger |

The register header for software is `sw/dt_regs.h`.

## Build and test

The test command is `make ci`, which runs `make lint`, `make test` and
`make elab`. CI runs `.ci/run`, which installs the Python packages, runs
`make ci` and then `make mutants-ci`. It needs Verilator 5.052, slang, Yosys with `read_slang` and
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
| `make mutants-ci` | the rows of the table whose tests are unit testbenches |
| `make synth` | Yosys synthesis and slow-corner timing per module (sizes in the Verification Plan, section 9) |
| `make acq` | acquisition time on the eight named seeds at P = 64 |
| `make sweep` | the release tests at P = 64 |

## Measured results

The figures below come from single runs of the named tests at `P = 16` on
this design (the product frame of 8,192 symbols, DP-QPSK, Es/N0 10 dB per
polarization, decision-directed LMS adapting in lock, unless stated). In
every run listed as passing, each stage matched the bit-accurate model word
for word. The targets are the requirements' figures at `P = 64`, which
`make sweep` and `make acq` are meant to measure. Neither has been run.

| quantity | target | measured | test |
|---|---|---|---|
| DP-QPSK penalty at BER 1e-3, CD 1,500 ps/nm, +0.8 GHz | 0.5 dB | 0.28 dB (BER 1.10e-3) | `test_top_e2e.py::test_qpsk_cd_fixed_p16` |
| DP-QPSK penalty, CD found by the scan | 0.5 dB | 0.48 dB (BER 1.39e-3) | `test_top_e2e.py::test_qpsk_cd_scan_p16` |
| DP-QPSK penalty, X/Y swap, IQ swap, +2.5 GHz, -2.5 GHz | 0.5 dB | 0.20, 0.32, 0.19, 0.28 dB | `test_top_impairments.py::test_qpsk_swaps_and_offsets` |
| DP-QPSK penalty, CD by register at -2,400, -900, +700 and +2,300 ps/nm | 0.5 dB | 0.49, 0.31, 0.00 and (failing) 0.62 dB | `test_top_channel.py::test_cd_set_by_register` |
| DP-QPSK penalty, X/Y and IQ swap with DD | 0.5 dB | 0.27 and 0.19 dB | `test_top_carrier.py::test_swapped_inputs_dd` (figures from a run before the final merge) |
| DP-16QAM penalty at BER 2e-2 | 0.8 dB | not measured (no frame lock) | `test_top_carrier.py::test_qam16_cd_scan_end_to_end` |
| RMS interpolation phase error, fixed phase | 20.48/1024 symbol | 16.5 and 18.4/1024 symbol | `test_top_channel.py::test_sampling_phase_removed` |
| RMS interpolation phase error, loop on, +80 ppm | 20.48/1024 symbol | 17.0/1024 symbol | `test_top_timing.py::test_rms_phase_error_loop_80ppm` (figure from a run before the final merge) |
| Timing pull-in at +100 and -100 ppm | ±100 ppm | locked, word within 0.7 ppm of the offset, RMS phase error 13.9 and 15.1/1024 symbol | `test_top_timing.py::test_pull_in_at_range_edge` (figures from a run before the final merge) |
| Training timestamp error, CD only | ±2/64 symbol | -1 to +1/64 symbol | `test_top_e2e.py`, `test_top_impairments.py` |
| Training timestamp error, 15 ps DGD, +80 ppm, loop on | ±2/64 symbol | up to 6.72/64 symbol (failing) | `test_top_timing.py::test_timestamp_across_cd` |
| ADC word to marker latency, three start lanes and across re-acquisitions | one constant | 73 clocks | `test_top_review.py::test_marker_latency_across_start_lanes`, `test_top_timing.py::test_timestamp_two_reacquisitions` |
| False slip corrections, DP-QPSK | none | 0 over 6,622 pilot decisions | `test_top_review.py::test_no_false_slip_corrections` |
| Acquisition from signal to first LLR, CD unknown, two seeds | 24,000 clocks at P = 64 | 10,273 and 10,270 clocks at P = 16 | `test_top_acq.py::test_acquisition_sequence_p16` (figures from a run before the final merge) |
| Equalizer loop from filter to updated taps, CMA, RDE and DD | 24 clocks | 23 clocks at P = 16, 24 at P = 8 | `test_eq_unit.py::test_loop_latency` |
| CI run time (`.ci/run`, 8 cores) | 30 minutes | 38 minutes | `.ci/run` |

`make formal` proves at `P = 4` that no block is filtered with a mixed
coefficient bank (PDR, unbounded), that the parallel unwrap equals a
sequential unwrap (k-induction, depth 8), that the sequencer reaches LOCKED
or reports failure within the sum of its timeouts (k-induction, depth 8),
and that the superframe marker keeps its latency for every start lane
(k-induction, depth 40). It was not run whole on this design. The sequencer,
marker and unwrap proofs were each rerun after their last change.

`make synth` has timed two modules at the slow ASAP7 corner and 400 MHz.
`dt_cdg` at `P = 64` (12,818 cells) has a setup slack of 561 ps, and the
lane-wide `dt_fe_loop` at `P = 64` (251,275 cells) 451 ps. Every other unit
is untimed (Verification Plan, section 9).

## Known issues

Failing tests, kept in the suite as expected failures:

- `test_top_carrier.py::test_qam16_cd_scan_end_to_end`, `test_swapped_inputs_dd[qam16_*]`, `test_cycle_slips_corrected_at_pilot[qam16]`: DP-16QAM never reaches frame lock at `P = 16`. The sequencer fails in its carrier state, and `cpr_test_phase` differs from the model at sporadic 16QAM words (seed 2101, first at cycle 9,578), which is a bit-exactness defect of one side not yet found.
- `test_top_carrier.py::test_qpsk_dgd_pdl_sop_dd`: with 15 ps DGD, PDL and 500 krad/s SOP rotation the receiver loses lock about 1,900 clocks after DD starts, with timing lock lost as the recorded cause.
- `test_top_channel.py::test_qpsk_dgd_pdl_sop_rotation`: penalty 0.77 dB with 15 ps DGD, 2 dB PDL and a static SOP rotation.
- `test_top_channel.py::test_cd_found_by_scan`: the scan is 13 to 16% low at `P = 16` (-1,140 for -1,365 ps/nm), and the model agrees. The window smooths the roll-off band, which biases the estimate toward zero by about 100 ps/nm at `P = 16`, and candidates of different rounds are compared on different blocks, which scatters it by ±200 ps/nm at `P = 64` in model runs. Neither meets one refine step.
- `test_top_channel.py::test_cd_set_by_register[p2300]`: penalty 0.62 dB near the edge of the `P = 16` CD range.
- `test_top_acq.py::test_protection_switch_to_new_cd`: after the switch the scan gives -1,650 for -1,900 ps/nm (250 against the 200 ps/nm the dt_cde section allows). The receiver relocks with no bit error and a marker latency of 73 clocks.
- `test_top_acq.py::test_acquisition_sequence_p16[cd_p4400]`: BER 1.27e-4 against 1e-4 in the first two superframes after lock.
- `test_top_timing.py::test_timestamp_across_cd`, `test_timestamp_two_reacquisitions`: with 15 ps DGD and +80 ppm and the loop on, the timestamp error reaches 6.72/64 symbol (4.12/64 over two re-acquisitions, standard deviation 2.33/64), and the model agrees. At the test gains the sampling phase wanders by 60 to 90/1024 symbol between superframes, so neither the superframe average nor the training word's own phase (4.66/64 worst) meets ±2/64.
- `test_top_timing.py::test_recentering_each_way_in_lock`: the stimulus (40 ps DGD with 6 dB PDL blended in) moves the centroid only to +268/1024 against the 384 threshold, so no recentering is shown at the top level. In the same run the dt_cpr stage differs from the model from cycle 33,806.
- `test_top_carrier.py::test_qpsk_penalty_split` (sweep): 0.51 dB with CD only on one seed.
- `test_top_timing.py::test_timestamp_ten_reacquisitions` (sweep): not run.

Missed targets and checks not met:

- The DP-16QAM penalty, the acquisition time at `P = 64` on eight seeds (`make acq`), the ten re-acquisitions and the corner cases at `P = 64` (`make sweep`) have not been measured.
- Only `dt_cdg` and `dt_fe_loop` are synthesized and timed. `dt_fe` at `P = 64` passed the 10 GB limit, and the other units did not get a run, so 400 MHz is not shown. Paths to the RAM macros are untimed.
- Coverage has not been measured. The coverage build of the top-level testbench did not finish compiling in earlier attempts.
- CI runs the four mutant rows of the unit testbenches (all killed). The 20 top-level rows each rebuild the `P = 16` testbench for 20 to 30 minutes, so they run in `make mutants` only, and 15 of them have never run. M02 reached the runner's time limit. The lines of M05, M19, M23, M28 and M29 are gone, and no new draw replaces them.
- `.ci/run` takes 38 minutes against an aim of 30.
- The equalizer loop is 24 clocks at `P = 8` and 26 at `P = 4`, against 24, because dt_cpr's window waits for more words at small sizes. It is 23 clocks at `P` of 16 and above.

Other weaknesses:

- In DD mode the first word after a recentering can carry up to 7 symbol errors, because the moved taps meet an unmoved filter history. The interpolator absorbs at most two recenterings in one direction while the loop holds the phase at zero.
- At the integrator rail the timing loop holds lock with a constant phase offset (34/1024 symbol at +100 ppm with an 80 ppm rail) instead of reporting loss.
- The TIMING timeout is never made to fire by a test, because dt_tr keeps its lock across attempts. The MISS, SLIP and SING loss-of-lock causes have no top-level test, and a singularity firing in DD mode is tested nowhere.
- The fine frequency loop has one gain set (no gear shift), and reads only the lowest pilot of a word at `P = 64`.
- A slip correction at the last pilot of a superframe is applied without confirmation.
- The SNR monitor uses a log approximation within 0.26 dB. The DGD monitor reads 172/1024 symbol for a 10 ps (262/1024) channel and is checked only against the model.
- A snapshot armed for a loss of lock waits until a hard reset if none comes.
- The frame search scores the candidate 14 symbols after the true start at up to 0.8 of the true peak, above the threshold, and the frame state's choice of the strongest candidate is what keeps it out.
- The dt_fsync search's second stage (about six adder levels) and the dt_tr phase-smoothing stage (two carry-propagate adds) are the likeliest long paths and are untimed.
- At `P = 4` and 8 the CD metric is too flat for the scan to work. Those builds serve bit-exact and protocol checks.
- The model does not follow a hard reset after cycle 0 of a record.
