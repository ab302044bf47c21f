Design review
=============

The architecture was reviewed before design work by reviewers who worked
concrete cases through it. Each row below is a fault they could show, the
fix now in the design, and the test or run that covers it. Where a row says
"not yet run", the test is planned but has not been run on the design.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - SP-BPSK with α = 0.5 and φ = 90°. Taking φ as the angle of X·Y*
       gives Z = [α + (1 - α)e^(j2φ)]s, which is zero.
     - high
     - φ is the angle of Σ Y·X*, and Z = √α·X + √(1 - α)·e^(-jφ)·Y.
     - ``test-pol`` and ``cmp-pol`` combiner cases at α = 0.5 and φ = 0°,
       45°, 90° and 180°, and α near 0 and 1. Both pass.
   * - 2
     - DP-QPSK with a random polarization state. CMA converges with stream X
       carrying polarization Y in about half the runs, or with the outputs a
       symbol apart, and pilots are then checked against the wrong stream.
     - high
     - ``nsy_eq`` owns a stream map (exchange and up to two symbols of
       delay), set by ``nsy_fsy`` from the pattern A and B positions on a beat
       boundary. ``nsy_cpe`` marks the streams unresolved after a change.
     - ``test-eq`` convergence with a crossed pairing and ``cmp-fsy`` swap,
       offset and degenerate cases pass at unit level. The top-level DP-QPSK
       runs are not yet run.
   * - 3
     - 2.5 GBaud, +50 ppm, 200 µs fade. A held instantaneous timing
       integrator is 1 to 5 ppm off, which drifts 0.5 to 2.6 symbols, so the
       loop relocks a symbol away.
     - high
     - Holdover loads a long-window frequency (NCO advance over 2^17 symbols)
       from before the fade onset. Loop gains gear-shift after lock. With
       pilots on, ``nsy_fsy`` checks pilot alignment at ±1 symbol after a
       fade.
     - ``test-tr`` holdover over 200 µs at +50 ppm measured -0.001 symbol of
       drift on a noise-free signal. Acceptance 2 at 200 µs is not yet run.
   * - 4
     - SP-BPSK at the BER 1e-3 point with pilots on. A single wrong pilot
       rotates the whole next interval and doubles the BER.
     - medium
     - In tracking, a slip needs a combined decision over at least four
       pilots. A single pilot decides only in the unresolved state.
     - Loss at pilot spacings 16 and 4,096, and a forced cycle slip (not yet
       run, pilot-aided correction is not built).
   * - 5
     - DP-QPSK, N_cw = 16,384, tready held high. Reserving a whole codeword
       on admission needs an empty FIFO, so every second codeword is dropped.
     - high
     - Store and forward with rewind. A codeword is published at its last
       beat, and a FIFO that fills first rewinds the write pointer and counts
       a drop. A short skid lets maximum-size codewords run back to back.
     - ``test-llr`` and ``cmp-llr``: N_cw = 16,384 at 32 LLRs per clock with
       tready high gives zero drops, and a stall longer than the FIFO drops
       whole codewords that are counted. Both pass.
   * - 6
     - 20 µs fade at 2.5 GBaud. The fade decision comes 12 to 20 beats late,
       so about 100 faded symbols are neither erased nor held.
     - medium
     - Onset and end are reported as converter-beat tags. Units apply the
       fade by tag, and the AGC and the combiner restore their state from
       before the onset.
     - ``test-ain`` and ``test-pol`` restore cases and ``test-sup`` onset
       and end tags pass. The fade-edge test at the top is not yet run.
   * - 7
     - D = 64, QPSK, front NCO moved by Rs/32 under lock. The compensation
       landed on the wrong symbol and ignored the halfband delay, leaving a
       phase step of up to 1.37 rad.
     - medium
     - Under lock the front NCO moves only in steps of at most Rs/256, each
       compensated through ``marker``. Larger moves only during acquisition.
     - ``test-cfe`` and ``cmp-cfe`` track a Doppler ramp through zero at unit
       level. The D = 64 run with front-NCO hand-offs is not yet run.
   * - 8
     - The DD-LMS loop through the equalizer, the carrier derotation and the
       Viterbi-Viterbi estimator of the same symbol counted 27 to 33 cycles.
     - high
     - The phase estimator sits outside the loop. DD-LMS uses the newest
       causal phase that fits within 24 beats, whose age is specified.
     - Each unit chapter states its loop latencies. ``test-tr`` measures the
       20-beat Gardner loop and ``test-eq`` the 9-beat CMA loop. The other
       loops have no step-response test yet.
   * - 9
     - D = 64. A time log indexed by converter beat must cover about 8,400
       clocks of latency, 0.5 to 1 Mbit.
     - medium
     - The log is indexed by DDC-output beat, 256 × 64 bits behind
       ``nsy_ram``.
     - ``test-sup`` checks stamps from the time log against an independent
       expectation. The D = 1 and D = 64 runs against the emulator are not
       yet run.
   * - 10
     - F = 262,144. Search, verify and then deliver takes three frame
       periods, over the budget of two plus 65,536 symbols.
     - medium
     - The first detected frame is delivered at once, marked tentative until
       verified. Acquisition symbols are allotted per stage.
     - ``test-fsy`` checks the tentative first frame at F = 1,024, 1,027 and
       262,144. Acceptance 3 is not yet run.
   * - 11
     - The acceptance matrix at 28.125 MBaud needs about 15 M clocks, far
       over a ten-minute CI run.
     - medium
     - CI runs a short subset, and the full matrix has its own make target.
     - CI timing recorded in the README.
   * - 12
     - 3.6 GBaud at +50 ppm needs 8.0004 symbols per clock against a
       capacity of 8, while the repacker may lose no symbol.
     - noted
     - The repacker stays lossless. A slip gate ahead of it drops whole
       8-symbol beats at the high-water mark and flags them, and later units
       erase and count them.
     - ``make formal-tr`` proves the repacker lossless and in order at 4
       lanes (k-induction, depth 8), outside CI. ``test-tr`` slip cases pass.
       Acceptance 3 at 3.6 GBaud is not yet run.

Second review
-------------

A second reading of the plan against the requirements gave the cases below.
Nothing was run for them at the time. Each row says how the design now
stands.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 13
     - DP-BPSK with a unitary polarization state that mixes the streams as
       (x + jy)/√2 and (x - jy)/√2. Both outputs already have constant
       modulus, so CMA does not move, and the squared signals have zero
       mean, so neither carrier estimator finds a tone.
     - high
     - A separation step before carrier lock that forces real outputs, as
       the ``nsy_eq`` chapter states. Not built yet.
     - DP-BPSK mixed-state case in the ``nsy_eq`` test plan (not yet run).
   * - 14
     - SP-BPSK at 28.125 MBaud, 3 dB above the BER 1e-3 point. A 10 dB fade
       moves the converter-rate power by 1.6 %, below the spread of a short
       measurement, so the fade is never detected.
     - high
     - ``nsy_ddc`` reports the power of every decimated output beat, and
       ``nsy_sup`` detects fades on it with its window counted in DDC-output
       beats. The gain and combiner histories cover the longer decision time.
     - ``test-sup`` fade onset and end by tag, ``test-ain`` and ``test-pol``
       fade restore cases. The 28.125 MBaud fade run is not yet run.
   * - 15
     - QPSK with F = 4,096 and P = 4,096. On cold start the preamble is
       known only after its last symbol, when the only pilot of the frame has
       already passed the pilot stage, so the first frame stays unresolved.
     - medium
     - ``nsy_fsy`` holds symbols in a short delay line until its preamble
       decision, corrects the quadrant and stream map there from symbol 64
       on, and hands the correction to ``nsy_cpe`` and ``nsy_eq`` on a marked
       beat.
     - ``cmp-fsy`` cold-start cases with the pilot at position 64, and
       ``test-fsy`` tentative first frame.
   * - 16
     - SP-BPSK at BER 1e-3 with all signal in Y. Noise in the power
       accumulators makes the plain ratio estimate α = 0.27, which costs
       1.39 dB and keeps min(α, 1 - α) above any useful freeze threshold.
     - high
     - α = (1 + D/√(D² + 4C²))/2 with D = Σ|X|² - Σ|Y|² and C = |Σ Y·X*|,
       through the existing tables.
     - ``test-pol`` noise-bias case (α = 0.00015 measured) and ``cmp-pol``.
   * - 17
     - BPSK at 2.5 GBaud, F = 262,144, a 0.8 ms fade. The frame position is
       stepped by one symbol after the fade, and LLRs cut by count shift by
       one place for the rest of the frame.
     - medium
     - ``nsy_llr`` places LLRs by frame position, inserts zero LLRs for
       skipped payload positions, discards repeated ones and completes a
       shortened frame's last codeword with erasures.
     - ``test-llr`` position steps and slip, and ``cmp-llr``.

Equalizer decision-directed LMS
-------------------------------

The ``nsy_eq`` chapter for decision-directed LMS, the SNR-scaled step and the
tap window was reviewed before its RTL was merged. The rows are numbered E1
onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - E1
     - DP-QPSK at 9.8 dB and SP-BPSK at 6.8 dB, 2.5 GBaud, 2 x 300 kHz. The
       decision phase took the ``nsy_cpe`` causal estimate, whose newest symbol
       is about 260 symbols old, so 11 % (QPSK) and 2.5 % (BPSK) of the
       decisions were wrong and the tangential error dominated the update.
     - high
     - Each row keeps a residual phase that follows its own decisions, a
       second-order tracker with a 4-beat loop. The causal estimate only sets
       its starting value outside the DD setting, and the tracker settles
       alone over the first 64 DD windows.
     - ``test-eq`` ``dd_linewidth`` at the acceptance linewidth (DD 8 and
       CMA 7 decision errors of 48,000, within the stated tolerance), and
       ``dd_converge``. The chain test with DD-LMS is still worse than CMA
       tracking, so ``dd_lms`` resets to CMA tracking (known issue).
   * - E2
     - The common phase of the taps rotates the output, ``nsy_cpe`` returns
       that rotation 33 windows later, and the DD error closes a 42-beat loop
       on the common tap phase that is unstable above a gain of 0.072,
       inside the allowed steps.
     - medium
     - The causal estimate no longer enters the decision phase in the DD
       setting, so that path is gone. The chapter states the remaining
       tracker loop (4 beats) and the root estimate s >= 3 for the tangential
       mode.
     - Not tested at the step limit. ``dd_latency`` measures the 9-beat tap
       loop from a step.
   * - E3
     - With the 5-beat ``nsy_cfe`` schedule, cfe pulse j-15 and cpe pulse
       j-33 had left the 3- and 4-entry histories when looked up, so no DD
       update was ever made.
     - high
     - Both histories keep 8 pulses, which covers the 9-beat and the 5-beat
       schedule at every beat rate. The lookup ages stay at 15 and 33 beats.
     - ``test-eq`` ``track``, ``dd_hold`` and ``tap_window`` send the pulses
       up to 4 beats early. A top-level check that ``dd_active`` rises after
       ``SUP_FRAME`` is not written.
   * - E4
     - A load requested in the cycle of a flush had no stated outcome.
     - noted
     - The load is ignored, stated in the chapter and in
       ``doc/interface.rst``.
     - ``test-eq`` ``tap_window`` requests a load in a flush cycle.
