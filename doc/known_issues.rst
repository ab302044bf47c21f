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
   * - Acceptance 1, DP-QPSK loss (``make ACCEPT_ONLY=dp-qpsk accept``)
     - In the full mode the RTL BER stays between 5.9·10^-3 and
       8.2·10^-3 from Es/N0 10 dB to 12 dB and falls to 4.2·10^-5 at
       13 dB (116 errors in 2,768,128 bits). The crossing interpolated
       between 12 and 13 dB, 12.36 dB, is a loss of 2.56 dB against the
       1.5 dB target. The floor below 12 dB points to the DP-QPSK tracking
       rows below.
   * - Acceptance 2, fade recovery (``make accept``)
     - At 2.5 GBaud with 10 dB fades from Es/N0 10.79 dB (the BER 10^-3
       point of theory plus the 1.0 dB loss target plus 3 dB) the 20 µs fade
       is met: recovery after 512 symbols and a BER of 8.1·10^-5 from 8,256
       symbols after it, no frame misaligned. The 200 µs fade is missed: the
       flags clear after 4,608 symbols, but no LLR is delivered from 8,256
       symbols after it, 11 codewords are misframed and 3 frame numbers are
       out of order. The BER 10^-3 point of the RTL itself was not measured
       for this run.
   * - SP-QPSK tracking (``test-top-jump-qpsk-half-pi``,
       ``test-top-jump-qpsk-pi``, ``test-top-sweep-alias``)
     - In the tracking gear at Es/N0 12 dB SP-QPSK has a BER of 2.4·10^-2
       before the jump, against 10^-3. The jumps themselves are corrected
       from the pilots (BER 2.4·10^-4 and 1.2·10^-4 from four pilots after
       them). With the carrier at Rs/5 the sweep and the range reduction of
       ``nsy_cfe`` give the right frequency (the reported carrier is within
       11.1 MHz in all 19 reads), but six frames in tracking have a BER of
       0.15 with 12 misframed codewords. ``nsy_cpe`` alone at 12 dB with the
       same phase noise makes 7 symbol errors in 37,328 and no slip
       (``test-cpe`` ``laser_noise``). The fourth-power estimator of
       ``nsy_cfe`` has a noise of about 2.2·10^-3 cycles per symbol per
       window at 12 dB. With a slower tracking gear (kf 5, kr 11) the BER
       before the jump was below 10^-3 for two seeds, but the correction
       after it then failed for one seed of each. The cause has not been
       found.
   * - DP-QPSK tracking (``test-top-dp-qpsk``, ``test-top-dp-swap``,
       ``test-top-dp-offset``)
     - With a rotating random polarization the BER in tracking is 1.54·10^-3
       (31 errors in 23,040) against 10^-3. With swapped streams it is
       5.0·10^-2 with 9 misframed codewords, and with Y one symbol after X
       5.4·10^-2 with 22 misframed codewords. In the swap and offset runs the
       ``nsy_eq`` output, including the stream map, matches its model, so
       the errors arise after the equalizer. The offset run reaches
       SUP_TRACK since the range reduction of ``nsy_cfe``. Whether the
       pattern B check of ``nsy_fsy`` resolves the offset has not been
       established.
   * - ``test-top-fade-doppler``
     - On a carrier ramp of 2.5·10^-7 cycles per symbol squared the BER over
       the decisions due one pilot interval after the two fades is
       1.1·10^-2 and 2.0·10^-2 against 10^-2, and 5 codewords are misframed,
       because the held frequency falls behind the ramp (see the Doppler row
       of the limits).
   * - ``test-top-chain`` sees one decision error
     - Every unit's output matches its model over both acquisitions, and one
       hard decision of 67,016 is wrong at Es/N0 12 dB, in a codeword
       delivered in SUP_FRAME. The test requires zero. At 12 dB theory gives
       about 10^-8, so the error comes from the implementation (clipping of
       the T/2 rails at the reset AGC target is one candidate).
   * - No filter ahead of the T/2 resampling
     - Model runs attributed about 0.37 dB of the SP-BPSK loss at 2.88
       samples per symbol to it. The SP-BPSK loss target is met without it,
       and the filter is not built. At the reset AGC target 0.27 % of the T/2
       rails at the ``nsy_tr`` output reached ±511 in ``test-top-chain``.
       Near 4 samples per symbol the resampling folds the noise between
       1.375 Rs and 2 Rs onto the signal band, at D = 1 in full and at
       D >= 2 above the last halfband passband. With zero linewidth and the
       seed of ``test-top-range-wrap``, ``range-dec 0`` gave 30 wrong
       decisions of 23,024 in SUP_TRACK at 4 samples per symbol (1.8 GBaud)
       against 4 of 23,296 at 2.88 (2.5 GBaud), both at Es/N0 12 dB.
   * - ``test-top-range-wrap``
     - At 1.8 GBaud (D = 1, 4 samples per symbol at ``nsy_tr``) with
       ``NCO_FREQ`` at 1 GHz, 128 of 2,259 decisions in SUP_TRACK are wrong.
       The same seed without the NCO offset fails as well, and at Es/N0
       30 dB it makes no error, so the errors come from noise, not from the
       wrap. The magnitude SNR of the centre samples at the ``nsy_tr``
       output varied from 7.4 to 9.3 dB between runs against 10.8 dB at 2.88
       samples per symbol, which matches the noise folding of the row above.
       The spread between runs has not been explained. The test requires
       zero errors.
   * - ``test-top-range-retune``
     - 19 decision errors in 12,547 hard decisions in SUP_TRACK, where the
       test requires none. 18 of them are in the first codeword delivered in
       SUP_TRACK after the retune of the frame length (2.5 GBaud, frame
       2,048), and every unit model comparison passes, so the loops are
       still settling when the sequencer declares tracking. The codeword
       rules, the cut codewords and the frame numbering pass.
   * - Laser phase noise at low symbol rates (``test-top-range-dec64``,
       ``test-top-stamp-d64``)
     - The range tests use 2 x 300 kHz at every rate. At 28.125 MBaud that
       is Δν·Ts = 2.1·10^-2, a phase walk of about 1.0 rad rms per 8-symbol
       beat, beyond what Viterbi-Viterbi over windows of 8 or more symbols
       can follow in BPSK. ``test-top-range-dec64`` reaches SUP_TRACK, but
       2,688 of 5,358 decisions are wrong and two frames are matched where
       three are wanted. ``test-top-stamp-d64`` does not reach SUP_TRACK
       within 400,000 cycles with its seed, so no stamp is judged. With the
       linewidth scaled to the acceptance ratio the D = 64 run matches three
       frames with 1 wrong decision of 2,560 (``-narrow`` targets below).
       The requirements state no linewidth for these rates.
   * - ``test-top-range-dec2`` to ``-dec32`` and the ``-narrow`` targets
       (outside CI)
     - Decisions wrong in SUP_TRACK at 2 x 300 kHz: 3 of 1,791 at 1.2 GBaud
       (D = 2), 2 of 2,558 at 720 MBaud (D = 4), none at 257 MBaud (D = 8,
       passes), 692 of 1,792 at 200 MBaud (D = 16) and 7,136 of 13,806 at
       60 MBaud (D = 32). At D = 16 and D = 32 the cause is the laser phase
       noise of the row above (Δν·Ts = 3·10^-3 and 10^-2). With the
       linewidth scaled to the acceptance ratio, ``-dec16-narrow`` passes,
       ``-dec32-narrow`` has 3 of 2,309 wrong (3.75 samples per symbol, noise
       folding) and ``-dec64-narrow`` 1 of 2,560. The few errors at D = 2
       and D = 4 vary with the acquisition. Every unit model comparison
       passes in these runs. The tests require zero errors.
   * - ``test-top-range-doppler`` (outside CI)
     - At 28.125 MBaud (D = 64, 2 x 300 kHz) SUP_TRACK is reached, but none
       of the 42 codewords delivered matches a transmitted codeword within
       1/8 of its decisions (laser phase noise as above), so no frame is
       matched and the zero crossing of the ramp at 600 µs is not judged on
       decisions.
   * - ``test-top-fade-slow`` (outside CI), fade detection at D = 64
     - At 28.125 MBaud and Es/N0 11 dB no two frames are matched within
       600,000 cycles (the phase noise above), so the LLR checks cannot run.
       The 10 dB fade of 17.8 µs is detected, but 13 of the 53 ``nsy_fsy``
       output beats from 72 symbols after its start to its end carry no fade
       bit (none is marked outside it). At 4 samples per symbol a large share
       of the decimated beat power is noise, so a 10 dB fade lowers it by
       only about 4 to 5 dB, close to the reset onset level. An onset level
       per decimation band or a detector normalized by the noise floor is
       needed.
   * - ``test-top-fade-long`` (outside CI)
     - With fades of 200 µs (10 dB, then complete loss) both fades are
       detected and erased, the frame numbers are continuous and the BER
       over the decisions due after the fades is at most 8.5·10^-4 (0 and
       6.2·10^-5 from 8,192 symbols plus one pilot interval after them), and
       every model comparison passes. Two codewords of the frame that holds
       the end of the 10 dB fade are delivered before their decisions are
       due with about half their decisions wrong, so they count as
       misframed. Acceptance 2 sees the same at its lower level (row above).
   * - Acceptance 3 missed at 60 MBaud (D = 32) and 28.125 MBaud (D = 64)
       (``test-top-range-acquire``, outside CI)
     - At 2 x 300 kHz no frame is delivered whole and without a wrong
       decision within 1.5 times the limit of 67,584 symbols at these two
       points, and lock is lost and retaken (frame numbers restart). The
       other seven rate points meet the limit with 12,757 to 18,040 symbols.
       The cause is the laser phase noise at these rates, as in
       ``test-top-range-dec64``. With the linewidth at the acceptance ratio
       (7,200 and 3,375 Hz per laser) the same points met the limit with
       10,623 and 11,634 symbols before the last carrier changes. Acceptance 3
       states no linewidth.
   * - Surviving mutants M19, M25 and M26 (``make mutants``)
     - Each is equivalent only in the context of its parent, so a proof of
       the module that holds the line fails and no test can kill it. M19 sets
       ``v3_q`` of ``nsy_sup_sweep`` on a clear. The stale valid leaves
       ``v5_q`` three cycles after the last clear, and ``nsy_sup_seq`` enters
       SUP_SWEEP five cycles after it at the earliest. The proof of
       ``nsy_sup_sweep`` alone fails with the sweep active three cycles after
       a clear, and the proof of ``nsy_sup`` timed out after 2,000 s and then
       failed on stage-4 data registers that the stale valid loads and that
       are written again before they are read. M25 and M26 keep their hand
       arguments (``dv/known_failing.txt``): ``nsy_cpe`` is too large for a
       proof of M25, and the proof of ``nsy_llr`` for M26 failed on a
       difference inside ``nsy_llr_est`` during reset that the mutation
       cannot cause. M04 is proved equivalent, and M17 and M31 are waived
       (``dv/mutants/waived.txt``) because their proofs did not finish.
   * - CI wall time over the ten-minute aim
     - ``bash .ci/run`` took 26 min 41 s on 8 cores in a clean clone, while
       four synthesis runs shared the machine. ``make mutants`` took 682 s of
       it at 8 jobs. Most of a mutant's time is the Verilator build of its
       unit testbench (``test-llr`` built in 280 s and ran in 3 s on a loaded
       machine), and every mutant needs its own build. The runner lints only
       the mutated unit, skips mutants that are proved or waived, and starts
       the slow units first. Build reuse across mutants is not done, because
       Verilator rewrites every output file and no compiler cache is
       installed.
   * - Synthesis and timing of every unit at its current RTL
     - The whole top has not been synthesized. ``nsy_csr``, ``nsy_pol``,
       ``nsy_tr``, ``nsy_fsy`` and ``nsy_sup`` were synthesized at their
       current RTL, ``nsy_cfe`` and ``nsy_llr`` at the previous release,
       ``nsy_ain`` and ``nsy_cpe`` before that, and ``nsy_ddc`` and ``nsy_eq``
       did not finish (implementation chapter). The port paths that fail in
       ``nsy_tr`` (-116 ps), ``nsy_fsy`` (-62 ps), ``nsy_llr`` (-41 ps),
       ``nsy_ain`` and ``nsy_cpe`` start at a register of the neighbouring
       unit at the top and have not been timed there. The gradient stage of
       ``nsy_eq_taps`` is longer with the three-multiply form and has not been
       timed in the flow. ``make pnr`` has not been run.
   * - Area well over the estimate
     - Unit synthesis gives 671,552 cells for ``nsy_tr``, 459,873 for an
       older ``nsy_cpe``, 293,183 for ``nsy_cfe``, 288,607 for ``nsy_pol`` and
       230,044 for an older ``nsy_ain``, and an earlier module run put
       ``nsy_eq`` near 0.95 million, against an estimate of 450,000 to
       600,000 for the whole block. The equalizer's 84 gradient products
       (three per complex tap, previously 112) run at the full beat rate,
       because DD-LMS must be able to update from every window, and the
       sixteen interpolators of ``nsy_tr`` are full-rate Farrow structures.
       ``nsy_eq`` has not been synthesized with the three-multiply gradient.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Capture taps in the symbol domain
     - The capture SRAM taps the sample-domain beats of ``nsy_ain``,
       ``nsy_ddc``, ``nsy_pol`` and ``nsy_tr`` only. It has no tap after
       ``nsy_eq``.
   * - Coverage and mutation of every unit in one CI stage, and formal proofs
       in CI
     - ``make formal-tr`` proves the repacker but runs outside CI. Coverage is
       not measured.
   * - Per-stream ``nsy_cpe`` state across a DP stream exchange
     - ``nsy_fsy`` signals the boundary, and ``nsy_cpe`` erases both streams
       from it until the next pilot report or hand-over, because its unwrap
       and quadrant state do not move with the stream. With pilots off that
       can be up to one frame. The 64 symbols before the boundary at N = 128
       are not erased and can be up to π/8 off. Moving the state with the
       stream needs the boundary at the ``nsy_cpe`` input, a new flow that
       has not been designed.
   * - Front-NCO handover under lock
     - In tracking F is no longer kept in the estimator range, so a Doppler
       ramp can carry the residual past Rs/8 (QPSK) or Rs/4 (BPSK). The
       front-NCO steps under lock that the requirements call for (at most
       Rs/256 each, compensated through the marker) are not built, and the
       front NCO does not move outside ``SUP_SWEEP``. ``freq_report`` keeps
       reporting the extrapolated F during holdover as if it were measured.
   * - Holdover-rate select in ``nsy_cfe``
     - ``nsy_sup`` holds ``cfe.loop_en`` low in fades, so the held rate h of
       ``nsy_cfe`` is never added. A register that selects h for fades, for
       slow symbol rates with a known Doppler ramp, is not built, and h was
       seen to walk F in ``test-top-fade-pilot`` when it was selected.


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
   * - The rest of a frame after a position skip of more than 16 symbols, or
       after an early frame end
     - ``nsy_llr`` closes the open codeword with erasures and drops the
       frame's later codewords, so that frame is delivered short. A skip that
       large needs a preamble step near the largest ``verify_win`` together
       with a slip, and an early end needs the flywheel to return to search.
   * - Model comparison at the top takes nsy_sup and nsy_csr outputs from the
       design
     - There is no model of nsy_sup. The register model of nsy_csr
       (``dv/model/nsy_model_csr.h``, checked by ``cmp-csr``) is not yet used
       by the top-level test.
   * - Frame length, pilots and codeword length change only by a retune
     - ``FRAME_LEN``, ``PILOT`` and ``LLR_NCW`` are mode registers, because
       ``nsy_fsy``, ``nsy_cpe`` and ``nsy_llr`` take them as static between
       flushes. They can become tunables once those units latch them at their
       own frame starts.
   * - A Doppler ramp is not followed through a fade
     - ``nsy_sup`` holds ``cfe.loop_en`` low while a fade is in effect, so
       ``nsy_cfe`` keeps its frequency instead of adding the rate r, whose
       noise at the gains in use walked F by about 35 MHz in a 20 µs fade at
       2.5 GBaud. A ramp that goes on through the fade leaves F behind by the
       rate times the fade length, and recovery within one pilot interval
       needs that product below about 3.9·10^-3 cycles per symbol for QPSK
       and 7.8·10^-3 for BPSK (the VV window of 32 symbols). At the largest
       specified rate of 2.5·10^-7 cycles per symbol squared that is about
       15,600 QPSK symbols of fade (555 µs at 28.125 MBaud, 6 µs at
       2.5 GBaud). The held rate h of ``nsy_cfe``, a mean of r, is not
       selected, because in ``test-top-fade-pilot`` it walked F by about
       100 MHz per 4.4 µs of holdover. ``test-top-fade-doppler`` runs a ramp
       through two fades and fails (see above).
   * - ``nsy_cfe`` gains are not scaled with the window
     - The reset gains suit W = 32. Shorter windows need the larger shifts in
       the chapter's table, and W = 4 with the reset gains diverges. The
       baseline of the held rate is already set in symbols.
   * - Front-NCO steps are undone in F while the carrier loop is off
     - ``nsy_cfe`` removes every marked front-NCO step from F, also before
       ``loop_en`` rises, so the initial load and the sweep steps are undone
       and the loop pulls in the whole carrier offset. Compensating only
       under the loop made acquisition in ``test-top-chain`` about 3,000
       cycles faster, but carrier lock then came before the loop had settled
       and 19 decisions in the first frames of ``SUP_TRACK`` were wrong. The
       same rule in nsy_sup (``cfe.front_step`` zero) gave 19 decision errors
       in ``test-top-chain`` and 103 after its reset, and a BER of 0.13 in
       ``test-top-dp-qpsk``, although the carrier frequency there was
       right. The change waits for a carrier lock that also waits for the
       loop.
   * - A restart clears the sweep offset
     - Every restart flushes F and clears ``sweep_offset``, so after a long
       Doppler drift the new sweep starts from ``nco_freq`` and can end at
       ``sweep_span`` on every attempt. Only a retune helps then.
   * - No fade detection in ``SUP_SWEEP``
     - The fade detector is off in the sweep, and nsy_pol does not mask
       faded beats in the lag sums. A dropout can pass the in-range test on
       filtered noise and end the sweep with the residual outside the
       carrier loop range.
   * - ``freq_report`` across a restart
     - ``freq_report`` keeps its last value after a restart while
       ``SUP_SWEEP_OFFSET`` is cleared, so the two do not add up to the
       carrier until the loop reports again.
   * - The preamble zone loop is 57 beats long
     - ``fsy_tr_defer`` is formed from frame positions that a slip drop
       reaches 57 beats later, over the 24-cycle limit for feedback loops.
       The loop has no gain and its zone has margin for a drop in flight.
   * - Pilot reports after a fade that shifts the symbol timing
     - Until the pilot alignment check of ``nsy_fsy`` steps the position,
       reports are taken on the symbol next to the pilot, so ``nsy_cpe`` can
       resolve or correct a stream wrongly until the next preamble hand-over.
   * - PRBS trust after a slip drop over a pilot is not run
     - ``test-fsy`` checks the rule after a position step only, and
       ``cmp-fsy`` drops 8 symbols with pilots on but never over a pilot.
   * - A degenerate-detector reload of ``nsy_eq`` is not reported
     - ``eq_sts_t`` has no reload event or count, so ``nsy_sup``, software and
       the chain tests cannot tell that the Y row was replaced. The detector
       also covers lags of one symbol only, assumes independent data on the
       two polarizations and has no stability limit measured for DP-BPSK
       below s = 5 (``nsy_eq`` chapter).
   * - Equalizer tracking uses CMA by default
     - DD-LMS is built and selected by ``EQ.DD_LMS``, which resets to 0 (CMA
       tracking). ``nsy_sup`` starts it only after the ``nsy_cfe`` tracking
       gear and 8,191 ticks from carrier lock, because a start at carrier
       lock lost tracking in the SP-BPSK acceptance chain (BER 0.5 at 8, 10,
       11 and 13 dB with ``dd_step`` 7). With that sequencing
       ``make ACCEPT_ONLY=sp-bpsk ACCEPT_EQ=dd accept`` meets the SP-BPSK
       target (verification chapter), and single points of the same harness
       (``Vnsy_top ber 21 <Es/N0> 100 2000000 1500000 16`` with
       ``NSY_CHAIN_EQ`` 0x10070005) hold tracking at 8 dB (BER 4.3·10^-4 in
       278,528 bits), 10 dB (25 errors in 2,000,128 bits) and 11 dB (3.5 errors) and make no error
       in 2,000,128 bits at 13 dB. Whether the converging taps or the carrier
       acquisition gains caused the earlier loss has not been separated.
       ``test-top-chain`` run by hand with ``NSY_CHAIN_EQ`` 0x10070005 fails.
       The first acquisition lost lock within 2,000 cycles of carrier lock
       and restarted, the second made 26,351 errors in 54,916 decisions in
       ``SUP_TRACK``, and the acquisition after its reset made none. Both
       faults began before the DD start (at least 8,191 ticks, about 11,800
       cycles at 0.69 ticks per cycle, after carrier lock), while the taps
       adapted at ``cma_step`` and ``cma_decim``. The same run with DD-LMS
       started at carrier lock kept lock in both acquisitions, with 454
       errors in 66,213 decisions and then 4 in 62,494. CMA tracking in the
       interval would need an ``nsy_eq`` control that the unit does not have.
       In both DD runs the first acquisition swept to a front frequency of
       337.5 MHz against 225 MHz with CMA tracking, which is not explained.
       Besides these runs only the unit tests (``test-eq``) and the
       ``test-sup`` sequencing case run DD-LMS.
   * - Open DD-LMS start review items
     - Rows D2, D4, D5 and D8 of the design review are not fixed. After a
       fade or a DD start at a fade onset, ``nsy_eq`` resumes DD updates
       after the hold with no new settle and ψ stale by the fade. In DP
       modes the degenerate detector stays armed until the DD start, and an
       ``ortho`` reload after it keeps the old ψ. A VV flag that clears in
       ``SUP_TRACK`` does not stop DD-LMS with the reset ``loss_mask``, so
       software should add the VV flag to it when ``EQ.DD_LMS`` is set.
   * - DD-LMS phase references are old
     - The extrapolated ``nsy_cfe`` phase is 15 beats old and the ``nsy_cpe``
       estimate that starts the residual phase tracker 33 beats, also with the
       5-beat ``nsy_cfe`` schedule, which would allow 11 and 29. The stability
       of the tangential mode below a DD step of 3 is a root estimate and is
       not tested.
   * - Tunables applied at a frame start are tested only at ``nsy_csr``
     - Whether the units take a change of estimator windows, gains and
       thresholds cleanly under frame lock has not been run at the top.
   * - ``freq_report`` during a fade
     - ``nsy_sup`` keeps forming the residual frequency report from the
       ``nsy_cfe`` frequency while that frequency is held, so software that
       retunes the laser cannot tell a held value from a measured one.
       Suppressing ``freq_report_valid`` while a fade is in effect, or a held
       bit, is not built.
   * - Frame numbering restarts after a holdover expiry
     - The restart flushes ``nsy_fsy``, which numbers the first frame after
       reacquisition 0, so numbers are continuous only through fades within
       ``holdover_max``.
   * - The 256-tick lock guard after a fade rests on an estimate
     - The latency from the DDC output to the VV status at 4 samples per
       symbol was estimated at about 120 ticks from the unit latency tables,
       not measured. The guard also delays the detection of a real loss of
       lock that follows a fade by 256 ticks.
   * - Tap window read path not timed
     - A tap window read runs from the index register in ``nsy_csr`` through
       the snapshot multiplexer of ``nsy_eq`` to ``prdata`` in one clock.
       ``syn/constraint.sdc`` constrains it with the output delay of every
       output, but no synthesis of ``nsy_top`` has timed it, and ``nsy_eq``
       is laid out on its own.
   * - Tap snapshot under adaptation not compared with the model
     - ``test-top-taps`` compares snapshots with loaded values only while
       adaptation is off. The snapshot taken in tracking is loaded back and
       the unit outputs are compared with the models, but its words are not
       compared with the nsy_eq model, whose snapshot the top model does not
       expose.
   * - Frame stamps at D > 1 checked relative to each other
     - At D = 1 the stamped point is compared with the symbol centre. At
       D = 64 the bench checks only that every stamp time is the ``time_in``
       of a DDC-output beat entering the time log and that consecutive stamps
       lie one frame apart, so an error of whole samples common to every
       stamp would pass, because the bench does not compute the group delay
       of the halfband stages.
   * - The ``nsy_llr`` erase level lags the symbols that the lock flags
       describe
     - A flag clears after ``unlock_dwell`` ticks and the statuses describe
       symbols 14 to about 80 ticks ahead of ``nsy_llr``, so symbols taken
       while a loop was unlocked can still carry LLRs and some taken before a
       loss are erased. An unlock window reported in converter-beat tags, as
       for fades, would align the erasure with the data. Not built.
   * - The tentative mark of the first frame is not at the output
     - ``frm.tentative`` reaches ``nsy_llr`` but no ``tuser`` bit or register
       carries it, so a falsely detected first frame cannot be told apart.
   * - A retune flush meeting a frame's leftover delivers it
     - ``nsy_llr`` closes the open codeword in the first flush clock with
       erasures. When the flush meets the leftover of a frame, which a frame
       end would discard, the leftover is delivered as a codeword of mostly
       erasures that the transmitter never sent. ``test-top-range-retune``
       never retunes inside a leftover.
   * - ``POL`` fields other than ``LPF_SHIFT`` written during a run
     - ``ACC_LOG2`` and ``ACC_STRIDE`` can change while ``nsy_pol`` sums a
       window, and ``ALPHA_MIN`` while an estimate is in progress. The
       ``nsy_pol`` chapter treats them as static and no test writes them
       during a run.
   * - A slip drop that leaves no zero LLR is accepted
     - ``test-top-range-slip-fast`` places every zero LLR on its transmitted
       symbol and requires a run of exactly 8 for each drop, but it does not
       know the dropped symbols themselves, so a drop with no zero LLR at all
       passes as one whose symbols fell on the preamble or the frame's
       leftover.
   * - No cycle watchdog in the ``nsy_fsy`` and ``nsy_llr`` testbenches
     - A mutant that hangs either unit is caught only by the runner's
       wall-clock limit of 1,800 s per test, which counts as a failure of the
       run, never as a kill. The limit was raised from 600 s after a
       ``test-fsy`` build of M05 passed 600 s on a loaded machine.
