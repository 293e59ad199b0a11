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
the product, and every unit also builds at 4, 8, 16 and 32. At `P` = 4 and 8
the timing recovery does not hold the sampling phase, so these builds serve
bit-exact, protocol and formal checks, and lock, BER and timestamp figures
are stated for the product. The design is
described in the Design Specification, the ports and registers in the
Interface Specification, the review findings in the Design Review and the
test plan in the Verification Plan, all in `doc/`.

| unit | built |
|---|---|
| dt_fe | per-lane skew over ±4 samples at 1/64 sample (8-tap interpolator from a generated table), DC removal, gain control, Gram-Schmidt orthogonalization, loss-of-signal detector |
| dt_cdc | overlap-save CD compensation with a fully parallel 4P-point FFT and IFFT per polarization, double-buffered flop banks swapped on block boundaries, band-edge bin export |
| dt_cdg | two pipelined CORDIC lanes filling a bank from a dispersion value |
| dt_cde | clock-tone CD metric over the 2x2 tone matrix (insensitive to SOP and first-order PMD), coarse scan of ±10,000·P/64 ps/nm in 101 steps and a refine at a tenth of the step, every candidate measured on one stored set of blocks, refine peak corrected by a generated bias table, both signs for a conjugated input |
| dt_tr | clock-tone phase from the determinant of the 2x2 band-edge tone matrix (insensitive to SOP, first-order PMD and PDL, modulo half a symbol), weak blocks judged by the coherence of the determinant (at `P` of 16 and above), cubic Farrow interpolator over ±2 samples, PI loop with one set of gains steering the synthesizer word with a delay model over the synthesizer latency and the receive path, programmable integrator rail, lock detect, a loop centre that follows the recentering target and holds a request until the centre is near, and the seam sample of a recentering move for dt_mimo |
| dt_mimo | 2x2 butterfly of four 15-tap T/2-spaced filters, whose history is re-indexed at a recentering move so that the moved taps see a continuous stream |
| dt_eqa | CMA, radius-directed LMS (16QAM) and decision-directed LMS (both modulations) with a leak of the taps' out-of-band response, block-averaged gradients and a 23-clock loop at P ≥ 16, swap and conjugation undone on the decision error, singularity detection at every shift of the two rows within the tap span, one shift per clock, with the Y row reloaded about the X row's centroid, centroid recentering handshake with dt_tr in every adapting mode, a move of one filter row by one symbol on request of dt_fsync, the equalizer delay for the timestamp from the phase slope of the determinant of the tap response and, for residual CD at the carrier, its filtered curvature, in a sequential engine that also gives the DGD monitor its value |
| dt_fsync | differential training search with the training mean removed over X/Y swap and conjugation, frame tags, a lag check at the search (with the 64-symbol training) that moves a row of dt_eqa for a polarization a symbol off and holds the sequencer in FRAME_SRCH until both are on time, initial quadrant, a check at phase recovery's output that both polarizations carry the training on time, each failed training counted once, training timestamps from the superframe-average timing phase, withheld until the equalizer delay is measured on replaced taps |
| dt_foe | coarse offset from the training, pilot-aided fine loop over every pilot with an acquisition gear and a tracking gear, 24-bit NCO rotator |
| dt_cpr | Viterbi-Viterbi (QPSK) and 32-phase blind phase search (16QAM) over 33 symbols, decision error for dt_eqa taken before the unwrap, parallel prefix unwrap, joint X/Y slip correction at pilots confirmed by the next pilot, with the training symbols on the pilot grid taken as pilots |
| dt_dmap | superframe alignment with constant marker latency, max-log QPSK and 16QAM LLRs scaled by the noise variance from every pilot (16QAM start values from a running pilot level), AXI4-Stream with markers that flag a timestamp of their own training, abort beats and drop counting |
| dt_ctl | APB4 register file, acquisition sequencer (CD scan, timing, CMA, RDE entered only at the expected output power, frame search, coarse offset, pilot PLL, carrier, DD, frame lock) with per-state timeouts, loss-of-lock causes and re-acquisition, soft-reset handshake, SNR, pilot error, CD, DGD and frequency-offset monitors, 4 KiB snapshot with a loss-of-lock trigger |

The register header for software is `sw/dt_regs.h`.

## Build and test

The test command is `make ci`, which runs `make test`, `make lint`,
`make elab` and `make formal`. CI runs `.ci/run`, which installs the Python
packages of `dv/requirements.txt` and runs `make -j2 ci`. It needs
Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys from the
machine image, Icarus Verilog (installed from Debian where the image lacks
it) and Python 3.11. `make test` is the share of the suite that
fits the CI limit on a machine with two cores. `make regress` runs the rest
and the mutant rows, and is meant to run before each landing. It has not
run on this design (Verification Plan, section 12.3).

| target | what it runs |
|---|---|
| `make test` | the model, unit, `P = 4` and emulator tests and the `P = 16` top-level tests of `TEST_CI_P16` in the Makefile, one or two per feature |
| `make test-full` | every test in `dv/tests` except the release sweep |
| `make regress` | `make test-full` and `make mutants-ci` side by side |
| `make lint` | Verilator `-Wall` and slang on the `P` = 64, 16, 8 and 4 builds |
| `make elab` | Yosys elaboration with latch, loop and driver checks at `P` = 16 and 4 |
| `make formal` | the 17 SymbiYosys proofs at `P = 4` |
| `make formal-planted` | each saturation proof on a copy with a planted wrap |
| `make coverage` | line and branch coverage of the `P = 4` top-level tests, the unit tests and a list of `P = 16` tests |
| `make mutants`, `make mutants-ci` | the planted-fault rows of `dv/mutants/table.tsv`, all of them or those that tests kill |
| `make penalty`, `make tr-float`, `make tr-split`, `make tr-wander`, `make ts-split` | penalty split by stage and the studies of the timing and timestamp errors |
| `make synth` | Yosys synthesis and slow-corner timing of every unit at `P = 4` and of its lane-wide parts at `P = 64` |
| `make pnr` | the stock OpenROAD flow on every unit and its parts to a routed layout, with post-route figures and a reset check of each netlist in Icarus, then `make gate` |
| `make gate` | the receiver at `P = 4` synthesized to gates and one top-level test on that netlist |
| `make acq`, `make sweep` | the acquisition time on the eight named seeds and the release cases at `P = 64` |

## Measured results

The figures below were measured on this design, with every stage matching
the bit-accurate model word for word in each passing run. The targets are
the requirements' figures, stated for the product at `P = 64`. The `P = 64`
rows come from the tests of `make acq` and `make sweep`, run with
`pytest -m sweep`. The rows of the acquisition from reset, the reset
configuration, the stamps after a singular reinitialization, the outputs
apart and the PDL singularity case were measured on the product build of commit `9d6333a`, whose RTL is that of
this release. The other `P = 64` rows were measured on the build of
commit `ee51ffc`, whose RTL differs from this release in the restart of the
curvature filter at a singular firing, the singularity test at every shift
and the row delay test of dt_eqa, the decision-error test at the end of DD,
and the search lag check held off below the 64-symbol training, which the
product does not use (Verification Plan, section 10.4). The other rows are `P = 16` runs (the product frame
of 8,192 symbols, DP-QPSK at an Es/N0 of about 10 dB per polarization, DD
in lock, unless stated) from `make test` and `make test-full` on earlier
commits of this design, as the Verification Plan, section 8.9, records. At
`P = 16` the CD range is a quarter of the product's, so those runs are
regressions, not the targets' measurement.

| quantity | target | measured | make target (test) |
|---|---|---|---|
| DP-QPSK penalty at BER 1e-3 on the requirements' channel at `P = 64` (8,000 ps/nm by the scan, 15 ps DGD, 500 krad/s SOP, +1.5 GHz, 200 kHz, +80 ppm, loop on) | 0.5 dB | 0.36 dB (BER 1.51e-3 over 141,732 symbols, scan 7,980 ps/nm, lock at 9,163) | `make sweep` (`test_top_release.py::test_requirement_channel[qpsk]`) |
| RMS interpolation phase error on the same run | 20.48/1024 symbol | 9.73/1024 over 1,297 words in DD (mean -6.24, worst 24.1) | `make sweep` (`test_top_release.py::test_requirement_channel[qpsk]`) |
| DP-16QAM penalty at BER 2e-2 on the requirements' channel at `P = 64` | 0.8 dB | 0.53 dB (BER 2.59e-2 over 141,732 symbols, lock at 10,807), (failing) RMS phase error 25.21/1024 | `make sweep` (`test_top_release.py::test_requirement_channel[qam16]`) |
| DP-16QAM with the reset configuration (CTRL alone written) on the same channel at `P = 64` | lock within 24,000 clocks, 0.8 dB | 16 of 16 seeds (4621 to 4628, and 4641 to 4648 with a random SOP and principal states) first LLR at 10,127 to 11,198 clocks with no retry, 0.38 to 0.44 dB, lock held for 20 superframes; the decision-error test passed every DD exit (476 to 512 against a limit of 674 at L = 35); 4621, whose outputs CMA left on the two polarizations four symbols apart, is reloaded by the row delay test in CMA and locks at 10,209 | `make sweep` (`test_top_release.py::test_requirement_channel_reset_config`) |
| Training timestamp error at `P = 64`, 15 ps DGD, +80 ppm, CD -10,000, -5,000, 0, +5,000 and +10,000 ps/nm | ±2/64 symbol, one latency | worst (failing) 3.28, 1.12, (failing) 2.62, 0.84 and 1.41/64; latency 69 clocks in every case | `make sweep` (`test_top_release.py::test_timestamp_across_cd`) |
| Training timestamp error at `P = 64`, ±10,000 ps/nm with ±2.5 GHz | ±2/64 symbol, one latency | worst 1.44 and 1.59 at +10,000, 1.47 at -10,000 with +2.5 GHz; (failing) 3.55/64 at -10,000 with -2.5 GHz; latency 69 clocks | `make sweep` (`test_top_release.py::test_timestamp_cd_and_offset_edge`) |
| Training timestamp over ten re-acquisitions at `P = 64` | ±2/64 symbol, one latency per CD and centroid | (failing) worst 3.25/64 over 32 stamps of eleven locks (2.30/64 on the build of `2517e34`, the first six locks alike on both); latency 69 clocks, 70 in one lock | `make sweep` (`test_top_release.py::test_timestamp_ten_reacquisitions`) |
| Frequency offset at ±2.5 and ±2.45 GHz, both modulations, at `P = 64` | lock, FOE_FREQ within 1 MHz | DP-QPSK locks at all four (FOE_FREQ within 0.46 MHz); DP-16QAM locks at ±2.5 GHz (within 0.38 MHz); (failing) DP-16QAM does not lock at ±2.45 GHz | `make sweep` (`test_top_release.py::test_coarse_offset_edge`) |
| Negative-CD scan against an IQ-swapped input at `P = 64`, +8,400 ps/nm | lock, CD sign corrected | scan -8,360 ps/nm, CONJ 1, BER 6.35e-5 | `make sweep` (`test_top_release.py::test_negative_cd_scan_iq_swap`) |
| Loss of signal mid-superframe, return at another CD after a protection switch, at `P = 64` | relock, one latency per CD | relock in 8,060 clocks at -7,620 ps/nm for -7,600, no bit error, latency 69 clocks before and after | `make sweep` (`test_top_release.py::test_protection_switch_to_new_cd`) |
| PDL corner cases at `P = 64`: 3 dB PDL with 15 ps DGD, and PDL driving both outputs onto one polarization | lock, ±2/64 symbol | worst 1.56/64 over four stamps behind 3 dB PDL; (failing) 113 reloads and no lock in the singularity case | `make sweep` (`test_top_release.py::test_timestamp_dgd_pdl`, `test_pdl_singularity`) |
| Clock offset at ±100 ppm with the loop at its rail, then back inside it, at `P = 64` | lock held, stamps ±2/64 symbol, recovery | stamps at the rail within 0.44/64 over eight superframes each way (`test_timestamp_at_rail`); lock held and the phase at the rail's 230.7/1024, (failing) but after the step to ±60 ppm the word is 10,482 and 11,033 from the offset against 4,295 and the RMS error 51.5 and 60.0/1024 | `make sweep` (`test_top_release.py::test_timestamp_at_rail`, `test_loop_at_rail`) |
| DP-QPSK penalty at BER 1e-3, CD 1,500 ps/nm set, +0.8 GHz | 0.5 dB | 0.31 dB (BER 1.13e-3 over 94,488 bits) | `make test` (`test_top_e2e.py::test_qpsk_cd_fixed_p16`) |
| DP-QPSK penalty, CD 700 ps/nm set by register | 0.5 dB | 0.12 dB (BER 9.10e-4) | `make test` (`test_top_channel.py::test_cd_set_by_register[p700]`) |
| DP-16QAM penalty at BER 2e-2, CD by the scan, +1.5 GHz, 200 kHz, three superframes after lock | 0.8 dB | 0.60 dB (BER 2.67e-2 over 188,976 bits) | `make test` (`test_top_carrier.py::test_qam16_cd_scan_end_to_end[short]`) |
| DP-16QAM penalty, both polarizations IQ-swapped, DD | 0.8 dB | 0.55 dB | `make test` (`test_top_carrier.py::test_swapped_inputs_dd[qam16_iq]`) |
| DP-16QAM penalty over nine superframes after lock and in steady state | 0.8 dB | 0.49 and 0.54 dB | `make test-full` (`test_top_dd_steady.py::test_dd_penalty_after_lock_and_steady[qam16]`) |
| DP-16QAM at +2.5 and +2.45 GHz, the coarse estimator's edge | lock, 0.8 dB | locked, 0.55 and 0.63 dB | `make test-full` (`test_top_acq.py::test_coarse_offset_edge_locks`) |
| Cycle slips at pilots, DP-QPSK with phase jumps | none past the next pilot | 10 corrections, 0 symbol errors outside the jump windows over 12 superframes | `make test` (`test_top_carrier.py::test_cycle_slips_corrected_at_pilot[qpsk]`) |
| RMS interpolation phase error, fixed phase of 0.3 sample | 20.48/1024 symbol | 18.67/1024 | `make test` (`test_top_channel.py::test_sampling_phase_removed[phase_0p3]`) |
| RMS interpolation phase error, loop on, +80 ppm, 2,580 words after lock | 20.48/1024 symbol | (failing) 21.71/1024 (mean -1.25); 16.44 to 21.71 over seeds 2111 to 2120 | `make test` (`test_top_timing.py::test_rms_phase_error_loop_80ppm`) |
| RMS interpolation phase error on the requirements' channel with its CD scaled to 2,000 ps/nm, from the first LLR over 139,536 symbols | 20.48/1024 symbol | (failing) 33.30/1024, lock held | `make test-full` (`test_top_timing.py::test_rms_phase_error_requirement_channel`) |
| Training timestamp error, +1.5 GHz, CD 1,500 ps/nm | ±2/64 symbol | worst 1.39/64 | `make test` (`test_top_timing.py::test_timestamp_frequency_offset[p1p5]`) |
| Training timestamp error with 300 ps/nm of residual CD (bank set off the channel), +1.5 GHz and -2.0 GHz | ±2/64 symbol | (failing) means -0.09 and -1.18/64, worst 2.45 and 8.00/64 | `make test-full` (`test_top_timing.py::test_timestamp_residual_cd`) |
| Training timestamp error, CD 1,500 ps/nm set | ±2/64 symbol | -1.00, 0.00 and +2.00/64 | `make test` (`test_top_e2e.py::test_qpsk_cd_fixed_p16`) |
| ADC word to marker latency, three start lanes | one constant | 73 clocks | `make test` (`test_top_review.py::test_marker_latency_across_start_lanes`) |
| Acquisition from signal to first LLR at `P = 64`, CD unknown, eight seeds | 24,000 clocks, no retry | 8,056 to 8,243 clocks, no retry on any seed; (failing) cd_m6800 has a BER of 1.11e-4 over the first 62,992 bits against the test's 1e-4 | `make acq` (`test_top_acq.py::test_acquisition_time_p64`) |
| Acquisition from reset on the requirements' channel at `P = 64`, every register at reset but CTRL (RUN, TR_LOOP), ten seeds | 24,000 clocks, no retry | ten seeds 8,090 to 9,326 clocks with no retry, among them 4962 and 4967 whose Y output CMA leaves a symbol off (coarse estimates +1,529 and +1,496 MHz for +1,500) and 4964, whose two polarizations CMA leaves two symbols apart until the row delay test reloads the Y row (8,090 clocks, +1,484 MHz) | `make sweep` (`test_top_release.py::test_acquisition_from_reset_with_lag`) |
| Training timestamp after a singular reinitialization in FRAME_LOCK at `P = 64`, three seeds | ±2/64 symbol from the first stamp | worst 0.25/64 over 18 stamps, every marker with TS_VALID, LOCKED after the delay engine has measured the reloaded row; with -874 MHz and -1,910 ps/nm set, worst 0.23/64 over 18 stamps on three seeds | `make sweep` (`test_top_release.py::test_timestamp_after_singular_frame_lock`, `test_timestamp_after_singular_frame_lock_offset`) |
| Acquisition with both outputs on one signal several symbols apart after CMA, noise-free, at `P = 64` | first attempt locks | 5311, 5312 and 5313 fire in CMA (the row delay test) and lock in the first attempt at 3,773 clocks with no bit error | `make sweep` (`test_top_release.py::test_outputs_two_symbols_apart`) |
| Acquisition from signal to first LLR at `P = 16`, seed cd_m6800 | 24,000 clocks (at `P = 64`) | 10,785 clocks, no retry | `make test` (`test_top_acq.py::test_acquisition_sequence_p16[cd_m6800]`) |
| Protection switch to a new CD after loss of signal | relock, one latency per CD | scan -1,760 for -1,900 ps/nm, no bit error, 73 clocks before and 73 after | `make test-full` (`test_top_acq.py::test_protection_switch_to_new_cd`) |
| Equalizer loop from filter to updated taps, CMA, RDE and DD | 24 clocks | 24 clocks at `P = 8` | `make test` (`test_eq_unit.py::test_loop_latency`, `test_dd_loop_latency`) |
| Equalizer delay for the timestamp on converged taps, 0 to 30 ps DGD, up to 6 dB PDL | ±2/64 symbol for the stamp | within 0.60/64 of the principal states' mean arrival (tap-energy centroid up to 4.85/64 off) | `make test` (`test_ctl_dgd_unit.py::test_engine_against_channel`) |
| Refined CD of dt_cde alone, eleven CD values over the range | one refine step | (failing) -90 to +80 ps/nm at `P = 64` (20 ps/nm step), -306 to +205 ps/nm at `P = 16` | `make test` (`test_cde_unit.py::test_cde_accuracy`) |
| Line and branch coverage, every unit | 90% | (failing) no figure on the whole list: the run on commit `aaeec3d` was stopped for memory after 1 hour 7 minutes, before any `P = 16` test and with the `P = 64` coverage build of `test_cpr_unit` unfinished; on the tests that ran, dt_tr (whose RTL has not changed since) had 100% of lines and 96.7% of branches | `make coverage` |
| Saturation, bank, unwrap, marker and sequencer proofs at `P = 4` | all pass | 17 of 17 passed in the CI run | `make formal` |
| CI run time on a clean clone with an empty HOME | 100 minutes on two cores, 30 on eight | on eight cores 11.6 minutes with `make test` at 488 passed, 24 expected failures and 4 unexpected passes and 17 proofs passed, on commit `d8b7b02` with nothing else running (28.3 minutes on `76bc962` beside a synthesis run, 41.5 minutes on `3b17fdf` beside layout and synthesis runs); on two cores 56.7 minutes on an earlier commit of this design (290 passed), while other jobs shared the machine | `.ci/run` |

## Synthesis

`make synth` synthesizes each listed job with Yosys and times it at the
slow ASAP7 corner and 400 MHz before placement, three jobs at a time and
the three largest (`dt_eqa` and `dt_cpr` whole at `P = 4`, and the blind
phase search alone) two at a time after them. Every unit runs whole at
`P = 4`, and its lane-wide parts at `P = 64`. Multipliers are Booth
encoded, which brought the eight twiddle quarters of the 256-point
transforms to 162.3 to 284.0 ps of slack. The Verification Plan, section
9.4, gives every job with its cell count and slacks. In one run of
`make synth` on a clean clone every job that finished met setup and hold,
the smallest setup slack being 52.4 ps (`dt_cpr_slip` at `P = 64`). The
blind phase search alone timed out at 2,700 s on the loaded machine and
has since been moved to the large jobs, where it met timing in 3,165 s. The jobs of `dt_cpr` whose
modules changed after that run were run again on the present RTL, except
`dt_cpr` whole, which has no figure on this release. `dt_eqa` whole
(1,231,098 cells, 351.3 ps) was run alone on the same RTL, and its job in
the clean run was stopped to leave the machine to the CI run.

## Layout

`make pnr` lays out every unit with the stock OpenROAD flow scripts on
ASAP7, from `syn/config.mk` and the top's constraints (`syn/dt_rx.sdc`,
400 MHz with the port delays of the Interface Specification, section
2.6), one module at a time. At `P = 64` the receiver is millions of
cells, so the units are taken one by one, whole at `P = 4` where the
product size is too large, and then their submodules, at `P = 64` where
their logic grows with `P`. A layout needs about 18 GB at 60,000 cells on
this machine, so a module above that size after synthesis fails without
layout. Only `dt_cdg` (at `P = 64`), `dt_foe` and `dt_dmap` are below it
whole. The nine other units are between 105,000 and 1,231,000 cells at
`P = 4`, so `make pnr` fails on them and they are laid out only in parts
(Verification Plan, section 11.2). Each layout is checked for slack at WC
and BC with extracted parasitics, router DRC and antenna violations and
unrouted nets, and its routed netlist is run in Icarus from unknown state
through reset. `make pnr` then runs `make gate`, which synthesizes the
whole receiver at `P = 4` to gates and runs one top-level test on that
netlist.

The following table gives the post-route figures of the modules routed on
this release (Verification Plan, section 11.3). Power is the flow's
estimate at WC with its default switching activity.

| module | P | cells | area | setup WNS at WC / BC | hold WNS at BC / WC | DRC, antenna, unrouted | power at WC |
|---|---|---|---|---|---|---|---|
| dt_cdc_bank | 4 | 4,672 | 633 um² (47%) | 1,226.5 / 1,644.5 ps | 33.1 / 29.9 ps | 0, 0, 0 | 1.56 mW |
| dt_cdc_bfly | 4 | 4,088 | 602 um² (50%) | 1,247.6 / 1,663.1 ps | 33.1 / 32.8 ps | 0, 0, 0 | 0.72 mW |
| dt_cdc_rot | 4 | 20,129 | 2,363 um² (43%) | 397.2 / 1,291.6 ps | 55.1 / 101.1 ps | 0, 0, 0 | 8.50 mW |
| dt_cde_tree | 64 | 10,615 | 1,445 um² (46%) | 571.1 / 1,352.8 ps | 43.7 / 63.0 ps | 0, 0, 0 | 4.90 mW |
| dt_cdg | 64 | 16,922 | 2,412 um² (41%) | 879.6 / 1,753.6 ps | 27.4 / 53.1 ps | 0, 0, 0 | 9.31 mW |
| dt_ctl_seq | 4 | 4,271 | 492 um² (46%) | 289.4 / 1,145.5 ps | 34.8 / 19.4 ps | 0, 0, 0 | 1.26 mW |
| dt_eqa_energy | 64 | 20,397 | 3,167 um² (58%) | 844.8 / 1,733.1 ps | 53.5 / 94.5 ps | 0, 0, 0 | 39.50 mW |
| dt_eqa_tap | 4 | 11,110 | 1,367 um² (40%) | 580.6 / 1,363.4 ps | 52.2 / 106.5 ps | 0, 0, 0 | 3.61 mW |
| dt_fe_los | 4 | 13,750 | 1,777 um² (42%) | 960.9 / 1,544.7 ps | 28.4 / 58.8 ps | 0, 0, 0 | 5.17 mW |
| dt_tr_loop | 64 | 18,287 | 2,564 um² (43%) | 60.6 / 832.8 ps | 28.0 / 67.1 ps | 0, 0, 0 | 3.31 mW |

The whole list of `make pnr` was not run in one go. Of its other jobs,
`dt_foe`, `dt_fsync_heap` and `dt_dmap_noise` were stopped by the kernel for lack of memory in
detailed routing while other layouts shared the machine, `dt_cpr_vv` was stopped
in routing to leave memory to the CI run, and `dt_fe_lane` stops in the flow's
synthesis, which refuses its 64-phase constant table of 5,248 bits as a memory
above 4,096 bits. The nine units above the size limit and the other parts
were not run (Verification Plan, section 11.3).

## Known issues

Each issue below is one line. The Verification Plan, section 12, gives the
detail, the figures and the reasons.

- Timing: the RMS interpolation phase error on the requirements' channel at `P = 16` is 33.30/1024 symbol against 20.48/1024, and the long run loses DD on slips (section 12.2).
- Timing: lock across 15 and 20 ps of DGD, two re-acquisitions and an offset change between locks were lost at the earlier coherence threshold and have not run at the present one (section 12.2).
- Timing: the timestamp reaches -2.92/64 symbol at 15 ps DGD and 6 dB PDL, and up to 8.25/64 next to recentering moves (section 12.2).
- Timing: blocks of noise alone at the signal's power pass the coherence test (76 in the dark stretch of `test_weak_blocks_hold_phase`), and the pull-in at -100 ppm and the rail recovery at -100 ppm miss (section 12.2).
- Timing: a step of the clock offset in lock, from 60 to 100 ppm, puts one or two stamps up to 4.72/64 symbol off at `P = 16` (and up to 13.16/64 at `P = 64` in runs outside any make target), with the integrator at its rail or not, because the superframe average lags the moving phase, and `test_timestamp_offset_step_onto_rail` fails (section 12.2).
- Timing: two recentering moves the same way are not reached, because lock is lost first, and that loss is reported (section 12.2).
- Timing: at `P = 16` with 15 ps DGD and 3 dB PDL the stamps of `test_dgd_pdl_aligned_p16` and its six more seeds reach 6.28/64 symbol (2.77/64 RMS), because the equalizer delay is one training old while the DD taps take up the timing wander (`make ts-split`, section 12.2).
- Timing: after EQ_CFG.INIT in LOCKED at `P = 16` the stamp is withheld for exactly one training and resumes at the next, but a later stamp reads +3.59/64 symbol in `test_timestamp_after_init_in_lock`, and the write lost the carrier lock at Es/N0 of 20 dB and above. No `P = 16` run makes a row move in FRAME_LOCK (sections 12.2 and 12.4).
- Equalizer: with the curvature term the stamps under 300 ps/nm of residual CD are centred (mean -0.09 and -1.18/64 symbol at `P = 16`) but spread to 8.00/64 in `test_timestamp_residual_cd` (section 12.2).
- Equalizer: DD lock was lost on slips behind 6 dB PDL and at 10 and 15 ps DGD in `test_top_dd_steady.py`, because one output settled a whole symbol off the other. The lag check that removes this runs in the seven `P = 16` alignment runs, but none of them makes a row move, and `test_top_dd_steady.py` has not run on this design (sections 12.1 and 12.2).
- Acquisition: the decision-error test at the end of DD refuses an output that carries a tenth or more of the other polarization at 13.51 dB in the model, but an output mixed just enough to reach its limit still passes with a BER of 3.2e-2 to 4.0e-2, its window can hold words from before DD at `P = 8` and `P = 4` with the reset T11, and a late DD_LEVEL write judges the old grid against the new level. No `P = 64` run has exercised its FAIL path (Design Review, section 20).
- Equalizer: the row delay test finds a two-symbol lag of two polarizations only while the DGD along the axes that opposes it stays below about 29 ps (less on a noise-free input), and the lag checks look one symbol either way, so such a pair is left to neither check. Healthy pairs came within 0.48 tap of its threshold in the CMA transients at `P = 64`. On a noise-free input a pair on one polarization within one symbol is found only after the DD leak (`make sing-float`, Design Review, rows 122 and 123, Verification Plan, section 12.4).
- Equalizer: in the floating-point model at `P = 64` the RDE amplitude at the step of 6 rises to 1.06 to 1.09 of the grid at Es/N0 of 22 and 25 dB, above the range in which dt_cpr was measured to lock, and no high-SNR DP-16QAM run has been made at `P = 64` (`make rde-track`, section 12.4).
- Timing: the RMS interpolation phase error of DP-16QAM on the requirements' channel at `P = 64` is 25.21 and 25.66/1024 symbol on two of four locked runs against 20.48/1024 (section 12.2).
- Equalizer: `test_pdl_singularity` does not lock at `P = 64`: the Y row is reloaded 113 times from clock 2,706 on, with the smoothed row centroids up to 10.8 taps apart between reloads (section 12.2).
- Frame search: a frame with one output a symbol off passes the joint search threshold on only 64% to 80% of its trainings at 10 and 13 dB (`P = 16`, model), so it is found later or lost. The lag checks look one symbol either way, and an output that matches its training at no lag opens FRAME_SRCH (Design Review, row 108). A lag that a singular reinitialization brings after FRAME_SRCH still reaches the pilot loop and dt_cpr until the row moves, three trainings at the product frame, although dt_foe discards the coarse estimates of those trainings. At `TRAIN_LEN = 16` the search check gives no lag verdict, so such a lag is moved only by the check at dt_cpr's output in FRAME_LOCK and dt_foe takes its estimates until then.
- Equalizer: the singularity test finds every modelled pair on one polarization up to four symbols apart, 35 of 36 at five, 15 of 36 at six and none at seven, and its reload leaves 3 to 9 of 36 modelled pairs per distance one symbol off, for the lag check (`make sing-float`). The first delay after a firing can be two symbols off for a pair three or more symbols apart at `P = 64`, because the reload hold ends before the recentering has brought the pair within a symbol of the centre tap (Design Review, row 113). `make synth` timed the detector with its row delay test alone at `P = 64` (setup slack 766.3 ps).
- Carrier: at `P = 16` `test_qpsk_dgd_pdl_sop_dd[short]` and `test_pdl_singularity_reinitialized` (`make test-full`) lock and hold, but the first beat comes 1,026 and 1,537 clocks after LOCKED, so the fourth marker misses the test's wait, on this release and the previous one (section 12.2).
- CD estimator: the refined CD misses one refine step (RMS 174 ps/nm at `P = 16`), and `test_cd_found_by_scan` fails (section 12.2).
- Carrier and LLRs: one level bit fails at 22 dB in the start-value superframes of DP-16QAM, and the SNR monitor reads 0.504 dB above the channel against a 0.5 dB margin that the spread of one superframe's estimate (0.33 dB RMS) does not allow for (section 12.2).
- Loss of lock: `test_training_miss_loses_lock` makes no training miss, because dt_cpr corrects its quarter turn at training symbol 0, a pilot lane (section 12.2).
- Product runs: on commit `ee51ffc` one `make acq` seed (cd_m6800) misses its BER check, and 11 release cases of `make sweep` fail: DP-16QAM on the requirements' channel (RMS phase error 25.21/1024) and at ±2.45 GHz, the stamps at -10,000 and 0 ps/nm (3.28 and 2.62/64), at -10,000 ps/nm with -2.5 GHz (3.55/64), over ten re-acquisitions (3.25/64) and in `test_qpsk_cd_fixed_p64_short` (3.00/64, passed at 2.00/64 on `2517e34`, kept as an expected failure), the PDL singularity and the rail recovery at both signs (section 12.3).
- CD estimator: the review of the tone-matrix metric (Design Review, section 12) found five faults that are not fixed: the reset FLAT_RATIO rejects valid signals behind strong PDL at `P = 64`, the flat test is not scaled with BLOCKS, the ratio for the reduced sizes is not given, and the bias table is undefined at `P = 8`.
- Coverage: `make coverage` has not passed. Its run on the present tests was interrupted before the `P = 16` tests, and 31 saturation arms are left uncovered with a reason (sections 4.3, 4.4 and 12.3).
- Synthesis: no unit is synthesized whole at `P = 64`, the tone and interpolator of dt_tr are timed only at `P = 4`, and `make synth` has not passed its whole list in one run, because the blind phase search alone timed out at 2,700 s on the loaded machine, the jobs of dt_cpr were run again after its reset change, and dt_cpr whole has no figure on this RTL (section 12.3).
- Layout: `make pnr` fails. Nine units are above this machine's limit of 60,000 cells at `P = 4` and are laid out only in parts, which leave out dt_mimo, the own logic of dt_fe, dt_cdc, dt_cde, dt_eqa and dt_cpr, and five submodules of dt_eqa, dt_ctl and dt_fsync. Of the 36 parts, nine are routed and pass, as is dt_cdg whole. dt_foe whole, dt_fsync_heap and dt_dmap_noise were stopped by the kernel for lack of memory in detailed routing while other layouts shared the machine, dt_cpr_vv was stopped in routing to keep memory for the CI run, dt_fe_lane stops in the flow's synthesis on its 5,248-bit constant table, and the rest were not run (section 12.3).
- Layout: no synthesized netlist has passed a top-level test. `make gate` synthesizes the receiver at `P = 4` to 5,556,313 generic cells in 73 minutes, but the Verilator build of the netlist ran out of memory at 7 GB, so its test fails (section 12.3).
- Sign-off: no timing run bounds the reset assertion paths, from `rst_n` to `pready`, `prdata`, `m_axis_tvalid` and `synth_freq`, and from the datapath soft reset to the registers of dt_ctl that read the datapath (section 12.3).
- LLRs: the Icarus test of dt_dmap runs at `P = 4` with the modulation fixed within a case, so it shows a block that reads a signal only inside a function body only when its event list is empty or the hidden value changes during a case, and it missed four of eight planted faults in a review (section 12.4).
- The equalizer loop is 24 clocks at `P = 8` and 26 at `P = 4` against 24 (section 12.3).
- Regression in `make test` on this design, kept as an expected failure: `test_rms_phase_error_loop_80ppm` gives 21.71/1024 symbol against 20.48. `test_rms_phase_error_loop_80ppm` moved with the emulator's corrected fiber sign, which gives its seed another noise realization, and not with the design. At `P = 16` the figure of a window of that length spreads from 16.4 to 21.7/1024 over ten seeds (sections 12.2 and 12.4).
- CI: `.ci/run` on this release was timed on eight cores only (11.6 minutes on commit `d8b7b02`), the two-core figure is from an earlier commit, and `make regress` with its mutant rows has not run on this design (section 12.3).
