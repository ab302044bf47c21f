# Nisyros-DSP

Nisyros-DSP is the receive DSP block of a coherent free-space optical
terminal. It takes four 8-bit converter lanes at 16 samples per clock,
handles single- and dual-polarization BPSK and QPSK from 28.125 MBaud to
3.6 GBaud on one 450 MHz clock, and delivers 6-bit LLRs on a 192-bit
AXI4-Stream. It is written in SystemVerilog for the ASAP7 flow.

```
 adc words ─► ain ─► ddc ─► pol ─► tr ─► eq ─► cfe ─► cpe ─► fsy ─► llr ─► AXI4-Stream
               ▲       ▲     │      │     ▲      │      ▲      │      │
               └───────┴─────┴──────┴─ sup ◄─────┴──────┴──────┘      │
                            APB4 ─► csr (registers, irq) ◄────────────┘
```

## Features

- Per-lane deskew, DC removal, I/Q correction and one common AGC (`nsy_ain`).
- Front NCO with 32 rotations per clock and six run-time halfband stages for
  decimation 1 to 64 (`nsy_ddc`).
- Maximum-ratio polarization combining in SP modes (`nsy_pol`).
- Gardner timing recovery with cubic Farrow interpolators, a lossless
  repacker and holdover from a long-window frequency (`nsy_tr`).
- 2x2 butterfly equalizer with 7 T/2-spaced taps and CMA (`nsy_eq`).
- M-th power frequency estimation with a Doppler-rate loop (`nsy_cfe`) and
  Viterbi-Viterbi phase estimation with unwrapping (`nsy_cpe`).
- Preamble correlators and a frame flywheel (`nsy_fsy`).
- Noise-scaled 6-bit LLRs, codeword cutting and a 16,384-LLR store-and-forward
  FIFO that drops whole codewords under a long stall (`nsy_llr`).
- Acquisition sequencer (`nsy_sup`) and APB4 registers (`nsy_csr`), with the
  register header `sw/nsy_regs.h` generated from `sw/nsy_regs.yaml`.

The specification is in `doc/` (reStructuredText), starting at
`doc/interface.rst`. Missing features and failing tests are listed in
`doc/known_issues.rst`.

## Build and test

The test command is

```
make lint elab test mutants
```

`bash .ci/run` installs what the checks need and runs the same four targets.
The checks use Verilator 5.052, slang, Yosys with read_slang, g++ and
Python 3 with NumPy and SciPy.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and on the ASAP7 macro build |
| `make elab` | Yosys elaboration of `nsy_top`, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit, model-comparison and top-level test, in parallel |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, for the units listed in `dv/mutants/enabled.txt` |
| `make synth DESIGN=nsy_tr` | OpenROAD flow synthesis of one unit on ASAP7 (not run in CI) |
| `make pnr DESIGN=nsy_tr` | OpenROAD flow to a routed unit on ASAP7 (not run in CI) |

## Measured results

Only results that were measured are listed, each with the target that
measured it. Targets are those of the requirements.

| Result | Value | Target | Make target |
|---|---|---|---|
| SP-BPSK implementation loss at BER 1e-3, 2.5 GBaud, +50 ppm, carrier Rs/8, 300 kHz per laser, random polarization, counted in steady tracking | 0.79 dB (met, at least 117 errors per point) | at most 1.0 dB | `make accept` |
| Same conditions, NumPy floating-point receiver | 0.26 dB | | `make accept` |
| AGC gain ripple in the tracking gear, peak to peak over 1,000 beats of noise | 4.5 % (27.6 % in the acquisition gear) | | `make test-ain` |
| AGC loop latency, 12 dB power step to the first gain change | 7 beats | at most 24 | `make test-ain` |
| Halfband passband loss and stopband rejection | 0.005 dB, 51.4 dB | | `make test-ddc` |
| Timing holdover drift over 200 µs at +50 ppm, noise-free | -0.001 symbol | a quarter symbol | `make test-tr` |
| Repacker lossless and in order at 4 lanes | proved, k-induction depth 8 | | `make formal-tr` |
| Combined power at α = 0.5, φ = 0° to 180°, against ideal MRC | within 0.000 dB | 0.25 dB | `make test-pol` |
| Tests passing | 25 of 26 targets at the previous revision. At this revision `test-ain`, `test-llr` and `cmp-llr` pass, and `cmp-ain` and `test-top-chain` are listed known failures until the models follow; the whole of `make test` was not re-run | | `make test` |
| Mutants killed | 23 of 30, 2 waived as equivalent, 5 listed | | `make mutants` |
| `make lint elab test mutants` wall time on 8 cores, clean clone | 9 min 55 s | ten minutes | `bash .ci/run` |

`make accept` counts RTL errors in steady tracking only, from the 16th frame
after the first frame delivered in SUP_TRACK (see `doc/verification.rst`).
The earlier figure of 1.26 dB counted from the first frames after tracking
started and was taken before the AGC tracking gear. DP-QPSK loss, fade recovery and cold acquisition at the other
rates have not been run. The full list of what is missing is in
`doc/known_issues.rst`.
