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
       boundary. ``nsy_eq`` marks the beat on which its output streams are
       exchanged, and ``nsy_cpe`` keeps the state of each polarization across
       it (rows X1 to X9).
     - ``test-eq`` convergence with a crossed pairing and ``cmp-fsy`` swap,
       offset and degenerate cases pass at unit level. At the top
       ``test-top-dp-bpsk`` passes, and ``test-top-dp-qpsk``,
       ``test-top-dp-swap`` and ``test-top-dp-offset`` run and fail on their
       BER bounds (known issues).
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
       drift on a noise-free signal. At the top, ``test-top-fade-long`` runs
       fades of 200 µs (outside CI), and acceptance 2 (``make accept
       ACCEPT_ONLY=fade``) meets the 20 µs fade and misses the 200 µs fade
       (known issues).
   * - 4
     - SP-BPSK at the BER 1e-3 point with pilots on. A single wrong pilot
       rotates the whole next interval and doubles the BER.
     - medium
     - In tracking, a slip needs a combined decision over at least four
       pilots. A single pilot decides only in the unresolved state.
     - Loss at pilot spacings 16 and 4,096, and a forced cycle slip in
       ``test-top-pilots-16``, ``test-top-pilots-4096``,
       ``test-top-pilots-off`` and ``test-top-jump-bpsk-pi`` (pass) and the
       two QPSK jump tests (fail on SP-QPSK tracking, known issues).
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
     - ``test-ain`` and ``test-pol`` restore cases and ``test-sup`` onset and
       end tags pass. At the top ``test-top-fade`` and ``test-top-fade-pilot``
       pass with every model comparison.
   * - 7
     - D = 64, QPSK, front NCO moved by Rs/32 under lock. The compensation
       landed on the wrong symbol and ignored the halfband delay, leaving a
       phase step of up to 1.37 rad.
     - medium
     - Under lock the front NCO moves only in steps of at most Rs/256, each
       compensated through ``marker``. Larger moves only during acquisition.
     - ``test-cfe`` and ``cmp-cfe`` track a Doppler ramp through zero at unit
       level. At the top ``test-top-doppler`` passes at 2.5 GBaud, and
       ``test-top-range-doppler`` at D = 64 (outside CI) fails on laser phase
       noise. Front-NCO hand-offs under lock are not built.
   * - 8
     - The DD-LMS loop through the equalizer, the carrier derotation and the
       Viterbi-Viterbi estimator of the same symbol counted 27 to 33 cycles.
     - high
     - The phase estimator sits outside the loop. DD-LMS uses the newest
       causal phase that fits within 24 beats, whose age is specified.
     - Each unit chapter states its loop latencies. ``test-tr`` measures the
       20-beat Gardner loop and ``test-eq`` the 9-beat CMA loop.
       ``test-cfe-latency`` measures the 23-beat ``nsy_cfe`` frequency loop at
       W = 8, 32 and 64, and ``test-cfe-rate-latency`` its rate and holdover
       path, both failing above 24. ``test-ain`` (AGC step response case)
       measures the AGC loop from a 12 dB power step to the first gain change
       and fails above the 7 beats of the ``nsy_ain`` chapter or above 24.
       The other loops have no step-response
       test yet.
   * - 9
     - D = 64. A time log indexed by converter beat must cover about 8,400
       clocks of latency, 0.5 to 1 Mbit.
     - medium
     - The log is indexed by DDC-output beat, 256 × 64 bits behind
       ``nsy_ram``.
     - ``test-sup`` checks stamps from the time log against an independent
       expectation. At the top every stamp of ``test-top-stamp-d1``,
       ``test-top-stamp-d64-narrow`` and both range stamp tests equals the
       stamp that the nsy_fsy model and the testbench's own time log give.
       Against the channel only ``test-top-stamp-d1`` passes every bound. The
       range stamps settle over about eight frames of tracking, the
       receiver's timing at D = 64 in ``test-top-stamp-d64-narrow`` drifts up
       to 0.9 symbols, and ``test-top-stamp-d64`` does not reach tracking
       (known issues).
   * - 10
     - F = 262,144. Search, verify and then deliver takes three frame
       periods, over the budget of two plus 65,536 symbols.
     - medium
     - The first detected frame is delivered at once, marked tentative until
       verified. Acquisition symbols are allotted per stage.
     - ``test-fsy`` checks the tentative first frame at F = 1,024, 1,027 and
       262,144. Acceptance 3 runs in ``test-top-range-acquire`` (outside CI),
       met at seven of nine rate points.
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
     - ``make formal-tr`` proves the repacker lossless and in order at 4 lanes
       (k-induction, depth 8), outside CI. ``test-tr`` slip cases pass. At the
       top ``test-top-range-slip-fast`` and ``-slip-slow`` pass, and
       acceptance 3 at 3.6 GBaud is met in ``test-top-range-acquire``.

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
     - A separation term on the CMA error of each row in DP-BPSK, which
       descends on the lag-one statistic of the squared output, and a
       degenerate detector that reloads the Y row (rows S1 to S12 below).
     - ``test-eq`` ``bpsk_mixed`` and ``degenerate``, and
       ``test-top-dp-bpsk-mixed``.
   * - 14
     - SP-BPSK at 28.125 MBaud, 3 dB above the BER 1e-3 point. A 10 dB fade
       moves the converter-rate power by 1.6 %, below the spread of a short
       measurement, so the fade is never detected.
     - high
     - ``nsy_ddc`` reports the power of every decimated output beat, and
       ``nsy_sup`` detects fades on it with its window counted in DDC-output
       beats. The gain and combiner histories cover the longer decision time.
     - ``test-sup`` fade onset and end by tag, ``test-ain`` and ``test-pol``
       fade restore cases. At 28.125 MBaud ``test-top-fade-slow`` (outside CI)
       detects the fade but leaves 13 of 53 faded beats unmarked (known
       issues).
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
     - α = (1 + D/√(D² + 4C²))/2 with D = Σ|X|² - Σ|Y|² and C = \|Σ Y·X*\|,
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
     - ``test-llr`` position steps and slip, and ``cmp-llr``. At the top
       ``test-top-fade``, ``test-top-fade-pilot`` and
       ``test-top-slip-in-fade`` check continuous frame numbers with no frame
       dropped.

Supervisor and register review
------------------------------

The gear shifting, fade outcomes and statistics of nsy_sup, and the tunable
shadows, snapshot and capture of nsy_csr, were reviewed from their chapters.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A 200 µs fade at D = 1, then a second fade 8,193 to 16,383 converter
       beats after ``finish``. The reopened window keeps an ``onset`` more
       than 32,768 beats old, so no unit marks the new fade.
     - high
     - ``onset`` is moved forward while ``active`` is set, whether or not
       ``ended`` is, so it stays inside the tag range while the ended window
       is held.
     - ``test-sup`` reopened long fade.
   * - 2
     - ``frame_start`` and ``cpe.slip`` are held for a whole beat, up to 128
       clocks at 28.125 MBaud. Counting them per clock gave up to 128 frames,
       stamps and slips for one event, and a tunable write in such a beat was
       loaded at that same frame start.
     - high
     - Frames, stamps and the tunable load are taken at the rise of
       ``frame_start`` (frame starts are at least 128 beats apart). Phase
       slips are counted from the increase of ``cpe.slip_count``, restarted
       at each flush, and the statistic is named for beats flagged as a slip.
       ``tr.slip`` is already one clock per beat.
     - ``test-sup`` held frame start and statistics with slip counts,
       ``test-csr`` held frame start. No top-level run at 28.125 MBaud yet.
   * - 3
     - 4 samples per symbol, ``LOSS_MASK`` with VV. Faded VV status reaches
       nsy_sup about 100 ticks after the end decision, past ``unlock_dwell``
       of 64, so every fade ends in a loss of lock.
     - medium
     - The lock flags and step timers stay frozen for a guard of 256 ticks
       after each fade.
     - ``test-sup`` frame condition failing for 150 clocks after a fade
       without a loss. No top-level run at 4 samples per symbol yet.
   * - 4
     - An ``LLR_NCW`` change applied at fsy's frame start is taken by nsy_llr
       for the tail of the previous frame, and a codeword is lost.
     - medium
     - ``FRAME_LEN``, ``PILOT`` and ``LLR_NCW`` stay mode registers, changed
       only by a retune, until the units latch them at their own frame
       starts.
     - ``test-csr`` register classes from the table.
   * - 5
     - ``holdover_max`` lowered below the running holdover timer during a
       fade. "Reaches" left open whether it expires at once or never.
     - medium
     - The chapter states expiry when t + 1 is at least ``holdover_max`` and
       saturating timers, which is what the design does.
     - ``test-sup`` holdover expiry with the limit set during a long fade.
   * - 6
     - The snapshot interval was stated from the clock before the previous
       snapshot, which would count one clock twice.
     - noted
     - Restated as from the clock of the previous snapshot to the clock
       before this one.
     - ``test-sup`` statistics model.
   * - 7
     - A step whose flags were set before a fade still advances during the
       fade, against the chapter's sentence.
     - noted
     - The sentence states the exception.
     - Not covered by a directed case.

Carrier loop at 23 beats
------------------------

The ``nsy_cfe`` chapter with the 23-beat loop was reviewed before its RTL was
finished. The rows below are the cases found and how the design now stands.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - DP-QPSK at 2.5 GBaud, Es/N0 12.8 dB, tracking gains, a 200 µs fade
       (1,953 windows). Each holdover window adds the held rate r, whose
       noise (5.8·10^-6 cycles per symbol per window in the loop model)
       walks F by about 1.1·10^-2 cycles per symbol, beyond what
       ``nsy_cpe`` can absorb.
     - high
     - Not fixed. A holdover rate measured over a long baseline (the F
       difference over 1,024 windows with the front steps removed) is the
       intended fix and needs its own review. Listed in the known issues.
     - None yet. A 62,500-beat holdover at 12.8 dB with a rate of 0 and of
       2.5·10^-7 is the planned test.
   * - 19
     - The output latency moved from 9 to 5 beats, while ``nsy_eq`` (phase
       pulse lookup) and ``nsy_fsy`` (``map_lead`` of 48) count 9, so DD-LMS
       would find no phase pulse and a map change would swap 4 beats twice.
     - high
     - The output waits 4 beats after the estimator tap, so the unit latency
       stays 9 beats and the loop stays at 23.
     - ``test-cfe`` zero_offset checks the first output after 10 beats, and
       the checker asserts no output before 9 accepted beats.
   * - 20
     - ``win_log2`` = 2 (W = 4) with the reset gains kf = 2, kr = 6. The
       23-beat delay is nearly six windows and the loop diverges.
     - medium
     - The chapter gives gains per window length (add 5 - ``win_log2`` to kf
       and twice that to kr), which keep the W = 32 behaviour in the loop
       model. The unit does not scale the gains itself.
     - ``dv/cfe/loop_gains.py`` model runs. ``test-cfe-latency`` uses the
       table's gains at W = 8, 32 and 64. No closed-loop RTL run at W = 4.
   * - 21
     - 3.6 GBaud at +50 ppm with a residual of 0.03 cycles per symbol. A beat
       flagged ``slip`` follows 8 dropped symbols, the NCO did not advance
       over them, and the 86° step is read by ``nsy_cpe`` as -4° with a
       wrong quadrant.
     - medium
     - A slipped beat advances the phase by 8 f before its symbols and Θ by
       16 f, and its symbol-0 differential is zero.
     - ``test-cfe`` slip case.
   * - 22
     - The Status section gave c + 23 in its rule and c + 33 in the example,
       so the model and the RTL could disagree for 10 beats per update.
     - medium
     - The example now reads c + 23.
     - ``test-cfe`` offset_qpsk checks ``freq_valid`` and V from output beat
       c + 23.

Carrier phase references
------------------------

The pilot-aided correction of ``nsy_cpe``, the pilot reports and stream
exchange boundary of ``nsy_fsy`` and the slip deferral of ``nsy_tr`` changed
the flows between units and were reviewed the same way before their RTL was
final.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - SP-BPSK, P = 16, F = 1,024, a π slip in a fade that ends 12 beats
       before the preamble end. The first report (pilot at F - 16) resolves
       ``nsy_cpe`` with the right rotation on beat s - 3, and the inverted
       preamble then makes ``nsy_fsy`` rotate its output beats s - 1 to
       s + 7 once more, so 72 payload symbols leave inverted and not erased.
       The same happens with the pilot at 64 at large W, and in tracking at
       P = 4,096.
     - high
     - ``nsy_fsy`` sends no report for a beat starting at frame position
       F - 72 or later or below 56 + W, so no pilot correction can land on
       the beats s - 7 to s + 7 of a preamble hand-over.
     - ``test-fsy`` checks every report against the zone. ``test-cpe-fsy``
       runs the fade ending 10 to 13 beats before the preamble end (and 30,
       and with pilots off) and passes. With the zone removed it shows 68
       inverted payload symbols that are not erased.
   * - C2
     - 3.6 GBaud, +50 ppm, P = 16. A slip drop over a pilot position, or a
       position step Δ across one, leaves the pilot PRBS of ``nsy_fsy`` one
       pilot off for the rest of the frame, and reports with random signs
       make ``nsy_cpe`` rotate the stream about every eight beats.
     - high
     - After a slip advance or a nonzero Δ the pilot bits are not trusted,
       and no report is sent, until the registers reload at the next frame
       wrap or detection.
     - ``test-fsy`` pilot realignment cases (a symbol lost in a fade and a
       step of Δ = -1) require no report from the step to the frame wrap and
       reports again after it. A slip drop over a pilot is not run.
   * - C3
     - DP-QPSK, N = 128, stream exchange at beat B. The last 64 symbols
       before B are estimated on windows half in the other stream (up to
       π/8 off) and are still marked resolved, and the first report after B
       is decided on a mixed window.
     - noted
     - Superseded by the exchange mark (rows X1 to X9). The lanes of
       ``nsy_cpe`` keep one polarization each, so no window spans two
       streams and nothing is erased at B.
     - ``test-cpe`` exchange at N = 128.
   * - C4
     - The preamble zone flag closes a loop through ``nsy_tr``, ``nsy_eq``,
       ``nsy_cfe``, ``nsy_cpe`` and ``nsy_fsy`` of 57 beats, over the 24-cycle
       limit, and no latency table stated it.
     - noted
     - The ``nsy_fsy`` latency table states the loop. It has no gain, and a
       drop in flight shifts the zone by 8 symbols against about 35 of
       margin. It is listed in the known issues against the 24-cycle rule.
     - ``test-fsy`` preamble zone and ``test-gate-defer``.
   * - C5
     - The ``nsy_cpe`` chapter claimed that for a detection at lane 7 the
       preamble starts in beat s - 7. It starts at lane 0 of beat s - 8, so
       the stated double count does not happen.
     - noted
     - Sentence removed.
     - Chapter text only.

Erase control and AGC tracking gear
-----------------------------------

The erase control from ``nsy_sup`` to ``nsy_llr`` and the AGC tracking gear
were reviewed from their chapter text. Each row is a finding.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - A timing failure of 100 ticks at D = 1. The flag clears after 64 ticks
       and the status describes symbols about 80 ticks ahead of ``nsy_llr``,
       so 16 ticks of good symbols are erased and the last 64 unlocked ticks
       carry LLRs.
     - medium
     - None yet. The ``nsy_sup`` chapter states the lag, and the known issues
       list it. An unlock window in converter-beat tags, as for fades, would
       align the erasure with the data.
     - Not yet run.
   * - 19
     - The AGC gain pinned at its limit in SUP_TRACK after a slow level
       decline clears the AGC flag and erased every codeword with no restart
       and no event.
     - medium
     - The AGC flag is left out of the erase set, because the later units
       normalize the level.
     - Not yet run at the top.
   * - 20
     - All five flags are set at SUP_FRAME entry, so the erase acts on the
       tentative frame only when a flag drops there.
     - medium
     - The caution that SUP_FRAME codewords can carry decision errors when
       the flags set before the loops have settled is back in the ``nsy_sup``
       chapter. In the chain test the VV flag drops in SUP_FRAME and the 92
       errors of the tentative frame are erased.
     - ``test-top-chain``: no decision error in either acquisition.
   * - 21
     - The tentative mark of the first frame is not visible at any port.
     - medium
     - The claim is removed from the interface chapter and the gap is listed
       as a known issue.
     - None.
   * - 22
     - At D = 1 the acceptance-2 fade (10 dB at 3 dB above the BER 1e-3
       point) leaves the total power at 0.25 to 0.44 of the reference, above
       the reset onset level of 0.2, so no fade opens and the AGC is not held.
     - high
     - None in this change. The fade threshold belongs to ``nsy_sup`` and its
       register reset value.
     - Not yet run.
   * - 23
     - With ``agc_attack`` or ``agc_decay`` above 11, or a decay step that
       floors at 1, the tracking gear does not keep the ratio of the steps,
       and the settled level moves.
     - noted
     - The ``nsy_ain`` chapter states the range (both shifts at most 11) in
       which the ratio holds.
     - None.
   * - 24
     - A signal whose peaks exceed the target while its mean is still far
       below sets ``agc_locked`` early, and the gear moved to tracking with
       the gain far below its settled value.
     - medium
     - The run counter also restarts on an underload (4P < T), so the gear
       waits for 255 updates without one.
     - ``test-ain`` step response, and the ``cmp-ain`` case of the model
       owner once the model follows.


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

Equalizer tap window registers
------------------------------

The nsy_csr side of the equalizer tap window (``EQ_TAPS``, the tap commands
and ``EQ_TAP_STATUS``) was reviewed from the nsy_csr, registers and interface
chapters before its RTL was final. The rows are numbered W1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - ``EQ_TAPS`` was declared rw, but a read returns the snapshot and not
       the word written, against the rw rule and the back-to-back rule.
     - medium
     - The window has its own access type ``snapshot`` in the register table
       and the register chapter, and the staging buffer is stated as
       write-only.
     - ``test-top-registers`` models the window reads and writes.
   * - W2
     - A staging write of 0x800000 loads -2^23, outside the accumulator range
       of nsy_eq.
     - medium
     - nsy_csr writes -2^23 as -(2^23 - 1), stated in the register chapter.
     - ``test-csr`` tap window case with 0x00800000 and 0xFF800000.
   * - W3
     - The snapshot had no stated reset value.
     - medium
     - The register chapter states that the snapshot reads zero after reset
       and keeps its content over a flush, as nsy_eq resets and holds it.
     - ``test-top-registers`` reads zero before the first ``TAP_SNAP``.
   * - W4
     - A tap read caught by reset in its access phase could present index 0
       after reset.
     - medium
     - The index is loaded in every clock in which the transfer is decoded,
       which includes the wait state after reset, now stated.
     - ``test-csr`` reset in the access phase of a tap read.
   * - W5
     - ``LOAD_PENDING`` could not tell an applied load from a dropped one, and
       read one for a request in a flush clock.
     - medium
     - ``EQ_TAP_STATUS.LOAD_DROPPED``, set in nsy_csr from the nsy_eq flush,
       cleared by the next ``TAP_LOAD``. ``LOAD_PENDING`` ignores a request
       in a flush clock.
     - ``test-csr`` flush cases, ``test-top-taps`` checks ``LOAD_DROPPED``
       low after each applied load.
   * - W6
     - Staging writes while a load is pending changed the load.
     - medium
     - Such writes fail with ``pslverr``.
     - ``test-csr`` write while pending.
   * - W7
     - The interface chapter did not list the ``EQ_TAPS`` strobe rule, and
       the window ends were not checked.
     - medium
     - The rule is in the interface chapter for every index, and 0x10FC and
       0x1100 are in the ``test-csr`` tap window case.
     - ``test-csr``.
   * - W8
     - The tap read path runs from nsy_csr through the nsy_eq snapshot
       multiplexer to ``prdata`` unregistered, and the Timing section said
       otherwise.
     - medium
     - The Timing section states the path and the output delay that
       constrains it. It has not been timed (known issue).
     - Not run.
   * - W9
     - The nsy_eq meetings of a load changed on the DP-BPSK branch (9 beats,
       detector reload).
     - at merge
     - The register chapter refers to the nsy_eq chapter and the interface
       bullets for the meetings and does not repeat them, so the nsy_eq
       branch text applies after the merge.
     - Not run.

Mode fields at a retune
-----------------------

The change that lets the new mode fields reach the units in the second flush
clock of a retune was reviewed from the nsy_csr, registers, nsy_sup and
interface chapters. The rows are numbered T1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - With the mode copy moved one clock later, a mode write completing
       back to back after ``COMMAND.RETUNE`` joined that retune.
     - medium
     - The pending words are copied to a stage in the clock after the pulse
       and to the active copy a clock later, so such a write waits for the
       next retune, as before.
     - ``test-csr`` mode writes completing two and three clocks after the
       command.
   * - T2
     - The nsy_llr chapter does not say which ``N_cw`` the flush close uses.
     - medium
     - The nsy_csr chapter states that the first flush clock carries the old
       fields. The nsy_llr chapter is not changed on this branch.
     - ``test-top-range-retune`` cut codewords.
   * - T3
     - The interface promised delivery of the codeword open at a flush even
       when it is being dropped at the FIFO.
     - medium
     - The interface sentence names the exception.
     - Not run.
   * - T4
     - A retune flush meeting a frame's leftover delivers it as a codeword.
     - medium
     - nsy_llr now tells the leftover from the frame length at the flush and
       discards it (nsy_llr chapter, interface chapter).
     - ``test-llr`` first-frame cases and the fourth and sixth retunes of
       ``test-top-range-retune`` pass.
   * - T5
     - The clock in which a stamp takes ``step_recip`` was not stated.
     - note
     - The nsy_sup chapter states the frame start clock, and that a frame
       start in the first flush clock of a retune uses the old value.
     - Not run.

Decimated output level
----------------------

The output level limiter of ``nsy_ddc`` at D of 2 and above was reviewed from
the nsy_ddc chapter before its RTL was final. The rows are numbered L1
onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - ``nsy_ddc`` level limiter, with the beat log taken after it. At D = 64
       an upfade of 9.5 dB lets the limiter cut the level, and when the
       upfade ends the beat power sits 7 dB under the detector reference, so
       a fade opens. The limiter is held on faded beats, the power never
       returns to the end level and the fade lasts until ``holdover_max``.
       Without the sweep, acquisition at Es/N0 20 dB repeats the same cycle.
     - blocks
     - The beat log reports the power before the limiter (fixed gain only),
       and the limiter uses the power of its own output. The detector no
       longer sees L.
     - ``test-ddc`` compares every beat log entry with the reference, which
       takes the power before the limiter, including the limiter tone cases.
       The two fade cases are not run at the top, since the channel models
       only rectangular fades and no upfade.
   * - L2
     - The same limiter follows a fade with edges of 15 µs or longer at
       D = 64 and hides it from the fade detector.
     - should fix
     - Removed by the fix of R1. The limiter was not made slower.
     - As R1. A fade with ramped edges is not modelled.
   * - L3
     - T_L is fixed at 2^21 while ``agc_target`` is a register, so with
       another target the decimated level differs from the D = 1 level.
     - should fix
     - Not fixed. The chapter states that T_L is the reset target and what
       another target does. Taking ``agc_target`` into ``nsy_ddc`` needs a
       new configuration field.
     - None.
   * - L4
     - At Es/N0 9.8 dB and 4 samples per symbol at D = 64 a 10 dB fade lowers
       the decimated beat power by only 4.4 dB, above the reset onset level
       of -7 dB, with or without the limiter.
     - noted
     - Not part of the limiter. Listed in the known issues for the fade
       detector settings.
     - None.
   * - L5
     - The sample time k was given only for the first and last sample of an
       output beat.
     - noted
     - The chapter gives k(m) = floor(m·D/16) + o_n.
     - ``test-ddc`` reference.
   * - L6
     - The new loop was missing from the loop list.
     - noted
     - The ``nsy_ddc`` latency table and output level section state the
       6-beat loop, its steps (2^-6 attack and 2^-9 decay per output beat)
       and its hold on faded beats.
     - None.

Carrier hold and window close in fades
--------------------------------------

The ``nsy_sup`` chapter change that holds the ``nsy_cfe`` frequency in a fade
by dropping ``cfe.loop_en``, and closes an ended fade window after a time
that scales with the decimation, was reviewed from the chapter text. The rows are
numbered F1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - A Doppler ramp at the specified rate of 2.5·10^-7 cycles per symbol
       squared through a 2 ms fade at 28.125 MBaud leaves F 1.4·10^-2
       cycles per symbol off when the frequency is held, beyond the
       3.9·10^-3 that the QPSK phase estimator tolerates. The held noisy
       rate r fails the same way.
     - high
     - Not fixed. Holding F stays the reset behaviour, because at physical
       Doppler rates it is the better choice and it is safe in acquisition
       and in trains of fades. The held rate h of ``nsy_cfe`` walked F by
       about 100 MHz per 4.4 µs of holdover in ``test-top-fade-pilot`` and
       is not selected. The known issues state the bound.
     - ``test-top-fade-doppler`` runs the fade test on a ramp of
       2.5·10^-7 at 2.5 GBaud and fails. No ramp is run through a fade at
       D = 64.
   * - F2
     - A fade in ``SUP_CMA``, ``SUP_CARRIER`` or ``SUP_FRAME`` kept
       ``cfe.loop_en`` high, so each faded window added the noisy rate r.
     - should fix
     - ``cfe.loop_en`` is low after every clock with a fade in effect, in
       any state. The carrier settle counter stands still meanwhile, so a
       fade does not drop the tracking gear.
     - ``test-sup`` checks ``cfe.loop_en`` low in a fade in ``SUP_CMA`` and
       at the entry to ``SUP_HOLDOVER``, with the gear at that entry.
   * - F3
     - Windows with faded beats that close after the end decision still add
       the rate.
     - note
     - The chapter states it. Their number is the latency from the DDC
       output to the ``nsy_cfe`` estimator, less the decision delay, over
       the window length.
     - Not measured.
   * - F4
     - The ``nsy_cfe`` chapter and the known issues described a holdover
       that follows the rate.
     - should fix
     - The ``nsy_sup`` chapter and the known issues state that F is held
       and a ramp is not followed. The ``nsy_cfe`` chapter describes the
       unit for both levels of ``loop_en`` and is left to its owner.
     - Not applicable.
   * - F5
     - At D = 16 to 64 the ended window was held for 18 to 36 µs, so a
       second fade soon after the first reopened it. The AGC and pol then
       keep the updates of the second fade's first samples, and good beats
       in flight are erased downstream.
     - note
     - The hold is 256 DDC-output beats at every decimation (0.57 µs at
       D = 1, 36 µs at D = 64), and the chapter states the reopening and its
       effects.
     - ``test-sup`` checks the close at ``dec_log2`` 2 and a new onset after
       it.

Held carrier rate, carrier gear and frequency range
---------------------------------------------------

The held rate of ``nsy_cfe``, the range reduction of its frequency register,
the carrier gear of ``nsy_sup`` and the unwrap across fades in ``nsy_cpe``
were reviewed from their chapters, with a window-rate model of the loop
written independently of ``dv/cfe/loop_gains.py``.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - A fade in the first 1,000 to 1,500 windows after the loop is enabled
       adds an h that still holds the pull-in of r, which moves F by up to
       0.6 cycles per symbol in a 20 µs fade.
     - high
     - Only windows in the tracking gear enter h, and a window that is not
       clean adds h only once h is complete (n = N). Until then F is held.
     - ``test-cfe`` ``holdover`` (ramp followed within 1 %) and
       ``test-cfe-rate-latency`` (F held in the acquisition gear).
   * - H2
     - Back-to-back fades. The re-pull after one fade enters h and is added
       again in the next fade, with a gain of up to 6.6 from one fade's end
       error to the next.
     - medium
     - After every window that is not clean, h and n wait for N clean
       windows.
     - Not run at the top. No test has two fades within N windows.
   * - H3
     - At high symbol rates and physical Doppler rates the walk of h is
       larger than the drift it compensates, and holding F is better.
     - medium
     - Not fixed. The crossover is stated in the chapter, and the missing
       holdover-rate select is a known issue.
     - ``test-cfe`` ``holdover_noise`` bounds the walk of h at 13 dB.
   * - H4
     - A baseline of 256 windows is only 8,192 symbols at W = 4, where the
       walk of h reaches the QPSK tolerance.
     - medium
     - The baseline is N = 2^(13 - log2 W) windows, 65,536 symbols at every
       W.
     - Only W = 32 is run.
   * - H5
     - With F reduced to the estimator range in tracking, a residual that a
       Doppler ramp carries past the edge locks a whole period away, with
       no unit noticing.
     - high
     - The reduction applies only while ``track`` is low. In tracking F
       follows the residual unreduced, and ``nsy_sup`` hands the drift back
       to the front NCO in marked steps (rows K1 to K9).
     - The checker asserts the range before the tracking gear.
       ``test-top-nco-handover`` carries the carrier more than Rs/4 from the
       front NCO of the first lock with F kept within 0.035 cycles per
       symbol.
   * - H6
     - Sweep steps are removed from F while the loop is off, so the loop
       starts with the sweep undone. This gave the lock Rs/4 away in
       ``test-top-dp-qpsk``.
     - high
     - Not fixed yet. With the marker compensated only while ``loop_en`` is
       high, ``test-top-chain`` reached ``SUP_TRACK`` about 3,000 cycles
       sooner, but carrier lock then came before the loop had settled and 19
       decisions of the first frames in ``SUP_TRACK`` were wrong, and every
       top-level model comparison failed until the models follow. The
       change needs a carrier lock that waits for the loop as well (known
       issue). The range reduction of H5 prevents the alias meanwhile.
     - ``test-top-chain`` with the change (run once, not kept).
   * - H7
     - The settle counter of 4,095 ticks was shorter than the pull-in at 4
       samples per symbol.
     - medium
     - 8,191 ticks, 4,095 beats at 4 samples per symbol.
     - ``test-sup`` checks the rise after 8,191 ticks.
   * - H8
     - Fades in acquisition cleared or ran the settle counter, and a fade
       could take the gear back.
     - medium
     - The counter counts only ticks on which the lock flags are not frozen,
       is cleared only by the flush, and ``cfe.track`` is latched until the
       flush.
     - ``test-sup``, and the checker asserts that ``cfe.track`` falls only
       with a flush.
   * - H9
     - Documents still said that the carrier gear is held low and that no
       long-baseline rate is built. ``freq_report`` during holdover shows the
       extrapolated F as if measured.
     - low
     - Documents updated. The ``freq_report`` point is a known issue.
     - Not applicable.
   * - H10
     - The first beat after a fade can carry the unwrap slip flag although
       the stream is unresolved there.
     - note
     - Kept. The correctness property of the requirements allows a phase
       move of π/M or more only at a flagged slip, and the bridging step
       can be that large.
     - ``test-cpe`` ``fade_walk`` covers the bridging step.

DP-BPSK separation and degenerate detection
-------------------------------------------

The ``nsy_eq`` chapter with the DP-BPSK separation term, the degenerate
detector and the 10-beat DP-BPSK loop was reviewed before its RTL was final.
The rows are numbered S1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - DP-BPSK with outputs at (511, 511) and input samples of -512. The
       separation term drives both error rails to ±32,767 and the gradient
       needs 26 bits, so it wraps and the tap moves the wrong way.
     - high
     - The combined error saturates at 15 bits, and the number formats state
       the range.
     - ``test-eq`` ``sep_saturate``, bit for bit against the reference.
   * - S2
     - Separated DP-BPSK rows at a carrier offset of Rs/32 or Rs/16. An axis
       q off the angle of Q leaves a mean tangential error, and the common
       phase of the rows turns by a fixed step with every update.
     - medium
     - The running mean rnd(Qs, 6) is subtracted from l before the
       projection, and the term is gated off once the magnitude of that mean
       reaches half of its separated value, so separated rows are left to
       CMA.
     - ``test-eq`` ``bpsk_mixed`` at Rs/32 and Rs/16 with a coherent
       correlation over 1,000 beats.
   * - S3
     - The model order, the DD queue beat and the stability text still
       described the 9-beat loop for DP-BPSK, and no case measured the
       10-beat loop.
     - medium
     - The model order forms the DP-BPSK error of window n-6 and queues DD
       updates for n+7. The stability section says which steps were run in
       DP-BPSK.
     - ``test-eq`` ``loop_latency`` and ``dd_latency`` in DP-BPSK (10 beats).
   * - S4
     - A tap load applied while the detector is near its threshold. Samples
       of windows computed with the old taps, or a reload noted before the
       load, overwrite the loaded Y row.
     - medium
     - A load clears the detector, a noted reload and Qs, and drops the
       samples of windows computed with the old taps. Stated in the meeting
       table and in ``doc/interface.rst``.
     - ``test-eq`` ``degenerate`` loads separated taps over a detector state
       just below the threshold, and ``tap_window`` loads under CMA, both
       checked bit for bit.
   * - S5
     - Handover to the DD setting with a detector state just below the
       threshold. Samples in flight cross it and the Y row is reloaded in
       tracking.
     - medium
     - The detector states and a noted reload are cleared with every beat
       while ``cma_en`` is low, and a noted reload applies only while
       ``cma_en`` is high.
     - ``test-eq`` ``track`` and ``dd_hold`` run the handover bit for bit.
   * - S6
     - Rows on one polarization two symbols apart are not detected.
     - noted
     - The limit and the fallback to nsy_fsy and ``ortho`` are stated.
     - None.
   * - S7
     - Y row updates in flight are added to the reloaded row.
     - noted
     - Kept as after ``ortho``, with the reason stated.
     - None.
   * - S8
     - A detector reload cannot be observed in the status.
     - noted
     - Listed as a known issue. A status bit needs ``nsy_sup`` and
       ``nsy_csr`` to take it.
     - None.
   * - S9
     - Identical payloads on X and Y make the detector reload repeatedly.
     - noted
     - The assumption of independent data is stated.
     - None.
   * - S10
     - The known issues and row 13 still said the step was not built.
     - medium
     - Both updated.
     - Row 13 now names ``bpsk_mixed`` and ``degenerate``.
   * - S11
     - Stage j+8 holds a multiply followed by an add and a saturation.
     - noted
     - The chapter states that the CMA error is folded into the partial
       product tree. Not synthesized.
     - None.
   * - S12
     - The separation time is not checked against the carrier allotment of
       nsy_sup.
     - noted
     - The chapter states what was run (``cma_decim`` = 0, s = 5) and that
       each step of ``cma_decim`` doubles the time.
     - ``test-top-dp-bpsk-mixed``.

Sweep compensation
------------------

The rule that left sweep steps uncompensated in nsy_cfe was reviewed from the
nsy_sup chapter, and withdrawn after the measurement in row N1. The rows are
numbered N1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - N1
     - A sweep step taken while the carrier loop is off is removed from F
       again, so the loop starts from the whole carrier offset. At QPSK and
       Rs/5 it locks Rs/4 away. Leaving sweep steps uncompensated in every
       state would also rule out a compensated front-NCO handover under lock.
     - high
     - The uncompensated rule was built and withdrawn, because carrier lock
       then came before the loop had settled. Sweep steps stay compensated,
       and the range reduction of F in nsy_cfe (±Rs/8 for QPSK while
       ``track`` is low) lets F settle at the residual left by the sweep,
       which resolves the alias. The handover under lock is not built and is
       a known issue.
     - ``test-top-sweep-alias``: the reported carrier is within 11.1 MHz of
       Rs/5, and the test fails on the SP-QPSK BER (listed). With the
       uncompensated rule ``test-top-chain`` gave 19 decision errors.
   * - N2
     - A restart clears both the sweep offset and F, so after a long Doppler
       drift the new sweep starts from ``nco_freq`` and can end at the span
       on every attempt.
     - medium
     - The handover part of the offset is kept by a restart (row K5). A
       drift that F alone carried is still lost, listed as a known issue.
     - ``test-sup`` kept handover offset case.
   * - N3
     - The fade detector is off in ``SUP_SWEEP``, and a dropout there can
       pass the in-range test on noise and end the sweep outside ±Rs/8.
     - medium
     - Not fixed, listed as a known issue.
     - Not tested.
   * - N4
     - The smoother of nsy_cfe keeps windows measured before the last sweep
       step when ``loop_en`` rises.
     - note
     - Not changed. The transient is at most one step at the reset values.
     - Not tested.
   * - N5
     - ``freq_report`` keeps its value across a restart while
       ``SUP_SWEEP_OFFSET`` is cleared, and the interface text does not say
       that it is relative to ``NCO_FREQ`` plus the sweep offset.
     - note
     - The reference point is stated in ``doc/interface.rst``. The stale
       value across a restart is listed as a known issue.
     - Not tested.
   * - N6
     - A ``sweep_settle`` of 0 evaluates a lag window that was mostly summed
       before the step, and the one-clock discard rule never applies.
     - note
     - After a step the settle counter is loaded with at least 1. The
       discard rule for the clock after a step decision is kept.
     - ``test-sup`` sweep case at a settle count of 0.

Polarization low-pass split
---------------------------

The ``nsy_pol`` chapter with the low-pass update split into three stages was
reviewed before its RTL was final. The rows are numbered P1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - The first split registered (r - Fv) >> s with beat e + 5, which is
       again a 42-bit subtraction followed by a variable shift in one stage.
     - should fix
     - With Fv = Fh * 2^s + Fl, (r - Fv) >> s = ~Fh + (Fl <= r) exactly. Beat
       e + 5 registers ~Fh and the one-bit carry, and the add of beat e + 6
       takes the carry in.
     - ``test-pol`` (13,663 checks) and ``cmp-pol`` (55 checks) pass. Both
       compare every output beat and the status after every beat with their
       references.
   * - P2
     - ``lpf_shift`` is a tunable register and can change inside a window.
       With the split it was used with beats e + 5 and e + 6, so a write
       between them gave a filter update that matched neither value.
     - should fix
     - ``lpf_shift`` is sampled once per window, with beat e + 5, and the
       chapter states it. The model comparison must follow the same rule if
       its stimulus changes the register during a run.
     - ``test-pol`` cases that write ``lpf_shift`` with beats e + 5, e + 6
       and e + 7 of a window pass (13,663 checks). Built once against a
       reference that samples ``lpf_shift`` with beat e + 7, the bench fails
       the e + 6 and e + 7 cases (4 checks), so the cases tell the sampling
       beat apart.
   * - P3
     - "3-beat loop" next to a one-window loop suggested a hazard that does
       not exist.
     - noted
     - The latency table gives the read and write beats and that the next
       read is at least 32 beats later.
     - None needed.
   * - P4
     - No pol case ran ``lpf_shift`` at 15, negative cross-correlation states
       or a restore loading with beat e + 6 or e + 7.
     - noted
     - A case at ``lpf_shift`` 15 with both cross-correlation states
       negative. ``lpf_shift`` 0 was already run. A restore with beat e + 6
       or e + 7 is not run.
     - ``test-pol`` ``lpf_shift 15``.

Stream exchange at the nsy_cpe input
------------------------------------

The exchange mark that ``nsy_eq`` sets and ``nsy_cfe`` carries to
``nsy_cpe``, and the lanes of ``nsy_cpe`` that keep each polarization across
an exchange, were reviewed from the chapter text before the RTL was final.
They replace the erasure from the map boundary (row C3). The rows are
numbered X1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - X1
     - DP-QPSK in lock with ``FSY.MAP_LEAD`` written to 40. ``nsy_fsy`` ends
       its own map correction at beat s + 45, the mark moves the lanes at the
       true boundary s + 54, and the beats between leave ``nsy_fsy`` with the
       streams exchanged and resolved. With 56 the range is exchanged twice.
     - should fix
     - Not fixed in the RTL. ``doc/interface.rst`` states that only the
       reset value 48 keeps the two ends together, the bound checker of
       ``nsy_cpe`` requires every boundary of ``nsy_fsy`` to fall on a marked
       beat, and the known issues list the writable field.
     - The checker assertion runs in every top-level test at the reset value.
       No run with another value.
   * - X2
     - The ``nsy_cpe`` chapter gave the hand-over quadrants per output stream
       of ``nsy_fsy``, while ``nsy_fsy`` sends them per input stream. Read
       literally, an exchange and a hand-over decided in one step give both
       lanes the other quadrant, π off and resolved.
     - should fix
     - The chapter now says that quadrant[u] belongs to input stream u of
       ``nsy_fsy``, which lane s formed in beat n - 16 when u = s XOR
       c[n - 16].
     - ``test-cpe`` exchange_handover, with the preamble beat before the
       exchange, the applied beat after it and quadrants 1 and 2.
   * - X3
     - The crossing bits were missing from the State paragraph and the flush
       list, so a flush could leave c at 1 and a hand-over within 16 beats
       would take the wrong quadrant for both lanes.
     - should fix
     - Both lists name the crossing bits of the pipeline and of the 16-beat
       output history, and a mark presented in a flush cycle is not taken.
     - ``test-cpe`` exchange_flush flushes with a mark in the pipeline.
   * - X4
     - The phase assertions were stated per stream. On an exchange beat the
       phase of an output stream jumps by the difference of the
       polarizations without a slip flag.
     - should fix
     - The assertions and the Status rule are stated per lane, and
       ``doc/interface.rst`` states that the output-stream phase jumps on an
       exchange beat without a slip flag.
     - ``nsy_cpe_chk`` runs per lane in ``test-cpe`` exchange.
   * - X5
     - The differential of ``nsy_cfe`` multiplies symbol 0 of a marked beat
       by the conjugate power of the other polarization, a bias of about
       3·10^-3 rad per window at W = 32 and Δ = 1 rad.
     - should fix
     - A marked beat zeroes the symbol-0 differential as a slip beat does.
     - Not run at unit level. The top-level DP runs pass through it.
   * - X6
     - The design-review record still said that ``nsy_cpe`` marks the
       streams unresolved after a map change.
     - should fix
     - Row 2 now gives the mark and the lanes.
     - None needed.
   * - X7
     - ``nsy_eq`` loads ψ of a row outside the DD setting from the estimate
       of window j - 33 with the map of window j, so after an exchange a row
       takes the other polarization's estimate for up to 33 windows.
     - noted
     - The ``nsy_cpe`` chapter states it. The DD update is held after a map
       change and the tracker settles from the loaded value.
     - None.
   * - X8
     - A Y-row reload after a degenerate detection changes the polarization
       of lane 1 with no mark, and the lane stays resolved with its old
       rotation.
     - noted
     - Not fixed. The known issues list it.
     - None.
   * - X9
     - The unit tests reached neither an exchange between a hand-over's
       preamble beat and its applied beat, nor a report taken across an
       exchange, nor a flush with a mark in flight.
     - should fix
     - ``test-cpe`` exchange_handover, exchange_flush and exchange_close
       (a faded marked beat and a second mark five beats later) were added,
       and in the exchange case reports of beats 296 and 696 are taken after
       the exchanges at 300 and 700. A two-symbol drop on the exchange beat is
       not run.
     - ``test-cpe`` passes (113 checks). On copies of the RTL, taking the
       hand-over quadrant with c[n] instead of c[n - 16] fails two
       exchange_handover checks, and taking the reports without c[n - 10]
       fails three exchange checks.

Front-NCO handover under lock
-----------------------------

The handover of carrier drift from ``nsy_cfe`` to the front NCO and the held
indication of ``freq_report`` were reviewed from the ``nsy_sup`` chapter, with
the ``nsy_cfe``, ``nsy_ddc`` and ``nsy_tr`` chapters for the marker path. The
rows are numbered K1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - K1
     - The register map had no handover threshold, step or held bit, so
       software could not enable, tune or disable the handover, and the
       ``nsy_cfe`` chapter, row H5 and the known issues still listed the
       hand-back as not built.
     - blocks
     - ``SUP_HAND_THRESH`` and ``SUP_HAND_STEP`` are tunables, so
       ``SUP_HAND_THRESH`` 0 can be written under lock and takes effect at
       the next frame boundary. ``SUP_STATE`` carries ``FREQ_HELD`` and
       ``HAND_BUSY``. The chapters, row H5 and the known issues are updated.
     - ``test-csr`` and ``cmp-csr`` pass. ``cmp-csr`` first failed in
       ``random_traffic_12``, because the ``nsy_csr`` model copied tunables
       in every clock with ``frame_start`` high instead of on its rise, and
       the new registers changed the random traffic so that it met this.
       The model now follows the ``nsy_csr`` chapter.
   * - K2
     - A threshold below half a step made the front NCO step back and forth
       with no Doppler, each step leaving a marker phase step and a DD hold
       in ``nsy_eq``.
     - should fix
     - The threshold has a floor of 2^24 (Rs/256 at the symbol rate), the
       largest step the decimation limit allows, so a step never carries F
       across zero.
     - ``test-sup``: no step at \|F\| = 2^24 with a threshold of 1,000, a
       step at 2^24 + 1.
   * - K3
     - ``FREQ_HELD`` cleared on a report taken right after the fade end
       decision, although windows with faded beats still changed F then.
     - should fix
     - The bit is set while the lock flags are frozen (the fade and the
       256-tick guard after it) and cleared only by a report taken after the
       guard. A strobe from ``nsy_cfe`` for an update from a clean window was
       not built, because the guard already covers the latency of faded
       beats to ``nsy_cfe``.
     - ``test-sup`` held report case with a report taken in the guard.
       ``test-top-nco-handover`` sees ``FREQ_HELD`` only in the fade and the
       2 µs after it.
   * - K4
     - The outcome of a report meeting a fade decision, and of a step meeting
       a restart, was not stated.
     - should fix
     - Setting ``freq_held`` wins. A restart wins over a step from the
       candidate on: no load is made while the state register holds
       ``SUP_IDLE``, so the checker rule that no load meets a flush holds.
     - The set rule is covered by ``test-sup``. The restart meeting is
       covered only by the bound checker in every test, not by a directed
       case.
   * - K5
     - A restart cleared the offset that the handover had built up over a
       long ramp, and the new sweep then covered only ``sweep_span`` around
       ``NCO_FREQ``.
     - should fix
     - The sweep offset has a sweep part and a handover part. A restart by
       loss, expiry or timeout keeps the handover part, and a retune or
       ``CTRL.ACQ_EN`` low clears it. The sweep clamp applies to the sweep
       part.
     - ``test-sup`` kept handover offset case.
   * - K6
     - Software had no way to know when ``SUP_SWEEP_OFFSET`` plus
       ``SUP_FREQ_REPORT`` was off by a step in flight.
     - should fix
     - ``SUP_STATE.HAND_BUSY`` is set while a step is in flight, and the
       interface text states that the sum holds while it is clear.
     - ``test-sup`` handover case checks ``hand_busy`` during the hold.
   * - K7
     - An outer laser loop that integrates ``freq_report`` and the handover
       act on the same error.
     - should fix
     - The chapter states that ``SUP_HAND_THRESH`` must be 0 where the laser
       is retuned continuously, or that the laser loop must use the sweep
       offset plus the report. The port keeps the residual, as the interface
       defines it.
     - Not tested.
   * - K8
     - ``DEC_LOG2`` 7, which ``nsy_ddc`` takes as 6, halved the step limit
       and the frequency report.
     - note
     - ``nsy_sup`` uses min(``dec_log2``, 6) for the step limit and the
       report.
     - Not tested at 7.
   * - K9
     - A marker moved onto the beat after a slip drop leaves a phase step of
       up to 2π·s·15 instead of 2π·s·7.
     - note
     - The chapter gives the bound, below 0.19 rad at 2 samples per symbol.
     - Not tested.
   * - K10
     - Found in ``test-top-fade`` after the review, not by it. The last sweep
       load was lost to an input gap and never repeated, so the front NCO
       stayed 112.5 MHz short of ``freq``. The first handover load applied
       that step with ``front_step`` of one handover step, and the carrier
       loop lost lock in the next fade.
     - high
     - Sweep loads are repeated every other clock until the front NCO
       reports them, as handover loads are.
     - The bound checker flagged the load (``a_hand_step_marked``), and fade
       1 gave a BER of 2.6·10^-2. With the fix ``test-top-fade`` passes (28
       checks).

Two-lag carrier frequency estimate
----------------------------------

The ``nsy_cfe`` chapter change that takes the frequency value from a one-beat
differential and its period from the symbol differential was reviewed before
its RTL was final. The reviewer worked from floating-point models of the
window estimates and of the loop. The rows are numbered Q1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q1
     - SP-QPSK at 112.5 MBaud with two 300 kHz lasers, Es/N0 12 dB. The
       laser walk over 8 symbols decorrelates the one-beat products, and the
       combined estimate is worse than the coarse one, with wrong periods in
       a few percent of windows (more at 56.25 and 28.125 MBaud).
     - should fix
     - A magnitude test per window replaces the proposed register bit. The
       fine angle is used only while m(A') >= m(A) >> 1, and the window
       otherwise takes X = 8·a_c. The coarse CORDIC runs 14 iterations so
       that the fallback keeps its resolution.
     - ``dv/cfe/loop_gains.py --estimators`` (table in the chapter): within
       10 % of the coarse estimate at 112.5 and 28.125 MBaud, the full gain
       at 2.5 GBaud. No testbench case runs laser phase noise, so the test
       itself is covered only by the model.
   * - Q2
     - The wrong-period statement held only at 12 dB with W = 32. At the
       BER 10^-3 point and W = 4 or 8 wrong periods are frequent and the
       fine estimate gains nothing.
     - should fix
     - The statement is replaced by the condition (coarse error less fine
       error beyond 1/(16M)) and by the table, which includes W = 4 and 8 at
       9.8 dB. The chapter states that the fine estimate helps from W = 16.
     - Model table as in Q1.
   * - Q3
     - No unit case told the fine path from the coarse one, so an RTL that
       drops k, or a period rule off by one period, passed every case.
     - should fix
     - Cases ``qpsk_12db`` (12 dB, acquisition gains, 3·10^-4 rms),
       ``period_sweep`` (noise-free offsets midway between fine periods and
       at 3.9 periods, QPSK and BPSK, within 10^-5) and ``window_change``.
     - ``test-cfe`` passes (115 checks). Built against a copy of the
       previous RTL (coarse estimate only) ``qpsk_12db`` fails with
       1.2·10^-3 rms. A slip case that checks the zero v, and the
       ``cmp-cfe`` stimulus with slips, fades, markers and a mid-window
       flush, are not built.
   * - Q4
     - Figures derived from the coarse estimator were stale (Gears noise
       sentence, Holdover deviations, number formats, flush list).
     - should fix
     - The Gears sentence gives the ``test-cfe`` figures, the Holdover
       paragraph names the estimate its figures were taken with, and the
       number formats and the flush list cover g, G, A', the angles, X and
       the previous-beat register. The ``freq_thresh`` reasoning in the
       ``nsy_sup`` chapter is not changed here.
     - Chapter text.
   * - Q5
     - During pull-in a window holds the previous update, and the one-beat
       products weight the residual before it. The overshoot from large
       offsets can grow.
     - noted
     - The chapter states that the loop model does not capture this and that
       the overshoot with the combined estimate has not been modeled.
     - ``test-cfe`` offset cases pull in within their tolerances.
   * - Q6
     - A clean window after a fade pairs its first beat with the faded beat.
     - noted
     - w_prev and v are zero when beat n-1 was excluded.
     - ``test-cfe`` ``fade`` passes. No case checks the zeroing itself.
   * - Q7
     - A DP stream exchange inside a window pairs one beat across the
       polarizations.
     - noted
     - The beat that carries the stream exchange mark of nsy_eq takes v = 0,
       as after a slip. The mark and its input are added on another branch
       and are not in this RTL yet.
     - None.
   * - Q8
     - The reference of the noise figures was not stated.
     - noted
     - The table states that errors are taken against the mean frequency of
       the window with the laser walk included.
     - None needed.
   * - Q9
     - The change doubles the estimator multipliers, with no synthesis
       figure. A product of beat sums would cost one product per stream.
     - noted
     - The chapter states the cost. The beat-sum product was not used,
       because its magnitude vanishes near multiples of the fine period, so
       large offsets during pull-in leave it with noise alone.
     - No synthesis run.
   * - Q10
     - Gains for W above 64 are not stated (predates the change).
     - noted
     - Not changed.
     - None.

Two-lag estimate, second review
-------------------------------

The chapter after the fixes of the first review was reviewed again, with its
own floating-point window and loop models, before the RTL was final. The
rows are numbered R1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - SP-QPSK at 450 MBaud, 12 dB, W = 32. The OR magnitude moves the
       effective threshold of the fine-angle test between 0.25 and 1.0 with
       the angles of the sums, so windows fall back that need not, and the
       estimate as used has 1.9 times the error of the fine one. At
       28.125 MBaud windows that pass often carry a wrong period.
     - should fix
     - Not fixed. The chapter states the loss and the cause, and the known
       issues list it. A compare of the true CORDIC magnitudes against a
       programmable threshold (a new ``CFE`` field) is the proposed fix.
     - Model table in the chapter. No top-level run between 150 and
       900 MBaud.
   * - R2
     - ``win_log2`` 5 to 2 under the loop on a Doppler ramp at the largest
       rate. r and h are per-window quantities and are not rescaled, and the
       gains and N are sampled after the length.
     - should fix
     - Not fixed in the RTL. The chapter states the transient and that a
       change is best made with scaled gains, at a small Doppler rate or with
       a flush, and the known issues list it.
     - ``window_change`` runs without a ramp and keeps the reset gains. The
       ramp case is not built.
   * - R3
     - The sentence on the window rule contradicted the rule for a change in
       the first 12 beats of a window.
     - noted
     - The sentence now names the first window whose beat s + 12 is accepted
       in or after the change.
     - ``window_change`` makes its first change 5 beats after a window start.
       ``test-cfe`` passes.
   * - R4
     - ``win_log2`` = 10 in cold acquisition. The gain rule gives negative
       shifts from W = 256, and no gains reach the W = 32 dynamics there.
     - should fix
     - The Gears table gives rows for W = 64 and 128 with l = 0, states that
       windows of 256 beats and more are for tracking only, and the fields
       table gives 2 to 7 for acquisition. The unit does not cap the field.
     - ``dv/cfe/loop_gains.py`` runs of the W = 64, 128 and 256 rows.
   * - R5
     - No case took the fallback branch, so an RTL that always takes the
       fine angle passed.
     - should fix
     - Case ``fine_select``: odd beats turned by π/8 cancel A' and force the
       fallback, π/16 at 12 dB keeps the fine angle.
     - ``test-cfe`` passes. Built against the RTL before the magnitude test,
       ``fine_select`` fails with an error of 1.9·10^-2 cycles per symbol.
       The zeroing cases and the ``cmp-cfe`` stimulus are not built (known
       issues).
   * - R6
     - During pull-in the update that lands inside a window either shrinks A'
       (fallback) or leaves it whole with the residual before the update.
     - noted
     - The chapter states both outcomes in the loop-model paragraph. A
       symbol-level pull-in model was not run.
     - None.
   * - R7
     - Widths of h, n and q were missing, the gains of ``window_change`` were
       not stated, and the architecture and the ``freq_thresh`` reasoning of
       nsy_sup still describe the lag-1 estimator.
     - noted
     - The formats table gives h, n, q and b, and the case row states the
       gains. The architecture and the nsy_sup chapter are not changed here.
     - None.

Timing gear steps
-----------------

The gear steps of the ``nsy_tr`` loop filter and the gain shifts as tunables
were reviewed from the nsy_tr chapter before the RTL was final, with a
per-beat model of the loop equations. The rows are numbered T1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - The first step was taken in the first beat with ``track`` high, while
       the integrator still held the pull-in kick. At 2 sps with the kick at
       its bound the timing error then peaked at 0.30 symbol in the review
       model.
     - should fix
     - The loop stays one dwell at the acquisition gear before the first
       step, so the kick decays at the widest bandwidth.
     - ``test-tr`` gear case (24,450 beats, 7 steps, every reported step
       equal to the rebuilt integrator). With an nsy_tr model that follows
       the chapter, ``test-top-stamp-d64-narrow`` places its stamps -0.014
       to +0.005 symbols from the channel and ``test-top-stamp-d1`` -0.003
       to +0.012.
   * - T2
     - The dwells were about 15 time constants at 2 sps, and the tracking
       gear was reached 98,304 symbols after the rise at 3.6 GBaud, after
       the first good frame is due.
     - should fix
     - The dwell is 2^max(ceil(ki / 2) - 2, 0) beats, about four time
       constants. With the reset shifts the steps end 3,584 beats after the
       rise, and the chapter gives the step time per samples per symbol and
       states that frames are delivered during the steps.
     - As T1. The nsy_sup budget table does not yet mention the steps.
   * - T3
     - ``LW_SHIFT`` shares the tunable register ``TR_ACQ`` with the gains,
       and a change under lock breaks a long window that is under way.
     - should fix
     - Not fixed. ``lw_shift`` stays static in the chapter, and the conflict
       with the register class is listed in the known issues.
     - Not run. No test writes ``LW_SHIFT`` under lock.
   * - T4
     - No unit test reached the tracking gear or checked the gear sequence.
     - should fix
     - ``test-tr`` has a gear case that rebuilds the gear and the integrator
       from the detector output and checks the step after every beat, over
       the track rise, a tracking write under lock toward narrower and then
       wider ki, and a fall and rise of ``track``.
     - ``test-tr`` gear case passes. A mixed-direction target, a write in
       mid-dwell, a flush or fade in mid-step and a walk from ki 31 are not
       run. The loop case now tracks for 4,000 beats before it measures, past
       the last gear step.
   * - T5
     - The dwell kept counting while the loop was open (holdover or faded
       errors), so a step could follow a dwell without settling.
     - note
     - The dwell count holds while ``holdover`` is sampled high or the error
       reaching A(b) comes from a faded window.
     - The gear case has no fade. ``test-top-fade`` and
       ``test-top-fade-pilot`` passed with every check against an nsy_tr
       model that follows the chapter.
   * - T6
     - The widths of the dwell count and of the dwell exponent were not
       stated, and a 5-bit ki + 1 would wrap at ki 31.
     - note
     - The chapter gives a 6-bit exponent and a 15-bit count (longest dwell
       2^14 beats). The longest step time is not stated.
     - ``cmp-tr`` with its random configurations passes 47 of 47 against
       the nsy_tr model in dv/model, which follows the chapter. The bound
       checker holds the dwell count to the dwell of
       its gear.
   * - T7
     - The claim that a step keeps the damping holds only while both shifts
       still have steps to go.
     - note
     - The chapter states the condition (kp - ki / 2 equal at both ends).
       No rule for the shifts that software may write is given.
     - None run.
   * - T8
     - The beat at which a tunable write applies is defined in clocks at
       nsy_csr, so a model that counts beats cannot place it alone.
     - note
     - No change. The top-level benches already hand every unit model the
       configuration present at its ports in each clock.
     - ``test-top-tunables``: nsy_tr matched a model with the gear steps
       through three gain writes.
   * - T9
     - The gear logic adds a dwell compare and the step selection ahead of
       the error shifters, and it has not been timed.
     - note
     - Not changed. The chapter says that the gear steps have not been
       synthesized.
     - Not run.

Symbol capture tap
------------------

The capture tap at the ``nsy_cpe`` output (``TAP`` 4, two symbol beats per
row) was reviewed from the ``nsy_csr`` chapter, the register map and the
interface chapter before its RTL was final. The rows are numbered C1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - A half row could straddle a flush (a retune, or the restart after a
       loss trigger), so one row joined symbols from both sides of it with
       nothing to mark the join. A slip drop and a stream-map change are
       not visible in the capture either.
     - should fix
     - ``sup_csr_eq_flush`` restarts the pairing and discards the pending
       half. The interface chapter states that the entries are consecutive
       except across a flush, and that slip drops and stream-map changes
       are not marked. Keeping the sideband in a wider row was not done.
     - ``test-csr`` drives random flushes in two captures at ``TAP`` 4 and
       checks every row against its own pairing, and requires at least one
       flush with a half row open.
   * - C2
     - With a trigger between the two beats of a row, software could not
       tell whether the first post-trigger row starts before the trigger.
     - note
     - ``CAPTURE_STATUS.HALF`` (bit 2) is set at the trigger when a lower
       half is pending, and the first symbol at or after the trigger is
       entry 16p + 8 x ``HALF``.
     - ``test-csr`` checks ``HALF`` in every capture and requires one
       trigger inside a row.
   * - C3
     - The chapter commit widened ``TAP`` without regenerating
       ``sw/nsy_regs.h``.
     - should fix
     - The header was regenerated with the RTL. ``test-csr`` already runs
       ``gen_regs_header.py --check`` against the table.
     - ``test-csr`` passes its header check.
   * - C4
     - No test covered the new tap.
     - should fix
     - ``test-csr`` captures at ``TAP`` 4 with a pairing model of its own,
       with gaps between beats, an arm that meets an open half row, triggers
       inside and outside a row, flushes and an arm at ``TAP`` 5.
       ``test-top-capture-symbols`` compares a capture in tracking with the
       ``nsy_cpe`` model. A ``STREAM`` or ``TAP`` change in mid-capture and
       an arm while triggered with a half row open are not run.
     - ``test-csr`` and ``test-top-capture-symbols``.
   * - C5
     - At ``TAP`` 5 to 7 an armed or triggered capture could never end, and
       every window read failed until the next arm at a live tap.
     - note
     - An arm while ``TAP`` is 5 to 7 returns the capture to idle.
     - ``test-csr`` arms at ``TAP`` 5 and checks the idle state and a
       window read without ``pslverr``.
   * - C6
     - At ``TAP`` 4 ``STREAM`` selects a stream after the ``nsy_eq`` stream
       map, which was not stated.
     - note
     - The interface chapter and the ``STREAM`` row say so.
     - None needed.
   * - C7
     - The clock of the done state relative to the last row write was not
       stated, which decides whether a window read can meet that write.
     - note
     - The chapter states that the state becomes done at the end of the
       clock that writes the last row.
     - The capture checker asserts that the RAM is never read and written
       in one clock, in every capture test.
   * - C8
     - It was unclear to which capture a row written in the arm clock
       belongs.
     - note
     - The chapter states that the row written in clock A belongs to the
       previous capture and advances the ring without being counted.
     - ``test-csr`` tracks the ring position across all its captures.
   * - C9
     - The row fill and pairing rules are visible at the registers but were
       only in the unit chapter.
     - note
     - The rules moved to the capture taps section of the interface
       chapter, and the unit chapter refers to them.
     - None needed.

DD-LMS start
------------

The ``nsy_sup`` and ``nsy_eq`` chapters with DD-LMS held back until the
``nsy_cfe`` tracking gear were reviewed before the ``nsy_sup`` RTL was final.
The review read the chapters only and ran nothing. The rows are numbered D1
onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - With ``EQ.DD_LMS`` clear at carrier lock, ``eq.dd_en`` rose with
       ``SUP_FRAME`` and stayed high, so a driver that sets the bit once
       locked started DD-LMS under the acquisition carrier gains.
     - should fix
     - The equalizer gear is no longer held. With the bit set it is high
       only with ``cfe.track`` and the DD settle time, and a write before
       then returns the equalizer to CMA. A separate DD start control in
       ``nsy_eq``, as proposed, is not built.
     - ``test-sup`` DD-LMS gear case writes the bit in ``SUP_TRACK`` and
       passes (35,099 checks). The previous sequencing fails the checker
       assertion ``a_dd_after_cfe_gear`` in it.
   * - D2
     - The interval before the DD start runs the CMA acquisition setting,
       not the CMA tracking setting of the measured runs, and no run
       separates the taps from the carrier gear.
     - should fix
     - ``nsy_eq`` has the control ``dd_wait``, and ``nsy_sup`` gears the
       equalizer to its tracking setting at carrier lock in every format and
       holds ``dd_wait`` high until the DD start, so the interval runs CMA
       tracking. Chain runs at the earlier revision placed the faults of the
       DD chain runs in the CMA acquisition step of the interval, not in the
       DD update (``nsy_eq`` chapter, Verification).
     - ``test-sup`` DD start case, ``test-eq`` case ``dd_wait``, ``cmp-eq``
       cases ``random_cfg`` and ``track_switch``, ``test-top-chain`` and
       ``test-top-chain-cma``.
   * - D3
     - The carrier settle counter starts at ``SUP_CMA``, so when it has
       expired at carrier lock the DD start falls at carrier lock again.
     - should fix
     - A DD settle counter of 8,191 clean ticks runs from the entry to
       ``SUP_FRAME`` and the DD start also waits for it.
     - ``test-sup`` DD-LMS gear case with the carrier settle time spent in
       ``SUP_CARRIER`` passes.
   * - D4
     - A DD start at a fade onset lets the ``nsy_eq`` DD settle run out in
       the fade, so DD updates resume after the hold with a stale ψ. The same
       follows every fade in DD tracking.
     - should fix
     - A faded beat loads the DD settle counter, which counts only while the
       DD hold is over, and the held windows of a pending settle load ψ from
       ``nsy_cpe``, so DD updates resume after the hold and 64 settling
       windows with a fresh phase reference.
     - ``test-eq`` case ``dd_hold`` and ``cmp-eq`` cases ``dd_hold`` and
       ``random_cfg``, bit for bit against the model.
   * - D5
     - In DP modes CMA now runs into ``SUP_TRACK``, so the degenerate
       detector can reload the Y row while LLRs are delivered. An ``ortho``
       reload after the DD start keeps the old ψ and starts no settle.
     - should fix
     - The equalizer leaves the CMA setting at carrier lock in every format,
       so the detector stops there. A Y row reload, by the detector or by
       ``ortho``, loads the DD hold and settle counters, so ψ of both rows is
       taken again from ``nsy_cpe`` and settles before DD updates resume.
     - ``test-eq`` case ``dd_hold`` with ``ortho`` runs, ``cmp-eq`` case
       ``dd_hold``, ``test-top-dp-degenerate``.
   * - D6
     - ``EQ.DD_LMS`` was missing from the fields ``nsy_sup`` reads, and the
       gear had no set and clear rule or timing.
     - should fix
     - The ``nsy_sup`` chapter lists the field and defines the gear
       register and the clock in which the bit is read.
     - None needed.
   * - D7
     - The DD start lies outside the acquisition budget, and no run measures
       the BER across it.
     - note
     - The acquisition budget states that frames are delivered in the CMA
       acquisition setting before the DD start.
     - Not run.
   * - D8
     - A VV flag that clears in ``SUP_TRACK`` restarts nothing with the
       reset ``loss_mask``, so DD-LMS keeps updating on wrong decisions.
     - note
     - The DD start condition includes the VV lock flag, so ``dd_wait``
       rises while the flag is clear and the equalizer tracks by CMA until it
       is set again.
     - ``test-sup`` DD start case (VV flag cleared and set again in
       ``SUP_TRACK``), checker assertion ``a_dd_after_cfe_gear``.

Y row reload report and DD wait
-------------------------------

The ``nsy_eq``, ``nsy_sup``, ``nsy_cpe`` and ``nsy_cfe`` chapters with the
reload report, the reload mark, ``dd_wait`` and the DD refresh were reviewed
before the RTL was final. The review read the chapters only and ran nothing.
The rows are numbered E1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - E1
     - DP-QPSK with pilots off. A reload clears resolved in ``nsy_cpe``.
       When the new Y lane needs no rotation, the next preamble hits give
       zero quadrants, ``nsy_fsy`` makes no hand-over, and both streams stay
       erased until the next fade or restart, while every lock flag stays
       set.
     - high
     - After carrier lock a reload comes only from ``ortho``, that is from a
       degenerate report of ``nsy_fsy``. The hit that follows a degenerate
       report now makes a hand-over even with zero quadrants, so
       ``nsy_cpe`` is resolved again at the next preamble. ``nsy_fsy`` also
       updated the degenerate flag only at hits that made a hand-over, not at
       every hit as its chapter states, and now follows the chapter.
     - ``test-top-dp-degenerate-pilots-off`` (resolved at the next hit, BER
       recovered), ``test-fsy`` and ``cmp-fsy``. Whether its new lane needed
       a rotation was not recorded.
   * - E2
     - DP-QPSK at BER 1e-3 with pilots on. The reload clears the one
       resolved flag of ``nsy_cpe``, so the first pilot report decides both
       lanes alone, also the X lane that did not change. A wrong single
       pilot rotates it until four pilots confirm a correction.
     - low
     - Not fixed. A resolved flag per lane is not built. Listed in the
       known issues.
     - Not run.
   * - E3
     - The field table gave ``eq_sts_t.reload`` for every reloading beat,
       the section for the first beat of a run only.
     - low
     - The field text now refers to the run, as the section does.
     - ``cmp-eq`` and ``test-eq`` compare the pulse with the model.
   * - E4
     - Verification chapter, known issues and these rows still described
       the CMA default and the open D rows.
     - medium
     - Updated with this change.
     - None needed.

Timing gear steps, second review
--------------------------------

The nsy_tr chapter after the fixes of the first review was reviewed again
before the RTL was final. The findings were not fixed in this release. The
rows are numbered U1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - U1
     - At 4 samples per symbol with the shifts the chapter recommends
       (28.125 MBaud, D = 64, (8, 20) to (11, 26)), each dwell is about two
       time constants of the loop instead of four, so about four times the
       pull-in kick the rule was sized for is left at the first step.
     - should fix
     - Not fixed. The proposed fix forms the dwell exponent from ki plus the
       samples-per-symbol offset.
     - ``test-top-stamp-d64-narrow`` runs the reset shifts at D = 64 and
       passes. The recommended shifts at 4 samples per symbol are not run.
   * - U2
     - With ki 0 to 2 an unsigned exponent ((ki + 1) >> 1) - 2 wraps, so
       the dwell is never reached and the gear stays at acquisition until
       the next flush.
     - note
     - Not fixed. The chapter should state the exponent as
       max(ceil(ki/2), 2) - 2.
     - None. No test writes ki below 3.
   * - U3
     - The bound checker asserts a dwell count of at most 2^ceil(ki/2), four
       times the present dwell, so a counter that overshoots the dwell
       passes it.
     - should fix
     - Not fixed.
     - ``test-tr`` ``gear`` counts the steps and the beat of each.
   * - U4
     - A tracking shift written under lock in mid-step is taken at the end
       of the dwell under way, which can be the next beat, not one dwell
       after the write as the chapter says.
     - note
     - Not fixed. The recurrence, which the model follows, is exact.
     - ``cmp-tr`` through the recurrence.
   * - U5
     - A step can be taken on the first beat of a fade, so the loop leaves
       the fade at the narrower gear.
     - note
     - None needed. The previous dwell was spent with the loop closed.
     - ``cmp-tr``.
   * - U6
     - A long fade before the tracking gear leaves the timing error to be
       pulled in at whatever gear has been reached.
     - note
     - Not built. A return to the acquisition gear after a fade longer than
       a set length would cover it.
     - None.

Anti-alias filter of nsy_tr
---------------------------

The anti-alias filter ahead of the T/2 interpolators was reviewed from the
nsy_tr chapter and its table generator before its RTL was final. The
reviewer recomputed the coefficient sets, band edges and response figures
and the latencies that other chapters budget, and found them in agreement.
The rows are numbered A1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - "Beats and windows" still defined window w over input beats w and
       w+1, so a model that counted the latency case in input beats
       expected the first step move two beats early.
     - low
     - Fixed. Windows are formed of filtered beats, and the latency case
       counts its window and loop beats as filtered beats, with the first
       move on the clock of input beat B+22.
     - ``test-tr`` ``latency``, ``cmp-tr``.
   * - A2
     - The chapter said the folded band covers the whole upper half of the
       input band at 4 samples per symbol, where it spans 1.375 Rs to 2 Rs,
       against its own stopband table.
     - low
     - Fixed in the text.
     - None needed, the table and the generator were right.

Fade ride-through review
------------------------

The changes to the carrier loop in fades, to fade detection in the sweep and
to the lag sums of nsy_pol were reviewed from the nsy_sup, nsy_pol and
nsy_cfe chapters before the RTL was final, in three rounds, the second and
third also covering the window-length rescale of nsy_cfe and the fixes of
F1 to F3. The review read the chapters and ran nothing. The rows are
numbered F1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - DP-QPSK at 2.5 GBaud and 9.8 dB with a complete held rate. A 10 dB
       fade of 570 µs, inside the reset ``holdover_max``, adds h over 5,566
       windows, and with the estimator noise at 9.8 dB h walks F by about
       4.3·10^-3 cycles per symbol, against 4.6·10^-5 for the largest
       Doppler rate with F held, so about a third of such fades miss the
       QPSK recovery limit.
     - medium
     - ``nsy_sup`` keeps ``cfe.loop_en`` high in fades only with
       ``dec_log2`` of 4 or more and lowers it in fades below that, so F is
       held at D = 1 to 8 (nsy_sup chapter, Controls per state).
     - ``test-sup`` checks ``cfe.loop_en`` low in ``SUP_HOLDOVER`` and in an
       acquisition fade at ``dec_log2`` 2 and high in ``SUP_HOLDOVER`` at 6,
       and passes. The proposed run of ``test-top-fade-long`` with both fades
       after h is complete was not made.
   * - F2
     - The frequency report and the interface chapter say the value is held
       in a fade, but with the held rate added F, and with it
       ``freq_report``, changes at every window close in the fade.
     - low
     - Both chapters now say that from D = 16 up the reports in a fade and
       its guard are extrapolated by the held rate and leave ``FREQ_HELD``
       set.
     - The ``test-sup`` held-report case checks ``freq_held`` in and after a
       fade. No test takes reports in a fade with a complete held rate.
   * - F3
     - ``SUP_FADE`` is a tunable, so levels written for a new symbol rate
       before the retune apply at the next frame boundary to the link still
       locked at the old rate, where the higher levels can reopen a window on
       the power dip after a fade.
     - low
     - The chapter has software write ``SUP_FADE`` after ``COMMAND.RETUNE``,
       when the unit has no frame lock and the write applies at once.
     - None. ``test-top-fade-slow`` writes the levels before the first
       acquisition.
   * - F4
     - The rescale takes w with the gains at beat c + 22, but each window's
       own length is taken at beat s + 12, so 1 to 4 windows of the old
       length run with r already scaled to the new one. At D = 64 on the
       largest rate, ``win_log2`` 5 to 10 leaves F about 4.0·10^-3 cycles
       per symbol off, above the QPSK recovery limit, until the first
       1,024-beat window closes.
     - low
     - The estimator carries the length exponent of each window with its
       close, and the rescale and N take it from there. Only the gains are
       taken at beat c + 22.
     - ``cmp-cfe`` (40 checks) passes with the model taking the length from
       the window, and ``test-cfe`` ``window_ramp`` changes 32 to 16 beats
       on a ramp of 2·10^-7 and passes (largest error 6.6·10^-5 after the
       change, 3.3·10^-4 without the rescale on an earlier revision). No
       case changes to a longer window on a ramp.
   * - F5
     - The loop schedule gives the rescale no stage. Folded into stage 24 it
       puts a shift of up to 8 places in front of the three-operand 40-bit
       sum of U and r.
     - note
     - Not fixed. The rescale is combinational in front of the stage-24
       sum. The proposed fix places it in stage 23, where the values of the
       previous window are final.
     - None. No synthesis of ``nsy_cfe`` was run on this revision.
   * - F6
     - With F held below D = 16 and h added from D = 16, a QPSK fade still
       misses the 3.9·10^-3 recovery limit inside the reset
       ``holdover_max`` at D = 8 and above: after about 4.3 ms held at
       225 MBaud, 2.9 ms with h at 112.5 MBaud (DP-QPSK, 9.8 dB) and 6.3 ms
       at 28.125 MBaud (12 dB).
     - note
     - The known issue on Doppler ramps in fades gives the bounds of both
       paths. ``holdover_max`` in symbols is not built.
     - None. The figures are the review's loop-model estimates.
   * - F7
     - ``test-top-fade-doppler-steep`` runs at D = 1, where F is held in
       every fade, so it cannot pass even with a complete held rate, and
       its known-issue reason named the incomplete held rate.
     - low
     - The known issue and ``dv/known_failing.txt`` now give the hold at
       D = 1 as the reason. A steep case at D = 64 with the fades after h is
       complete is not built.
     - ``make test-top-fade-doppler-steep`` fails as listed.

Unlock windows
--------------

The unlock window that ``nsy_sup`` reports to ``nsy_llr`` in converter-beat
tags, in place of the erase level, was reviewed from the chapter text. The
rows are numbered U1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - U1
     - A window held after its end reopens on a flag whose edge comes before
       the held onset, for example VV (age 93 ticks at S = 2.88) falling
       after the smoothed timing flag has opened and ended a window. The
       onset was kept, so about 22 ticks of symbols on which VV failed left
       with LLRs.
     - high
     - A reopen takes the earlier of the held onset and the falling edge, as
       an open window does.
     - ``test-sup`` ends a timing window and reopens it within the hold by
       a VV flag, whose edge becomes the onset. Passes, and fails with the
       held onset kept in a copy of the RTL.
   * - U2
     - A dwell run that spans a fade kept the tag of its first tick from
       before the fade. After a fade of 73 to 146 µs at D = 1 the edge was
       more than 2^15 tags old, the tag test aliased and nothing was erased
       until the tags wrapped.
     - high
     - A tick with the flags frozen makes its own tag the first tag of the
       run, so a run that spans a fade takes its edge from the last frozen
       tick.
     - ``test-sup`` runs a VV dwell of 100 ticks across a fade and its
       guard and checks that the onset is at most the dwell and the age
       behind the deciding tick. Passes, and fails with the rebase removed
       in a copy of the RTL (2,152 tags against at most 700).
   * - U3
     - The flags stay frozen for the 256-tick guard after a fade, so a loop
       that does not relock is seen only after it. For VV at S = 2.88 about
       900 symbols after the fade end keep their LLRs.
     - medium
     - Not fixed. The chapter states the gap and the known issues list it.
       Freezing by the tag that a status describes is not built.
     - None.
   * - U4
     - Rule 1 set the onset to 0 on the assumption that the tags restart
       with the flush. A branch that keeps ``nsy_ain`` running through a
       restart would leave every beat outside the window until the tags
       wrap.
     - high on merge
     - From the flush until the window ends the onset trails 16,384 tags
       behind the newest tick, which holds whether or not the tags restart.
     - ``test-sup``, whose tags run on through the flush, checks the onset
       16,384 tags and at most 3 ticks behind the newest tick in
       ``SUP_AGC`` after a retune. Passes. The chain tests restart the
       tags.
   * - U5
     - The chapter gave misses at the reset dwells for timing and VV only,
       and the VV alignment at dwells of 4 had no slack at S = 2.
     - low
     - The chapter gives the misses of every flag at S = 2, 2.88 and 4, and
       the VV alignment at dwells of at most 4 from S = 2.5 and 2 at S = 2.
     - ``test-top-unlock-align`` runs dwells of 4 at S = 2.88, and
       ``test-top-unlock-dwell`` measures the VV onset miss at the reset
       dwells (314 symbols against 286 to 314 computed). Both pass.
   * - U6
     - The edges were verified nowhere.
     - low
     - ``test-top-unlock-align`` checks the VV edges against the channel,
       and ``test-sup`` checks exact VV edges, the reopen, the trailing
       onset after a flush and a run across a fade. The other flags are
       not checked against the channel (known issues).
     - ``test-top-unlock-align`` and ``test-sup`` pass.

Frame numbering through reacquisition
-------------------------------------

The frame count kept through a restart of nsy_sup, the coast beats and the
numbering at a detection were reviewed from the nsy_fsy, nsy_sup, nsy_llr
and nsy_ain chapters before the RTL was final. The review read the chapters
and ran nothing. The rows are numbered N1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - N1
     - 2.5 GBaud, D = 1, F = 1,024, signal present across a restart. The lag
       after the flush is about 1,900 symbols and a detection can come
       before the catch-up has cleared it. The coasted frame then ends at
       the coast position, its later codewords are never placed, and with
       a lag above 2F a frame number never appears.
     - high
     - A preamble in search is taken only while the lag is 0, so the
       count's position of the beat is ``P``, one correction suffices and
       the jump that nsy_llr sees is the drift alone.
     - ``cmp-fsy`` cases ``keep_restart`` and ``keep_restart_drift``
       (2,400 symbols lost in the restart, frame numbers against the
       transmitter over the whole run), ``test-top-holdover-expiry``.
   * - N2
     - F = 1,024, N_cw = 128, count 200 symbols behind the signal at the
       detection. The detection starts the next frame, the coasted frame
       ends normally at position 823, one codeword is discarded as a
       leftover and one is never opened.
     - high
     - A preamble found with the count behind is not a detection. It turns
       into lag, the coast runs through the rest of the frame, which
       nsy_llr delivers whole, and the next preamble is detected with a
       drift near 0. No change to nsy_llr was needed.
     - ``cmp-fsy`` ``keep_restart_drift`` and the chain tests run the rule.
       No test forces the count behind by more than a frame leftover.
   * - N3
     - 2.5 GBaud, +50 ppm, F = 1,024, a complete loss of 7 ms. The count
       falls 802 symbols behind, the drift aliases to -222 and the number
       is one too low with no flag.
     - high
     - ``renumbered`` follows a bound on the drift as well as the measured
       drift. The coasted count adds 8 symbols per coast beat, the gap of
       each restart and an allowance of 4 symbols per restart, and once it
       reaches ``F x 2^11`` (122 ppm of the coasted symbols reaching F/4)
       the flag is set. The drift is summed over the preambles taken since
       the last verified one and judged at the next verify hit, because a
       first run of ``test-top-holdover-expiry`` took a false preamble in
       the loss, moved the count by more than F/4 and set the flag although
       the numbers after the reacquisition were right.
     - ``cmp-fsy`` ``keep_restart_drift`` sets the flag from the measured
       drift (320 symbols), and ``keep_restart_bound`` from the bound after
       70 kept restarts with the numbers right.
   * - N4
     - 2.5 GBaud, D = 1, complete loss with a restart every 5 to 11 µs. The
       gap taken from tags alone misses the sample index and mu of the two
       beats, a bias of about -2.4 symbols per restart.
     - medium
     - The gap is the difference of the symbol times formed from the tag,
       ``sidx`` and the upper bits of ``mu`` at a sixteenth of a converter
       sample, scaled by ``coast_shift``. The table gives a row at
       3.6 GBaud and the time to the flag.
     - ``cmp-fsy`` compares the gap arithmetic with the model, and
       ``test-top-holdover-expiry`` runs a complete loss with step-timeout
       restarts at 2.88 samples per symbol.
   * - N5
     - ``REACQ`` is raised at the restart, before the detection that sets
       or clears ``RENUMBERED``, and a later detection cleared the bit
       before software could read it.
     - medium
     - ``RENUMBERED`` stays set until a retune or a clear of
       ``CTRL.ACQ_EN``, and the chapter has software read it at the
       ``LOCK`` interrupt after a reacquisition. An interrupt cause of its
       own is not built (known issues).
     - ``cmp-fsy`` ``keep_restart_drift`` checks the bit held to the end
       of the run.
   * - N6
     - The nsy_llr noise estimate and the nsy_ain loop state survive a
       restart that keeps the count, and neither chapter said so.
     - low
     - Both chapters state what such a restart leaves in place. The estimate
       is not cleared, because the LLRs stay zero until the loops lock and
       the first new block replaces it after 64 qualifying beats.
     - None beyond ``test-top-holdover-expiry``, which checks the decisions
       after the reacquisition.
   * - N7
     - The nsy_fsy verification text still said that search tags nothing and
       gave no case for a kept flush, a lag or an ambiguous detection.
     - low
     - The checker text and the bound checker cover coast beats and the
       count ``P + Λ``, and the case table names the kept-restart cases.
     - ``test-fsy`` holdover case (coast beats), ``cmp-fsy`` kept-restart
       cases, ``make formal-fsy``.

Pilot report gate, exchange mark and window gains
-------------------------------------------------

The ``nsy_fsy`` and ``nsy_cpe`` chapters for the report gate of the pilot
alignment check and the ``realign`` mark, the end of the ``nsy_fsy`` map
correction on the exchange mark, and the ``nsy_cfe`` chapter for the window
offset of the loop gains were reviewed before their RTL was final. The rows
are numbered P1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - A fade shifts the timing by one symbol and the first report after it,
       on a data symbol, resolves ``nsy_cpe`` with a wrong rotation.
       ``nsy_cpe`` takes the ``realign`` of beat b_r with its output beat
       b_r + 10, so beats b_r + 1 to b_r + 9 leave with correct tags, the
       wrong rotation and no erasure.
     - high
     - ``nsy_fsy`` erases its output beats b_r + 1 to b_r + 9 itself. The
       stronger rule, erasing every beat for which the check gate disagrees,
       was built and removed again, because with it
       ``test-top-fade-pilot`` failed: after the 10 dB fade, which shifts
       nothing, 164 LLRs were zero from the decisions due (38 without the
       rule) and one run of zero LLRs lay past the resume point. The span
       before the step keeps the rotation of the first report and is listed
       in the known issues.
     - ``test-fsy`` shift gate cases (SP-BPSK and SP-QPSK) compare the erase
       bits of every output beat and the ``realign`` beat with the
       testbench's own sums, and the fade gate cases require no erasure
       without a shift. ``cmp-fsy`` compares every output beat with the
       model. All pass.
   * - P2
     - After a realign the step leaves the pilot bits untrusted until the
       frame wraps, so ``nsy_cpe`` stays unresolved until the next preamble
       hit. At F = 262,144 that is up to about 261,000 symbols of erasures,
       far beyond one pilot interval.
     - medium
     - The step of the check keeps the pilot bits trusted. When Δ = +1
       passes a pilot position the registers shift once more, and when
       Δ = -1 repeats the pilot of lane 7 they do not shift for it. The
       first report after the realign resolves the streams again.
     - ``test-fsy`` pilot realign and shift gate cases require reports
       between the realign and the next wrap, each with the transmitted
       sign, and ``cmp-fsy`` ``pilot_realign`` cases compare every report
       with the model.
   * - P3
     - A slip inside the check drops it without a realign, and later reports
       from the shifted tags reach the resolved ``nsy_cpe``.
     - medium
     - No change. The slip also withdraws the trust of the pilot bits, so no
       report follows until the frame wraps, where the preamble hit steps
       the position and hands over after the fade, which clears the
       windows. One report before that hit cannot confirm a correction.
       The rotation of the first report and the shifted tags stay until the
       hit without erasure, which the known issues list.
     - None. No case drops a check by a slip.
   * - P4
     - A map request that only changes the delays raises no exchange mark,
       so with ``FSY.MAP_LEAD`` at 16 the beats s + 22 to s + 53 leave with
       stream Y one symbol off against X.
     - medium
     - Not fixed. A mark of every map change would have to come from
       ``nsy_eq`` through ``nsy_cfe`` and ``nsy_cpe``. The known issues
       list the span of ``|MAP_LEAD - 48|`` beats.
     - None. The ``map_lead`` cases of ``test-fsy``, ``cmp-fsy`` and
       ``test-top-dp-swap-lead`` have an exchange.
   * - P5
     - With the reset gains, windows of 64 and 128 beats settle in 4,502 and
       8,982 beats from Rs/16, far beyond the 2,230 beats of W = 32 for
       which the carrier step timeout of ``nsy_sup`` is set, yet the chapter
       kept ``win_log2`` 6 and 7 in the acquisition range.
     - medium
     - The chapter gives 2 to 5 as the acquisition range with the reset
       gains and the shifts that acquire at W = 64 and 128 (l = 0).
     - ``test-cfe`` ``window_lengths`` runs every length of the table with
       the reset gains in the unit and passes. No acquisition through
       ``nsy_sup`` at 64 or 128 beats was run.
   * - P6
     - The new flows had no test of the beats around a realign, of a check
       dropped by a slip, of a delay-only map with another lead, or of a
       realign and a hand-over on the same ``nsy_cpe`` beat.
     - low
     - The erase check of P1 and the steps of +1 and -1 over a pilot
       position (P2) were added. The other cases are not built.
       ``cmp-cpe`` sets ``realign`` at random on about one report in a
       hundred beside random hand-overs, so the two can meet but are not
       made to.
     - ``test-fsy`` and ``cmp-cpe`` pass.

Frame length in the nsy_llr configuration
-----------------------------------------

The ``frame_len`` field of the nsy_llr configuration and the rule by which a
flush tells a frame's leftover from the frame length were reviewed from the
nsy_llr, interface and registers chapters after the RTL was committed. The
review read the chapters and ran nothing. The rows are numbered L1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - SP-BPSK, F = 1,024, pilots off, N_cw = 256, a retune at frame
       position 1,000. The interface chapter still said that the flush
       delivers the leftover as a known issue, and that a leftover being
       dropped at the FIFO counts as a dropped codeword, while nsy_llr
       discards it into ``discard_count``. Row T4 pointed to that sentence.
     - medium
     - The interface chapter states the discard and the count, and row T4
       names the change and its tests.
     - ``test-llr`` and ``test-top-range-retune`` pass on the integrated
       revision.
   * - L2
     - The ``discard_count`` row, the FIFO section and the status timing did
       not name the discard at a flush.
     - low
     - All three name it, with the first edge with ``flush`` high as the
       placement edge.
     - Wording.
   * - L3
     - ``frame_len`` 64 or less and pilots on with spacing 0 fall back to
       ``k_end`` in the RTL and the model, while the chapter named only
       ``frame_len`` 0, and did not say that the quotient wait applies with
       pilots off.
     - low
     - The chapter states the fallback conditions as built and what the
       fallback serves in the block.
     - Wording.
   * - L4
     - The quotient window was given as the 20th clock, the 21st, and
       "after the field last changed".
     - low
     - The known issue counts from the registered value (21st clock, 22nd
       after the port), as the chapter and RTL do.
     - Wording.
   * - L5
     - No test lengthens the frame at a flush in its leftover, so a one-clock
       change in the timing of the mode fields at a retune would pass CI.
     - low
     - ``test-top-range-retune-len`` retunes from F = 1,024 to 2,048 and
       back with pilots off and at 64, every flush in a leftover, two of
       them in the first frame after a flush, and checks the mode fields at
       the nsy_llr port in the first two flush clocks. ``test-llr`` has the
       same lengthening at the unit. No timing fault in nsy_csr was run
       against it (known issues).
     - ``test-top-range-retune-len`` (89 checks) and ``test-llr`` (77)
       pass.

Held value of the timing holdover (withdrawn)
---------------------------------------------

A held value H for the ``nsy_tr`` holdover, taken at the first beat of every
holdover and loaded by a later holdover that finds no long-window result,
was reviewed from the ``nsy_tr`` chapter before it was merged. It made
``test-top-fade-long`` pass. The review showed that H carries the settling
error of the loop without a bound, so the change was withdrawn and the
chapter, RTL and model keep the integrator as it stands when no long-window
result is usable. The rows are numbered H1 onwards.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - 2.5 GBaud, +50 ppm. A 20 µs fade 7,600 beats after ``track`` rises,
       with the integrator 1.1 ppm high, sets H. A 200 µs loss 6,000 beats
       after it loads H and drifts -0.55 symbol, so the loop relocks on the
       neighbouring symbol. More than 1 ppm in H passes half a symbol in
       200 µs, and 0.34 ppm over the reset ``holdover_max``.
     - high
     - Change withdrawn. A long window that a ridden-through fade does not
       restart, so that a result exists 2^15 beats after ``track`` rises,
       is proposed and not built (known issues, ``test-top-fade-long``).
     - ``test-top-fade-long`` passes on this revision without the held
       value (29 checks), not traced further.
   * - H2
     - A first fade while the gear still steps sets H from an integrator
       that still carries the pull-in, and a later loss reuses it where the
       loop had settled since.
     - medium
     - Change withdrawn.
     - None.
   * - H3
     - The ``nsy_fsy`` chapter and the architecture bound the holdover
       frequency at 0.5 ppm for the coasted count, which an unbounded H
       breaks.
     - medium
     - Change withdrawn. The same bound is assumed by a holdover that holds
       an unsettled integrator (known issues).
     - None.
   * - H4
     - The span without a long-window result was stated at 2.5 GBaud only
       (36 µs at 3.6 GBaud, 4.66 ms at 28.125 MBaud), the load rule of the
       recurrence could be read as loading H on every beat, the first
       holdover was left out, and the drift figures did not reconcile.
     - low
     - The spans at both ends of the rate range are in the known-issues row.
       The other points lapse with the change.
     - Wording.

AGC fade restore, degenerate pairs, settle wait and FIFO writer
---------------------------------------------------------------

The ``nsy_ain`` chapter for the fade restore of the gain average, lock run
and attack age, the ``nsy_fsy`` and ``nsy_eq`` chapters for degenerate pairs
on either polarization, the ``nsy_sup`` chapter for the equalizer and
carrier settle before SUP_TRACK, and the ``nsy_llr`` chapter for the FIFO
writer of up to four beats per clock were reviewed from the specification
alone.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - DP-QPSK, pilots on, both rows drift onto Y in tracking. After the
       reload the first pilot report is formed against the other
       polarization's pilot sequence and resolves ``nsy_cpe``, so about a
       frame of exchanged LLRs leaves unerased. A pair on X with the X row
       off centre shifts the reloaded stream the same way.
     - medium
     - ``nsy_fsy`` makes no pilot report while its degenerate report is set,
       so only the hand-over of the next hit resolves.
     - ``test-fsy`` pilot cases of a pair on Y, on X crossed and on X one
       symbol early, ``cmp-fsy``, ``test-top-dp-degenerate-pair-y``. All
       pass.
   * - G2
     - DP modes. The dispersion sits on a plateau above ``cma_thresh`` for
       two blocks and then falls. The CMA flag sets in the middle of the
       next block and ``SUP_CMA`` leaves on the settled verdict of the
       plateau while the rows are still separating.
     - medium
     - A settled verdict counts only while the CMA flag is set.
     - ``test-sup`` plateau-then-fall case and ``cmp-sup`` ``dual_plateau``.
       Both pass.
   * - G3
     - DP-QPSK at the reset ``N_cw`` of 16,384. The catch-up after a restart
       that keeps the count places 64 LLRs a beat while the open codeword
       fills the FIFO, so codewords are dropped with ``m_axis_tready`` high.
     - medium
     - A catch-up paced by FIFO room was built and taken out again after
       rows V1 and V2. ``nsy_fsy`` now coasts in real time through a kept
       flush (rows K1 to K4).
     - ``test-top-outage-dp-qpsk-reset-ncw``, ``-fast`` and ``-short``
       pass.
   * - G4
     - D = 1. A held window closes and a new one opens on consecutive
       decisions with a converter gap in the one closed clock, so the new
       window reloads the kept state of the earlier fade.
     - low
     - The kept entry stores its onset and is reloaded only for a window
       with the same onset.
     - ``test-ain`` and ``cmp-ain`` window after a closed window. Both pass.
   * - G5
     - The gain average follows the gain only while the loop is unlocked,
       so it lags a downward ramp. After a complete loss at high SNR a fade
       in the first microsecond restores a gain up to 11 dB too high and the
       window flickers. The same lag kept ``SUP_SWEEP`` in a cycle of fades
       after a holdover expiry inside a loss.
     - low
     - The average is also set to the gain on every overload update.
     - ``test-ain`` and ``cmp-ain`` fade after a return,
       ``test-top-fade-end-restart``. All pass.
   * - G6
     - The ``nsy_ain`` chapter said the decision delay at D = 64 saturates
       the attack age, and its gear case named attack figures of another
       shift.
     - low
     - Figures recomputed, the shift of the case stated.
     - Wording.
   * - G7
     - The interface said no codeword leaves before carrier lock after a
       retune and that a frame detected before SUP_FRAME is never
       delivered, against the ``nsy_llr`` placement rules.
     - low
     - Reworded to the codewords of the new acquisition, with the frame
       whose placement starts within 16 positions.
     - Wording.

Flush registered at the unit inputs and a paced catch-up
--------------------------------------------------------

The chapters for the flush registered at the input of every unit, and for a
catch-up of the coast paced by a room signal from ``nsy_llr`` to
``nsy_fsy``, were reviewed from the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - DP-QPSK at 3.6 GBaud, reset ``N_cw``, pilots off, one codeword per
       frame. The free FIFO words stay at 8 to 16, never reach the room
       threshold, and the catch-up stops short of the restart lag, so no
       preamble is taken and every step timeout adds lag. The block never
       reacquires while the count is kept.
     - high
     - The paced catch-up was taken out (row G3).
     - ``test-top-outage-dp-qpsk-reset-ncw-fast`` reacquires and drops
       codewords, listed known failure.
   * - V2
     - A sink slower than the input, or a long stall after a kept restart,
       holds the room signal low, so the lag never clears, and a saturated
       lag can misnumber frames without ``RENUMBERED``.
     - high
     - The paced catch-up was taken out (row G3).
     - ``test-top-stall`` and ``test-top-holdover-expiry`` pass.
   * - V3
     - A retune from D = 1 to D = 64. ``nsy_cfe`` takes a beat in the
       second port-flush clock, and ``nsy_sup`` scales its residual with the
       new decimation.
     - low
     - ``nsy_csr`` applies the mode fields of a retune one clock later.
     - ``test-csr`` and ``cmp-csr`` retune timing. Both pass. No top-level
       test hits the exact clock.
   * - V4
     - A retune that changes S under frame lock. A frame start in the second
       port-flush clock is stamped with the new ``step_recip``.
     - low
     - As V3.
     - As V3.

Reload mark to nsy_fsy
----------------------

The ``nsy_cpe`` and ``nsy_fsy`` chapters for the Y row reload mark carried
on to ``nsy_fsy``, which then hands over at the next hit and makes no pilot
report until it, were reviewed from the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - J1
     - The reload mark lands on the beats of a hit that hands over.
       ``nsy_cpe`` resolves from the next beat with a quadrant measured
       before the reload, and ``nsy_fsy`` clears the erase bits of the
       reloaded beats, so the reloaded stream can leave unerased with a
       wrong quadrant for up to a frame.
     - medium
     - ``nsy_cpe`` ignores a hand-over within 9 beats after a mark, and
       ``nsy_fsy`` keeps the erase bits from a marked beat on.
     - ``test-fsy`` and ``cmp-fsy`` marks on s-1, s+2 and s+8 of a hit,
       ``cmp-cpe``. All pass.
   * - J2
     - A mark on the beat tagged by the step of the handing-over hit never
       set the reload flag, so pilot reports resumed at once.
     - low
     - Every step that tags a marked beat sets the flag, and only a later
       hand-over clears it.
     - As J1.
   * - J3
     - The interface still said no unit after ``nsy_cpe`` needs the marks.
     - low
     - Both marks are in the interface.
     - Wording.
   * - J4
     - The reload flag was run by no test with a reload that ``nsy_fsy`` did
       not report itself.
     - medium
     - Unit cases and a checker assertion that no pilot is reported while
       the flag is set.
     - ``test-fsy``, ``cmp-fsy`` and ``test-top-dp-bpsk-pair-y`` pass. A
       top-level test that loads a degenerate row in ``SUP_CMA`` after the
       frame is found is not built (known issues).

Coast in real time through a kept flush
---------------------------------------

The ``nsy_fsy``, ``nsy_llr`` and ``nsy_sup`` chapters for the free coast,
in which ``nsy_fsy`` counts the converter beats of ``nsy_ain`` through a
flush that keeps the frame count and tags an erased coast beat for every 8
symbols, were reviewed from the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - K1
     - A second kept flush that reaches ``nsy_fsy`` after step 0 and before
       step 1. Read as written, the kept state was the one that the flush
       before left, without the free steps that had already left the unit,
       so frames would repeat and the whole restart lag would come back as
       catch-up.
     - medium
     - The kept state below 8 accepted beats is the state as it stands,
       with the free steps.
     - ``cmp-fsy`` coast cases with kept flushes at 7 and 8 beats. Pass.
   * - K2
     - DP-QPSK at 3.6 GBaud, ``N_cw`` of 16,384, pilots off. The reader has
       no spare clock but at preambles, and a restart that leaves 32
       symbols of catch-up, with the two clocks before the first free step,
       places about 8 words above the read rate, the limit of the write
       buffer.
     - medium
     - The free coast starts four beats ahead, which leaves a catch-up or
       lead of -16 to +8 symbols after step 1 at D = 1, and the ``nsy_llr``
       chapter states the margin.
     - ``test-top-outage-dp-qpsk-reset-ncw``, ``-fast`` and ``-short``
       pass with no drop. No run with pilots off and F = 262,144 at +50
       ppm was made.
   * - K3
     - A step timeout shorter than the refill after a flush restarts the
       free coast over and over before step 0. The gap is measured modulo
       2^24, so after 65,536 converter beats the lag is lost.
     - low
     - Stated as a limit in the ``nsy_fsy`` chapter and in the known
       issues. The numbering is still judged at the next detection.
     - None.
   * - K4
     - The chapters still called ``nsy_fsy`` a pipeline that moves only on
       its input beats, cited the skip bound from the wrong section, and
       did not state the state of a free step or the port of ``nsy_ain``.
     - low
     - Reworded.
     - Wording.

Sweep check
-----------

The ``nsy_sup`` chapter for the sweep check, which averages 16 lag estimates
after the sweep and restarts an acquisition whose carrier loop has locked on
an alias, was reviewed from the specification alone. The check first tested
the averaged residual against the range of the carrier loop. Rows S1 and S2
led to the test against the frequency of the locked loop.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - SP-QPSK at 28.125 MBaud under the largest Doppler ramp. After
       ``cfe.track`` rises the loop follows the residual past Rs/8, and a
       test against the range restarts an acquisition that tracks
       correctly, about 9,000 symbols before its frame lock.
     - medium
     - The block is compared with ``cfe.freq`` while the frequency and VV
       flags are set, so a loop that follows the carrier passes at any
       residual.
     - ``test-sup`` loop locked beyond Rs/8 on the residual, ``cmp-sup``.
       Pass.
   * - S2
     - The false lock of the defect lies 0.006 Rs outside Rs/8, about one
       standard deviation of a block, so a test against the range passes it
       in about one block of eight, and a residual 2 standard deviations
       inside the range fails in one block of 40.
     - medium
     - As S1. A correct lock and an alias now lie about 25 standard
       deviations apart.
     - ``test-top-return-false-lock`` (seeds 1 and 3) and ``test-sup``
       alias cases in SP-QPSK and SP-BPSK. Pass.
   * - S3
     - At S = 2 the wait for two blocks and the flush exceed the margin of
       the acquisition budget, by more than the chapter stated.
     - medium
     - Not fixed. A sliding sum over the last 16 windows would halve the
       wait. Listed in the known issues.
     - None at S = 2.
   * - S4
     - A block spans 16 windows of ``POL.ACC_LOG2``, so a larger window
       lengthens the wait in proportion.
     - low
     - Stated in the chapter and the known issues.
     - None.
   * - S5
     - At D = 1 the lag angle of noise is uniform, so blocks of noise in a
       complete loss would fail the range test and restart the sequence
       every block.
     - low
     - With the frequency and VV flags required, blocks of noise decide
       nothing.
     - ``test-sup`` block with the carrier flags clear,
       ``test-top-holdover-expiry``. Pass.
   * - S6
     - The statistics and registers named only the step timeout as the
       source of ``ev_timeout``.
     - low
     - The counter, statistic and interrupt rows name the failed check.
     - Wording.

DP stream pairing
-----------------

The ``nsy_fsy``, ``nsy_eq`` and interface chapters for the pattern B check
over -3 to +3, the unpaired preamble, the map step of the frame count and
map delays of 0 to 3 in ``nsy_eq`` were reviewed from the specification
alone, with one run of ``test-top-return-dp-pair`` seed 44.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - DP-BPSK at 3.6 GBaud after a reacquisition, rows four symbols apart
       (seed 44). Every preamble is unpaired, both streams stay erased, and
       a Y row reload rebuilds the same two rows.
     - high
     - Not fixed. The reload after an unpaired detection was tried and left
       out. Wider offsets and map delays, or a reload that centres the X
       row first, are the candidates. Listed in the known issues.
     - ``test-top-return-dp-pair`` seed 44, listed known failure.
   * - P2
     - A hit that pairs against a map that is not the identity, after a Y
       row reload, composes a map whose common delay moves both streams,
       while the map step assumes the pattern A stream moves by ``d``.
       Tags can then lie up to 3 symbols off for up to four frames.
     - high
     - Not fixed. Listed in the known issues with the proposed fix (a map
       step from the change of the A stream's delay in the composed map).
     - None.
   * - P3
     - At a hit with a map step, beat ``s - 1`` keeps its old tags while
       the hand-over cleared its erase bits, so stream ``a`` of that beat
       left σ symbols off its tags with nonzero LLRs.
     - medium
     - That beat leaves with every erase bit set.
     - ``cmp-fsy`` and ``test-fsy`` DP cases with rows three symbols apart.
   * - P4
     - Pilots off, streams resolved, a slip inverts stream ``a`` and B is
       missed at the next hit. The unpaired hit hands nothing over, so the
       inverted stream leaves for one more frame.
     - low
     - Not fixed. Listed in the known issues.
     - None.
   * - P5
     - The ``nsy_eq`` and ``nsy_cpe`` chapters still said pairs are found
       up to two symbols apart and that a delay change repeats or drops up
       to two symbols.
     - low
     - Reworded.
     - Wording.

