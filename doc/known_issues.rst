Known issues
============

Each line names a missing feature, a failing test or a missed target, with
the reason. Tests listed here still run in ``make test`` and are reported as
known failures. The make targets among them are kept, with the same reasons,
in ``dv/known_failing.txt``.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - SP-BPSK implementation loss 1.26 dB against the target of 1.0 dB
       (``make accept``)
     - The floating-point chain reaches 0.26 dB. Model runs attribute about
       0.25 dB to AGC gain ripple while tracking, 0.37 dB to the lack of a
       filter ahead of the T/2 resampling at D = 1, and 0.3 dB to the 7-tap
       CMA equalizer against a long least-squares filter. The RTL points
       below 8 dB are also cut short at 100 errors by the first frames after
       tracking starts.
   * - ``test-top-chain`` sees decision errors at Es/N0 = 12 dB
     - With the reset carrier tracking gains the first acquisition keeps
       frame lock, but 28,512 of 57,286 decisions are wrong (115 to 149 of
       256 per codeword from the third frame on) and one frame delivers a
       single codeword. The second acquisition, after the reset in traffic,
       has no errors in 55,466 decisions. With tracking gains equal to the
       acquisition gains the counts are 513 in 67,134 and 103 in 67,777,
       almost all in the first frames after lock. The test requires zero.
   * - Surviving mutants M02, M19, M25, M26 and M31 (``make mutants``)
     - M02 needs a repacker fill pattern that no test reaches yet. The other
       four are argued equivalent by hand but not yet proved with eqy. M04 and
       M17 are waived as equivalent in ``dv/mutants/waived.txt``.
   * - Fades at the requirement's 200 µs, other decimations and 3.6 GBaud
       are not run in CI at the top
     - ``test-top-fade-long`` (200 µs) and ``test-top-fade-slow`` (D = 64)
       run outside CI. Acceptance 3 has no run yet.
   * - Carrier tracking gains at reset
     - With ``CFE.KF_TRK`` 4 and ``KR_TRK`` 9, about half the decisions of
       ``test-top-chain`` in SUP_TRACK are wrong. With both set to the
       acquisition gains (2 and 6) it tracks. The feature tests use the
       acquisition gains for this reason.
   * - ``test-top-fade`` and ``test-top-fade-pilot``
     - At Es/N0 11 dB the 10 dB fade is mostly not marked (13,307 of the
       13,995 LLRs inside it that were delivered before the numbering broke
       are not zero), carrier lock is lost in it, 35 codewords match no
       transmitted bits and frame numbers restart from 1. The specification
       wants the fade erased, numbering kept and BER below 1e-2 after 8,192
       symbols plus one pilot interval. At 14 dB (``NSY_CHAIN_ESN0_DB=14``)
       both fades are ridden through with numbering kept, and the one failure
       left is a run of zero LLRs about 425 symbols before the second fade.
   * - ``test-top-jump-bpsk-pi``
     - A phase jump of π in tracking is not corrected from the pilots (BER
       0.14 from four pilots after it, up to the next preamble) and
       ``CPE_SLIP_COUNT`` does not count it, because pilot-aided correction in
       ``nsy_cpe`` is not built.
   * - ``test-top-jump-qpsk-half-pi`` and ``test-top-jump-qpsk-pi``
     - SP-QPSK at Es/N0 12 dB already delivers whole codewords inverted in
       tracking before the jump (BER 0.5, 37 codewords match neither the bits
       nor their inverse), and the jump is not corrected from the pilots.
   * - ``test-top-dp-qpsk``, ``test-top-dp-swap``
     - DP-QPSK in tracking has a BER of 0.2 with a rotating random
       polarization and 1.4·10^-3 with swapped streams, against a bound of
       10^-3 from the 1.5 dB loss target, with codewords that match no
       transmitted bits.
   * - ``test-top-dp-bpsk-mixed``
     - DP-BPSK in the unitary state (x + jy)/√2, (x - jy)/√2 never reaches
       SUP_TRACK in 120,000 cycles, because the separation step is not built.
   * - ``test-top-dp-offset``
     - DP-QPSK with Y one symbol after X never reaches SUP_TRACK in 120,000
       cycles. The specification wants the offset resolved from patterns A
       and B.
   * - ``test-top-fade-slow`` (outside CI)
     - SP-BPSK at 28.125 MBaud (D = 64) reaches SUP_TRACK after about
       140,000 cycles, but its codewords match no transmitted frame and lock
       is lost, so no frame is aligned within 600,000 cycles and the fade is
       never placed on a tracking receiver.
   * - ``test-top-fade-long`` (outside CI)
     - As ``test-top-fade`` with fades of 200 µs: the 10 dB fade is only
       partly marked, lock is lost and frame numbers restart.
   * - ``test-top-noisy-pilot`` passes without exercising its rule
     - The pilots have no effect in ``nsy_cpe`` yet, so an inverted pilot
       cannot rotate an interval. The test will bite once pilot-aided
       correction is built.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - DP-BPSK separation step and degenerate detection in ``nsy_eq``
     - A unitary polarization state can leave both CMA outputs mixed with
       constant modulus. The separation rule is stated in the ``nsy_eq``
       chapter and the mixed-state and degenerate cases are in its test plan,
       not run. Degenerate convergence is still caught only by ``nsy_fsy`` and
       the ``ortho`` reload from ``nsy_sup``.
   * - Pilot-aided ambiguity and cycle-slip correction in ``nsy_cpe``
     - The final stage knows pilot positions from ``nsy_fsy`` but corrects
       only from the preamble hand-over.
   * - Slip deferral out of the preamble
     - ``nsy_tr`` has no frame position. The rule is stated in its chapter.
   * - Equalizer tap window in ``nsy_csr``
     - Its address range is reserved and returns ``pslverr``.
   * - Capture taps in the symbol domain
     - The capture SRAM taps the sample-domain beats of ``nsy_ain``,
       ``nsy_ddc``, ``nsy_pol`` and ``nsy_tr`` only. It has no tap after
       ``nsy_eq``.
   * - Erased-frame and erased-symbol counts of ``nsy_llr``
     - ``llr_sts_t.erased_frame_count`` and ``erased_symbol_count`` are driven
       as zero, so ``STAT_ERASED_FRAMES`` and ``STAT_ERASED_SYMBOLS`` read zero.
       ``nsy_llr`` is to drive them as running counts from reset.
   * - Coverage and mutation of every unit in one CI stage, and formal proofs
       in CI
     - ``make formal-tr`` proves the repacker but runs outside CI. Coverage is
       not measured.

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Capacity at 3.6 GBaud with a fast transmitter clock
     - The chain carries at most 8 symbols per clock. Above that rate the
       slip gate of ``nsy_tr`` erases 8 symbols at a time (about 5·10^-5 of
       the symbols at +50 ppm). This is a limit of the architecture.
   * - Area well over the estimate
     - Module synthesis puts ``nsy_eq`` at about 0.95 million cells and the 68
       interpolator rails of ``nsy_tr`` at 350,000 to 410,000, against an
       estimate of 450,000 to 600,000 for the whole block. The full design has
       not been synthesized.
   * - Timing on ASAP7 only checked per module
     - ``nsy_eq``, ``nsy_tr``, ``nsy_sup`` and ``nsy_csr`` submodules met
       2,222 ps at the slow corner before placement. ``nsy_fsy`` and
       ``nsy_llr`` were only estimated in logic levels. ``make synth`` and
       ``make pnr`` have not been run.
   * - A codeword cut by a slip at a frame end
     - It is discarded as leftover instead of being completed with erasures,
       because ``nsy_llr`` does not know the frame length.
   * - Model comparison at the top takes nsy_sup and nsy_csr outputs from the
       design
     - There is no bit-accurate model of nsy_sup and nsy_csr yet.
   * - Equalizer tracking uses CMA by default
     - DD-LMS is built and selected by ``EQ.DD_LMS``, which resets to 0 (CMA
       tracking). In ``test-top-chain`` runs with DD-LMS as the tracking
       setting it made 5 to 34 decision errors after lock against 1 with CMA
       tracking, mostly right after the handover, and with the gear-shifted
       carrier gains it once drifted in frequency together with ``nsy_cfe``
       (9,600 errors against 0). Only unit tests (``test-eq``) run DD-LMS.
   * - DD-LMS phase references are old
     - The extrapolated ``nsy_cfe`` phase is 15 beats old and the ``nsy_cpe``
       estimate that starts the residual phase tracker 33 beats, also with the
       5-beat ``nsy_cfe`` schedule, which would allow 11 and 29. The stability
       of the tangential mode below a DD step of 3 is a root estimate and is
       not tested.
   * - A DP stream-map change is not signalled to ``nsy_cpe``
     - Its per-stream quadrant and unwrap state stay with the old stream
       until the next hand-over from ``nsy_fsy``.
   * - Tunables applied at a frame start are tested only at ``nsy_csr``
     - ``FRAME_LEN``, ``PILOT``, ``LLR_NCW`` and the estimator windows now
       change under frame lock. Whether ``nsy_fsy``, ``nsy_cpe`` and ``nsy_llr``
       take such a change cleanly at a frame boundary has not been run at the
       top.
   * - Capture SRAM wastes macro area
     - Its 512 x 320 bits map onto nine 2,048 x 39 fakeram tiles, three
       quarters unused, because the wrapper tiles by the macro's full depth.
       Synthesis has not been run with it.
   * - Frame numbering restarts after a holdover expiry
     - The restart flushes ``nsy_fsy``, which numbers the first frame after
       reacquisition 0, so numbers are continuous only through fades within
       ``holdover_max``.
   * - Lock flags held through a fade need a long enough ``unlock_dwell``
     - A flag selected by ``loss_mask`` still sees faded status for the
       pipeline latency after the end decision. The reset dwell of 64 ticks
       has not been compared with the latency to ``nsy_cpe`` at every
       decimation.
   * - Repeated RTL
     - ``nsy_cfe_cordic`` and ``nsy_cpe_cordic`` are the same vectoring CORDIC
       at two widths, and the quarter-wave sine table of ``nsy_ddc`` repeats the
       one in ``nsy_sincos``. Each pair should become one parameterized module
       or one table.
   * - ``nsy_cpe`` RAMs waste register-file area
     - Three 32-deep memories map onto 30 tiles of 128 x 64, three quarters
       unused, because the wrapper tiles by the macro's full depth.
