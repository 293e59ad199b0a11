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
described in `doc/spec.rst`, the ports and registers in `doc/interface.rst`,
the review findings in `doc/design_review.rst` and the test plan in
`doc/verification.rst`.

| unit | built |
|---|---|
| dt_fe | per-lane skew over ±4 samples at 1/64 sample (8-tap interpolator from a generated table), DC removal, gain control, Gram-Schmidt orthogonalization, loss-of-signal detector |
| dt_cdc | overlap-save CD compensation with a fully parallel 4P-point FFT and IFFT per polarization, double-buffered flop banks swapped on block boundaries, band-edge bin export |
| dt_cdg | two pipelined CORDIC lanes filling a bank from a dispersion value |
| dt_cde | clock-tone CD metric, coarse scan of ±10,000·P/64 ps/nm in 101 steps and a refine at a tenth of the step |
| dt_tr | Godard clock-tone phase, cubic Farrow interpolator over ±2 samples, PI loop with synthesizer delay model |
| dt_mimo | 2x2 butterfly of four 15-tap T/2-spaced filters |
| dt_eqa | CMA and radius-directed LMS with block-averaged gradients, singularity detection and reinitialization, centroid recentering handshake with dt_tr |
| dt_fsync | differential training search over X/Y swap and conjugation, frame tags, initial quadrant, training timestamps |
| dt_foe | coarse offset from the training, pilot-aided fine loop, 24-bit NCO rotator |
| dt_cpr | Viterbi-Viterbi over 33 symbols, parallel prefix unwrap, joint X/Y slip correction at pilots |
| dt_dmap | superframe alignment with constant marker latency, max-log QPSK and 16QAM LLRs scaled by pilot noise variance, AXI4-Stream with markers, abort beats and drop counting |
| dt_ctl | APB4 register file, acquisition sequencer with per-state timeouts, soft-reset handshake, monitors, 4 KiB snapshot |

The register header for software is `sw/dt_regs.h`.

## Build and test

The test command is `make ci`, which runs `make lint`, `make test` and
`make elab`. It needs Verilator 5.052, slang, Yosys with `read_slang` and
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
| `make sweep` | the release tests at P = 64 |

@RESULTS@
