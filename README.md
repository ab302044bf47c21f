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
- Gardner timing recovery with a 9-tap anti-alias filter chosen by the
  samples-per-symbol band, cubic Farrow interpolators, a lossless repacker
  and holdover from a long-window frequency (`nsy_tr`).
- 2x2 butterfly equalizer with 7 T/2-spaced taps, CMA, DD-LMS, a DP-BPSK
  separation term and a degenerate-convergence detector (`nsy_eq`).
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
make lint elab test formal mutants
```

`bash .ci/run` installs what the checks need and runs the same five targets,
with lint, elab and formal beside the tests and the mutants, which start as
soon as the tests end.
The checks use Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys with Yices, g++ and Python 3 with NumPy and SciPy.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and on the ASAP7 macro build, and `verible-verilog-format --verify` on every RTL file |
| `make elab` | Yosys elaboration of `nsy_top`, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit, model-comparison and top-level test, in parallel, the shared builds first and the other targets by decreasing processor time in `dv/scripts/test_times.txt`. A target listed in `dv/known_failing.txt` may fail only the checks that its entry names |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, for the units listed in `dv/mutants/enabled.txt`, each killed only by a failed check or a failed assertion |
| `make formal` | SymbiYosys proofs of the repacker, the frame flywheel and the phase unwrap |
| `make cover` | line and cover-point coverage of every target of `make test`, toggle coverage of the unit tests and model comparisons, one report in `build/cover/report.txt` (not run in CI) |
| `make prove-mutants` | equivalence proofs of the mutants in `dv/mutants/equivalent.txt` (not run in CI) |
| `make accept` | acceptances 1 to 3, the losses against SciPy theory; `ACCEPT_ONLY=sp-bpsk`, `dp-qpsk`, `fade` or `acquire` runs one part, `ACCEPT_EQ=cma` selects CMA equalizer tracking instead of the reset DD-LMS (not run in CI) |
| `make eq-stage-snr` | the SNR of the `nsy_eq` input and output in `test-top-chain-cma`, beside the NumPy receiver on the same converter codes (not run in CI) |
| `make accept-budget` | the loss budget of acceptance 1, the model chain with one stage at a time in floating point (not run in CI) |
| `make synth DESIGN=nsy_tr` | OpenROAD flow synthesis of one unit on ASAP7, then the worst setup paths of its clock group; a failed timing run fails the target (not run in CI) |
| `make pnr DESIGN=nsy_tr` | OpenROAD flow to a routed unit on ASAP7, then `make pnr-report` (not run in CI) |
| `make pnr-report DESIGN=nsy_csr` | setup, hold, recovery and removal slack per corner, area, utilization, DRC and antenna counts of a routed unit, as a table; fails on any negative slack, router DRC or antenna violation (not run in CI) |
| `make test-csr-netlist` | the csr testbench on the synthesized `nsy_csr` netlist, in Icarus on the ASAP7 cell models from X and in Verilator from random initial values (not run in CI) |

## Measured results

Only results that were measured are listed, each with the make target that
measured it. Targets are those of the requirements.

| Result | Value | Target | Make target |
|---|---|---|---|
| SP-BPSK implementation loss at BER 1e-3, 2.5 GBaud, +50 ppm, carrier Rs/8, 300 kHz per laser, random polarization, counted in steady tracking, reset equalizer tracking (DD-LMS after the settle wait) | 0.21 dB on revision d85d7aa (met, at least 110 errors per point; 0.22 dB on bd12ecd) | at most 1.0 dB | `make accept ACCEPT_ONLY=sp-bpsk` |
| Same, CMA equalizer tracking (`EQ.DD_LMS` clear) | 0.20 dB on revision bd12ecd (met, at least 111 errors per point), not run again on d85d7aa | at most 1.0 dB | `make accept ACCEPT_ONLY=sp-bpsk ACCEPT_EQ=cma` |
| Same conditions, NumPy floating-point receiver | 0.26 dB, run again on revision d85d7aa | | `make accept ACCEPT_ONLY=sp-bpsk` |
| DP-QPSK implementation loss at BER 1e-3, same conditions, carrier Rs/16, reset equalizer tracking | 0.67 dB on revision d85d7aa (met, at least 109 errors per point; 0.69 dB on bd12ecd) | at most 1.5 dB | `make accept ACCEPT_ONLY=dp-qpsk` |
| Fade recovery (acceptance 2), 10 dB fades from 3 dB above the RTL's BER 1e-3 point at 2.5 GBaud | On revision d85d7aa from Es/N0 10.00 dB (BER 1e-3 point 7.00 dB measured in the same run, 0.21 dB from theory): 20 µs: 512 symbols, BER 0; 200 µs: 512 symbols, BER 8.1e-5; no frame misaligned (both met) | BER below 1e-2 within 8,192 symbols plus one pilot interval | `make accept ACCEPT_ONLY=fade`, with its BER 1e-3 point measured in the same run |
| Fade marking at D = 64 (28.125 MBaud, 3,375 Hz per laser, `SUP_FADE` 0x2000B000), one 10 dB fade of 500 symbols at Es/N0 11 dB | 54 of 54 `nsy_fsy` output beats from the detection latency to the fade end marked, none outside; BER 3.3e-4 from the decisions due after the fade | | `make test-top-fade-slow` |
| Unlock window against the channel, VV flag, lock and unlock dwells of 4 ticks, 2.5 GBaud, carrier offset of Rs/16 over 256 symbols in tracking | window from -9.8 to +262.5 symbols of the burst, zero LLRs from +2.3 symbols of its onset to +2.0 symbols of its end (bound 24.7) | | `make test-top-unlock-align` |
| Same at the reset dwells (16 and 64 ticks), burst of 640 symbols | window from -9.8 to +640.2 symbols of the burst, zero LLRs from 314.2 symbols after its onset (286 to 314 computed, bound 24.7) | | `make test-top-unlock-dwell` |
| Cold acquisition, first good frame (acceptance 3), SP-BPSK, linewidth of acceptance 1 scaled to the symbol rate, ±50 ppm and ±Rs/5 in all four sign pairs at each of the nine rate points | met in 36 of 36 runs on revision d85d7aa (10,618 to 18,048 symbols) | two frame periods plus 65,536 symbols | `make accept ACCEPT_ONLY=acquire` (its corner run) |
| Same at 2 x 300 kHz at every rate, signs alternating | met on revision d85d7aa at the seven points from 3.6 GBaud to 200 MBaud (11,740 to 18,048 symbols); missed at 60 MBaud (D = 32) and 28.125 MBaud (D = 64), laser phase noise | two frame periods plus 65,536 symbols | `make test-top-range-acquire`, the second run of `make accept ACCEPT_ONLY=acquire` |
| Carrier frequency loop latency, window close to the first corrected beat | 23 beats at W = 8, 32 and 64 | at most 24 | `make test-cfe-latency` |
| Decision-directed LMS loop latency | 9 beats, 10 in DP-BPSK | at most 24 | `make test-eq` |
| AGC loop latency, 12 dB power step to the first gain change | 7 beats | at most 24 | `make test-ain` |
| AGC gain ripple in the tracking gear, peak to peak over 1,000 beats of noise | 4.5 % (27.6 % in the acquisition gear) | | `make test-ain` |
| Front-NCO handover under lock, ramp of 1e-6 cycles per symbol squared at 2.5 GBaud | 96 steps, each at most Rs/256 and marked, none in the fade, report within 12.7 MHz of the carrier (11.2 MHz with the anti-alias filter of `nsy_tr`, where the test fails its frame rule after lock, see the known issues) | steps of at most Rs/256 | `make test-top-nco-handover` |
| Slip-gate drops at 3.6 GBaud, +50 ppm | 4 in 90,004 converter beats, mean spacing 20,003 beats | about one per 20,000 beats | `make test-top-range-slip-fast` |
| Slip-gate drops at 3.6 GBaud, -50 ppm | none | none | `make test-top-range-slip-slow` |
| Halfband passband loss and stopband rejection | 0.005 dB, 51.4 dB | | `make test-ddc` |
| Frame numbering through a holdover expiry, 30 µs complete loss with `holdover_max` of 2,000 ticks (4.4 µs), F = 1,024 | frames 12 to 121 delivered once and in order, 219 of 219 codewords of the loss erased, 0 errors in 4,073 LLRs after reacquisition | numbering continuous | `make test-top-holdover-expiry` |
| Coast through a restart that keeps the frame count, DP-QPSK at the reset `N_cw` of 16,384, F = 65,536, pilots at 64, 15 µs complete loss, `m_axis_tready` high | no codeword dropped at 2.5 and 3.6 GBaud (`LLR_DROP_COUNT` 0), frames 2 to 11 and 2 to 10 delivered once and in order (5c1cb0a) | no drop with `m_axis_tready` high | `make test-top-outage-dp-qpsk-reset-ncw`, `make test-top-outage-dp-qpsk-reset-ncw-fast` |
| First good frame after a holdover expiry in a 50 µs complete loss, DP-QPSK at 2.5 GBaud, sweep of the restart on noise | 28,394 and 18,283 symbols after the signal's return, seeds 1 and 3 (5c1cb0a) | two frame periods plus 65,536 symbols (68,844) | `make test-top-return-false-lock` |
| Same in DP-BPSK at 3.6 GBaud, rows of `nsy_eq` three symbols apart after the reacquisition | 34,480 and 31,824 symbols with both streams in order, seeds 41 and 60; missed with seed 44, whose rows come back four symbols apart and whose streams stay erased (5c1cb0a) | two frame periods plus 65,536 symbols (67,838) | `make test-top-return-dp-pair` |
| Timing holdover drift over 200 µs at +50 ppm, noise-free | -0.001 symbol | a quarter symbol | `make test-tr` |
| Frame stamps at D = 64 (28.125 MBaud, 3,375 Hz per laser) against the channel | -0.014 to +0.004 symbols, every stamp equal to the model stamp | a quarter symbol | `make test-top-stamp-d64-narrow` |
| Repacker lossless and in order at 4 lanes | proved, k-induction depth 8 | | `make formal` |
| Frame flywheel advances once per frame length, any signal, F from 1,024 to 262,144 | proved, k-induction depth 6 | | `make formal` |
| Unwrapped phase moves less than π/M between beats unless flagged, M = 2 and 4 | proved, k-induction depth 4 | | `make formal` |
| `make formal` run time, three proofs | about 10 s | | `make formal` in `bash .ci/run` |
| Line and branch coverage per unit, every unit, model-comparison and top-level test, with the exclusions of `dv/cover/exclude.txt` | 94.5 % (`nsy_ddc`) to 100 % (`nsy_csr`), every cover point hit; toggle 71.3 % (`nsy_sup`) to 99.5 % (`nsy_eq`) from the unit tests and model comparisons only; taken on a376333 of this release before the `nsy_fsy` changes, not run again as a whole. The unit tests, model comparisons and `test-top-slip-in-fade` alone on 9e1d651, with the returning arms counted: 95.4 % (`nsy_ddc`) to 100 % | 90 % | `make cover` (run in four parts of `dv/cover/run_cover.py`, merged) |
| Combined power at α = 0.5, φ = 0° to 180°, against ideal MRC | within 0.000 dB | 0.25 dB | `make test-pol` |
| Tests | 103 of 109 targets pass and 6 are listed known failures, each failing only the checks of its entry (5c1cb0a) | | `make test` in `bash .ci/run` |
| Mutants killed | 39 of 39 run, 53 rows (5c1cb0a). M04, M17, M19, M25, M26, M31, M33, M43, M45, M51, M53, M56 and M57 proved equivalent (M25, M31, M33, M45, M51 and M56 on d7aa857, the others on 29d5d01 and 9c4ac14 with the same modules), M54 waived | at most two waived | `make mutants` in `bash .ci/run`, `make prove-mutants` |
| `bash .ci/run` wall time (lint, elab, test, formal, mutants) on 8 cores, clean clone, empty home folder | 7 min 42 s measured on d85d7aa with a layout and unit syntheses running beside it: make test 222 s, make mutants 224 s | ten minutes | `bash .ci/run` |
| Unit synthesis on ASAP7, slow corner, before placement | With the constraints of this release and at its RTL: `nsy_sup` +27.3 ps (b7d9f03), `nsy_ain` +292.8 ps and `nsy_csr` +577.2 ps (703208f), `nsy_fsy` +389.5 ps (5c1cb0a), `nsy_llr` +155.9 ps (7be19bc). Earlier, without driving cells, loads and reset timing, at RTL that has changed since: `nsy_pol` +98.2 ps and `nsy_cfe` +118.2 ps (bd12ecd). The anti-alias filter alone misses its output port budget by 161.6 ps (130,506 cells). `nsy_ddc`, `nsy_tr` and `nsy_cpe` not synthesized since their last change, `nsy_eq` not finished, its stream map `nsy_eq_map` alone +649.5 ps (82a6dd4) | 2,222 ps | `make synth DESIGN=<unit>` |
| Layout on ASAP7, routed, slow and fast corners | `nsy_sup` (RTL of this release, b7d9f03): setup +3.5 ps (slow) and +830.1 ps (fast), hold +40.0 ps and +12.4 ps, recovery +1,280.3 ps and +1,742.1 ps, removal +117.0 ps and +69.6 ps, 0 DRC, 0 antenna, gate passed; `nsy_csr` stops in clock tree synthesis at the hold buffer limit (-275.1 ps after repair) in every layout tried (bd12ecd, not run again with the constraints of this release); larger units not laid out for memory | every net routed, no router DRC violation, no negative setup or hold slack at either corner | `make pnr DESIGN=nsy_sup`, `make pnr DESIGN=nsy_csr` |

The synthesis figures per unit, with the RTL revision each was taken from,
are in the implementation chapter of `doc/`. `make accept` counts RTL errors
in steady tracking only, from the 16th frame after the first frame delivered
in SUP_TRACK (see `doc/verification.rst`). Failing tests, missing features and
missed targets are listed in `doc/known_issues.rst`.
