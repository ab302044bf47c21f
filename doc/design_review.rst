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
     - None in the RTL. The ``nsy_cpe`` chapter states the limit, and a
       wrong single decision is corrected by the windows of four reports
       that follow.
     - ``test-cpe`` map_boundary (N = 64) checks resolution from the first
       report after B.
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
