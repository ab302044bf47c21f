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
   * - No filter ahead of the T/2 resampling
     - Model runs attributed about 0.37 dB of the SP-BPSK loss at 2.88
       samples per symbol to it. The loss target is met without it (0.79 dB,
       ``make accept``), and the filter is not built. At the reset AGC target
       0.27 % of the T/2 rails at the ``nsy_tr`` output reached ±511 in
       ``test-top-chain``. Near 4 samples per symbol the resampling folds the
       noise between 1.375 Rs and 2 Rs onto the signal band, at D = 1 in
       full and at D >= 2 above the last halfband passband. With zero
       linewidth and the seed of ``test-top-range-wrap``, ``range-dec 0``
       gave 30 wrong decisions of 23,024 in SUP_TRACK at 4 samples per
       symbol (1.8 GBaud) against 4 of 23,296 at 2.88 (2.5 GBaud), both at
       Es/N0 12 dB.
   * - No filter ahead of the T/2 resampling at D = 1
     - Model runs attributed about 0.37 dB of the SP-BPSK loss to it. The
       loss target is met without it (0.93 dB, ``make accept``), and the
       filter is not built. At the reset AGC target 0.27 % of the T/2 rails at
       the ``nsy_tr`` output reached ±511 in ``test-top-chain``.
   * - ``test-top-chain`` sees one decision error
     - Every unit's output matches its model over both acquisitions, and one
       hard decision of 67,016 is wrong at Es/N0 = 12 dB, in a codeword
       delivered in SUP_FRAME. The test requires zero. At 12 dB theory gives
       about 10^-8, so the error comes from the implementation (clipping of
       the T/2 rails at the reset AGC target is one candidate).
   * - The ``nsy_llr`` erase level lags the symbols that the lock flags
       describe
     - A flag clears after ``unlock_dwell`` ticks and the statuses describe
       symbols 14 to about 80 ticks ahead of ``nsy_llr``, so symbols taken
       while a loop was unlocked can still carry LLRs and some taken before a
       loss are erased. The lock flags can also be set before the loops have
       settled. An unlock window reported in converter-beat tags, as for
       fades, would align the erasure with the data. Not built.
   * - The tentative mark of the first frame is not at the output
     - ``frm.tentative`` reaches ``nsy_llr`` but no ``tuser`` bit or register
       carries it, so a falsely detected first frame cannot be told apart.
   * - CI wall time over the ten-minute aim
     - ``bash .ci/run`` took 26 minutes on 8 cores while three synthesis runs
       shared the machine. ``make mutants`` took about 13 minutes of it,
       because ``test-fsy`` and ``test-llr`` run for several minutes per
       mutant.
   * - Surviving mutants M02, M19, M20, M25, M26 and M31 (``make mutants``)
     - M02 needs a repacker fill pattern that no test reaches yet. M20, the
       reset value of the step timer of ``nsy_sup_seq``, survives
       ``test-sup`` since the supervisor's fade and gear changes and has not
       been analysed. The other four are argued equivalent by hand but not
       proved with eqy:
       ``dv/mutants/prove_equivalent.py`` runs the proof, and a run on M31
       split the unit into 4,445 partitions and had proved about a thousand
       of them after 25 minutes on a loaded machine before it was stopped.
       M04 and M17 are waived as equivalent in ``dv/mutants/waived.txt``.
   * - Acceptance 2, fade recovery (``make accept``)
     - Measured in the short mode with the nominal level 3 dB above the
       7.58 dB point of the last full acceptance 1 run (10.58 dB). After the
       10 dB fade of 20 µs the BER never fell below 1e-2 (4.6e-2 from 8,256
       symbols after the fade). After the fade of 200 µs it stayed below from
       23,552 symbols on, against the limit of 8,256, with a BER of 9.7e-3 from
       8,256 symbols and 4 misframed codewords.
   * - Acceptance 1, DP-QPSK (``make accept``)
     - In the short mode the RTL gave BER 6.4e-3 at 10 dB and 6.0e-3 at
       12 dB, with errors in bursts, and 1.8e-5 at 14 dB (10.5 errors). The
       crossing interpolated between 12 and 14 dB, 12.61 dB, is a loss of
       2.81 dB against the 1.5 dB target, and the 14 dB point has fewer than
       100 errors. The full mode has not been run.
   * - Model comparisons against the RTL of this revision
     - The unit models follow the present chapters, and each comparison
       below passes against the RTL that implements its chapter (see the
       results in the verification chapter). Against the RTL of this revision,
       which predates those chapters, they fail: ``cmp-ddc`` 17 of 53 (level
       limiter), ``cmp-pol`` 2 of 57 (``lpf_shift`` sampled per window) and
       ``cmp-llr`` 20 of 84 (erased counts). ``cmp-eq``, ``cmp-cpe`` and
       ``cmp-cfe`` pass against this revision (171, 61 and 28 checks).
   * - Top-level model comparisons at ``nsy_cfe`` with the RTL of this
       revision
     - The ``nsy_cfe`` model follows the chapter with the held rate over its
       baseline, the quiet count and the range reduction before the tracking
       gear, and ``cmp-cfe`` passes against the RTL that has them. The
       ``nsy_cfe`` RTL of this revision does not, so in
       ``test-top-range-slip-fast`` the ``nsy_cfe`` comparison departs at beat
       342 and every unit after it follows (20 of 24 checks pass, the slip,
       erasure and decision checks among them). The other top-level tests
       that compare models were not run with this model and will depart in
       the same way until that RTL is in. ``cmp-cfe`` now passes against this
       revision as well, and ``test-top-range-slip-fast`` has not been re-run
       since.
   * - ``cmp-csr`` needs the tap window of ``nsy_csr``
     - The comparison wrapper connects ``csr_eq_tap``, ``eq_csr_tap`` and
       ``sup_csr_eq_flush``, and the register model has the ``EQ_TAPS``
       window and the mode copy two clocks after the retune pulse. Against an
       ``nsy_csr`` without those ports the target does not build. With them
       all 24 cases pass.
   * - ``test-top-stamp-d1``, ``stamp_frame`` one below the stamped frame
     - Every stamp lies on the first symbol of its frame (+0.04 to +0.06
       symbols), but ``stamp_frame`` carries the number of the frame before
       it. The interface chapter defines it as the number of the stamped
       frame. The ``nsy_sup`` chapter now loads ``fsy.fnum`` plus one when
       symbol 0 is not in lane 0, because ``fsy.fnum`` is the frame of lane 0,
       and the RTL of this revision still loads ``fsy.fnum``. Built with the
       ``nsy_sup`` RTL that adds the one, the test passes (10 checks).
   * - ``test-top-stamp-d64``, stamps one symbol late at D = 64
     - All six stamps at 28.125 MBaud lie +0.97 to +1.00 symbols from the
       centre of the frame's first symbol, so they name its second symbol. The
       same run delivers no codeword that matches a transmitted frame, as in
       ``test-top-range-dec64``, but that is not the offset: the decisions in
       SUP_TRACK have 48 % to 51 % errors against the payload moved by -2 to
       +2 symbols.
       shared the machine, and ``make mutants`` about 13 minutes of it. Most
       of a mutant's time is the Verilator build of its unit testbench
       (``test-llr`` built in 280 s and ran in 3 s on the loaded machine),
       and every mutant needs its own build. The runner now lints only the
       mutated unit (1 to 8 s against 38 s for the whole top), does not run
       mutants that are proved or waived as equivalent, and starts the slow
       units first. Neither ``bash .ci/run`` nor the whole ``make mutants``
       was re-run. The 25 rows that still run were run in groups of one to
       five at ``--jobs 2``. At a load average of 11 to 14 on 8 cores a row
       took 53 to 259 s (157 s on average over 17 rows, four rows in 294 to
       397 s of wall time), and at a load average of about 28 up to 922 s.
       From those rows the whole table needs about 33 minutes at
       ``--jobs 2``, and the ten-minute aim for all of CI is not shown to be
       met. Build reuse across mutants was not done, because Verilator
       rewrites every output file and no compiler cache is installed.
   * - ``test-fsy`` build of a mutant over the old time-out
     - M05 reported a wall-clock time-out after 606 s because its
       ``test-fsy`` build had not finished on the loaded machine. A time-out
       is not a kill, so the runner's limit per test was raised from 600 s to
       1,800 s, which weakens no check. The unit testbenches of ``nsy_fsy``
       and ``nsy_llr`` have no cycle watchdog of their own.
   * - Surviving mutants M19, M25 and M26 (``make mutants``)
     - Each is equivalent only in the context of its parent, so a proof of
       the module that holds the line fails and a test cannot kill it. M19
       sets ``v3_q`` of ``nsy_sup_sweep`` on a clear. The stale valid leaves
       ``v5_q`` three cycles after the last clear, and ``nsy_sup_seq`` enters
       SUP_SWEEP five cycles after it at the earliest, because the lock
       flags and the tick pipeline of ``nsy_sup_lock`` are cleared with it.
       The proof of ``nsy_sup_sweep`` alone fails with the sweep active three
       cycles after a clear. The proof of ``nsy_sup`` timed out after 2,000 s,
       and once undefined constants were fixed it failed on the stage-4 data
       registers that the stale valid loads. The ``reset`` method compares
       the input of every data register it cuts, although these registers
       are written again before they are read, so it cannot prove M19. M25
       and M26 keep their hand arguments (``dv/known_failing.txt``).
       ``nsy_llr_frame`` alone is not equivalent for M26, because the count
       is one of its ports, and the proof of ``nsy_llr`` failed on a
       difference inside ``nsy_llr_est`` during reset that the mutation
       cannot cause, so the miter leaves some state of that module
       unmatched. This was not resolved. ``nsy_cpe`` is too large for a proof
       of M25. M02 and M20 are now killed, M04 is proved equivalent, and M17
       and M31 are waived (``dv/mutants/waived.txt``).
   * - ``cmp-eq``, two readings of the ``nsy_eq`` chapter
     - The RTL starts the DD hold on every applied stream-map request, and
       the chapter says with a stream-map change. The RTL restarts the settle
       counter while ``dd_lms`` is clear, and the chapter only in the CMA
       setting or with both enables low. The model follows the chapter, and
       13 of 162 checks fail. With both readings changed to the RTL's, the
       model passes all 162, so the chapter must settle them.
   * - ``test-top-range-retune``
     - 19 decision errors in 12,547 hard decisions in SUP_TRACK, where the
       test requires none. 18 of them are in the first codeword delivered in
       SUP_TRACK after the retune of the frame length (2.5 GBaud, frame
       2,048), and every unit model comparison passes, so the loops are still
       settling when the sequencer declares tracking. The codeword rules,
       the cut codewords and the frame numbering pass since the mode words
       change in the second flush clock.
   * - ``test-top-range-stamps-d64``
     - At 28.125 MBaud with D = 64 (seed 3) the sequencer never leaves
       ``SUP_CARRIER`` with frame lock within 400,000 cycles, so no pair of
       stamps under frame lock can be compared. The 9 stamps taken all carry
       the ``time_in`` of a DDC-output beat of the time log, and the
       ``STAMP_*`` registers equal the stamp ports. The acquisition at
       D = 64 is the subject of ``test-top-range-dec64``.
   * - A retune flush meeting a frame's leftover delivers it
     - ``nsy_llr`` closes the open codeword in the first flush clock with
       erasures. When the flush meets the leftover of a frame, which a frame
       end would discard, the leftover is delivered as a codeword of mostly
       erasures that the transmitter never sent. The close could test the
       frame's last payload index with the old settings and discard instead.
       ``test-top-range-retune`` never retunes inside a leftover.
     - Around the retune of the frame length and codeword length the block
       delivers codewords longer than N_cw without ``tlast``, and a frame
       number jumps inside one epoch. The test now writes the frame length,
       pilot and codeword registers ahead of the retune command, as their
       mode class requires. The checks of the codeword open at the flush
       fail at the first and the third retune, and 19 of 12,547 decisions
       in SUP_TRACK are wrong, 18 of them after the first retune. Not
       investigated further.
   * - Register-to-register path in ``nsy_pol`` fails timing
     - ``make synth DESIGN=nsy_pol`` gives -314 ps from ``step_q`` to the
       low-pass register ``filt_q`` in ``nsy_pol_est``, where the error is
       shifted by ``lpf_shift`` and added in one stage. The update needs a
       second stage. See the implementation chapter for the other units.
       mode class requires. Not investigated further.
   * - ``nsy_pol`` timing after the low-pass split is not measured
     - ``make synth DESIGN=nsy_pol`` gave -314 ps from ``step_q`` to the
       low-pass register ``filt_q`` in ``nsy_pol_est``, where the error was
       shifted by ``lpf_shift`` and added in one stage. The update is now
       formed in three stages with the same values (``test-pol`` and
       ``cmp-pol`` pass), but the flow has not been run on it. A Yosys and
       OpenSTA run of a copy of the low-pass path alone (ASAP7 SS libraries,
       buffered mapping, no placement) gave a worst register-to-register
       slack of +570 ps before and +691 ps after the split, so it does not
       reproduce the flow's failure and cannot stand in for ``make synth``.
       See the implementation chapter for the other units.
   * - ``POL`` fields other than ``LPF_SHIFT`` written during a run
     - ``POL`` is a tunable register, so ``ACC_LOG2`` and ``ACC_STRIDE`` can
       change while ``nsy_pol`` sums a window, and ``ALPHA_MIN`` while an
       estimate is in progress. The ``nsy_pol`` chapter treats them as
       static and does not say with which beat a window samples them, and no
       test writes them during a run.
   * - Fades at the requirement's 200 µs and decimations other than 1 and
       64 are not run in CI at the top
     - ``test-top-fade-long`` (200 µs), ``test-top-fade-slow`` (D = 64) and
       the decimation bands D = 2 to 32 (``make range-long``) run outside CI.
       Acceptance 2 (``make accept``) runs one 10 dB fade of 200 µs outside CI.
       Acceptance 3 runs outside CI in ``test-top-range-acquire``.
   * - Carrier tracking gains at reset
     - With ``CFE.KF_TRK`` 4 and ``KR_TRK`` 9 in use, about half the decisions
       of ``test-top-chain`` in SUP_TRACK were wrong. With both set to the
       acquisition gains (2 and 6) it tracks. The feature tests use the
       acquisition gains for this reason, and ``nsy_sup`` no longer selects
       the tracking gains.
   * - ``test-top-fade``, ``test-top-fade-pilot`` and
       ``test-top-slip-in-fade``, model comparison only
     - Every fade check passes: both fades are detected and erased, no zero
       LLR lies outside the fades and their recovery spans, the BER over the
       decisions due after the fades is at most 7.1·10^-4 and 0 from 8,192
       symbols plus one pilot interval after them, no codeword is
       misframed and the frame numbers are continuous. The ``nsy_cfe``,
       ``nsy_cpe``, ``nsy_fsy`` and ``nsy_llr`` models depart from the block
       at the first fade, because the ``nsy_cfe`` and ``nsy_cpe`` models do
       not yet follow the chapter changes to the held rate, the frequency
       range and the unwrapping across a fade.
   * - ``test-top-fade-doppler``
     - On a carrier ramp of 2.5·10^-7 cycles per symbol squared the BER over
       the decisions due one pilot interval after the fades is 1.4·10^-2 and
       1.3·10^-2 against 10^-2, and 3 codewords are misframed, because the
       held frequency falls behind the ramp (see the Doppler row below). From
       8,192 symbols plus one pilot interval after each fade the BER is 0.
       The model comparisons fail as in ``test-top-fade``.
   * - ``test-top-jump-bpsk-pi``
     - Since the jump is placed once the carrier loop is in its tracking
       gear, 940 LLRs are scored before it where the check needs 1,024 (no
       error among them). The correction after the jump passes. Not
       investigated further.
   * - ``test-top-fade`` and ``test-top-fade-pilot``
     - With the unwrap bridging the fade in ``nsy_cpe``, the BER after both
       fades is within its bounds and no codeword is misframed. One run of
       zero LLRs still falls outside the fades and their recovery spans, and
       the ``nsy_cfe``, ``nsy_cpe``, ``nsy_fsy`` and ``nsy_llr`` model
       comparisons fail from the first faded beat, because the models do not
       yet follow the chapter changes of the unwrap and the held rate. Both
       models now follow those chapters and ``cmp-cfe`` and ``cmp-cpe`` pass
       against this revision, but the fade tests have not been re-run since.
   * - Top-level model comparisons after the carrier changes
     - ``test-top-slip-in-fade`` passes every check except the model
       comparisons, which fail from the first faded beat for the same
       reason. ``test-top-dp-qpsk`` and ``test-top-dp-swap`` also fail their
       ``nsy_cfe`` comparison where the range reduction acts.
   * - ``test-top-jump-qpsk-half-pi`` and ``test-top-jump-qpsk-pi``
     - The jumps are corrected from the pilots, and the BER from four pilots
       after the jump is 2.4·10^-4 (π/2) and 1.2·10^-4 (π) against 10^-2. In
       the tracking gear before the jump, SP-QPSK at Es/N0 12 dB has a BER of
       2.4·10^-2 against 10^-3. With an earlier build of the same changes the
       test passed before the jump at 13 and 14 dB, without laser phase
       noise and with seed 5, and failed with seeds 3 and 7.
       ``nsy_cpe`` alone at 12 dB with the same phase noise makes 7 symbol
       errors in 37,328 and no slip (``test-cpe`` ``laser_noise``). The
       fourth-power estimator of ``nsy_cfe`` has a noise of about 2.2·10^-3
       cycles per symbol per window at 12 dB, and the frequency was seen 10
       MHz (4·10^-3 cycles per symbol) off in the acquisition gear. With a
       slower tracking gear (kf 5, kr 11) or with W = 64 and the scaled
       gains, the BER before the π/2 jump was below 10^-3 for seeds 3 and 7,
       but the BER after it then failed for one seed of each (1.05·10^-1 and
       3.4·10^-2). The cause has not been found.
   * - ``test-top-dp-qpsk``, ``test-top-dp-swap``
     - DP-QPSK in tracking has a BER of 1.5·10^-3 with a rotating random
       polarization and 5.0·10^-2 with swapped streams, against a bound of
       10^-3 from the 1.5 dB loss target. Before the range reduction of
       ``nsy_cfe`` the loop locked Rs/4 away and the BER was 0.2.
   * - ``test-top-sweep-alias``
     - SP-QPSK with the carrier at Rs/5 is acquired at the right frequency
       (the sweep leaves 162.5 MHz, and the reported carrier is within
       11.1 MHz in all 19 reads), but six frames in tracking have a BER of
       0.15 with 12 misframed codewords, as in the other SP-QPSK tests. The
       ``nsy_cfe`` model comparison also fails where the range reduction
       acts.
   * - ``test-top-dp-offset``
     - DP-QPSK with Y one symbol after X reaches SUP_TRACK at cycle 18,176
       since the range reduction of ``nsy_cfe`` (before it, never within
       120,000 cycles), but six frames in tracking have a BER of 5.4·10^-2
       and 22 codewords are misframed. The specification wants the offset
       resolved from patterns A and B.
     - SP-QPSK at Es/N0 12 dB already delivers whole codewords inverted in
       tracking before the jump (BER 0.5, 37 codewords match neither the bits
       nor their inverse), and the jump is not corrected from the pilots.
   * - ``test-top-dp-qpsk`` and ``test-top-dp-offset``
     - DP-QPSK never reaches SUP_TRACK in 120,000 cycles. Carrier lock is
       declared with the ``nsy_cfe`` residual near -540 MHz (and near
       -1,160 MHz in one acquisition of the offset run) while the front NCO
       sits at 225 MHz, against a carrier of +312.5 MHz, so the frequency
       locks on an alias, and no preamble is found. The ``nsy_eq`` output
       matches its model over the whole run (76,025 and 75,452 beats), so
       the stream map of ``test-top-dp-offset``, which the ``nsy_fsy``
       chapter assigns to the pattern B check of ``nsy_fsy``, is never
       reached.
   * - ``test-top-dp-swap``
     - DP-QPSK with swapped streams has a BER of 4.2·10^-2 in tracking, with
       14 misframed codewords of 64 errors in 256 bits, against a bound of
       10^-3. The ``nsy_eq`` output, including the stream map, matches its
       model over the run (3,235 beats), so the errors arise after it.
   * - ``test-top-fade-slow`` (outside CI)
     - At 28.125 MBaud (D = 64) no frame is aligned within 600,000 cycles
       (the D = 64 tracking of ``test-top-range-dec64``), so the LLR checks
       cannot run. The fade is detected (``SUP_FADE_COUNT`` rises by one) and
       all 54 ``nsy_fsy`` output beats received from L after the fade start
       to its end carry the fade bit, with none marked outside the fade.
   * - ``test-top-fade-long`` (outside CI)
     - With fades of 200 µs both fades are detected and erased, the frame
       numbers are continuous and the BER over the decisions due after the
       fades is at most 8.5·10^-4. Two codewords of the frame that holds the
       end of the 10 dB fade are delivered with 48 of 104 and 136 of 256
       decisions wrong, before the decisions are due, so they count as
       misframed. The model comparisons fail as in ``test-top-fade``.
   * - ``test-top-range-dec64``
     - SP-BPSK at 28.125 MBaud (D = 64, +46.7 ppm, carrier +0.096 Rs)
       reaches SUP_TRACK and frame lock, but 2,688 of 5,358 decisions in it
       are wrong and only two frames are matched within 300,000 cycles. The
       cause is the laser phase noise of the test, 2 x 300 kHz, which at this
       rate is Δν·Ts = 2.1·10^-2, a phase walk of about 1.0 rad rms per
       8-symbol beat, beyond what Viterbi-Viterbi over windows of 8 or more
       symbols can follow in BPSK. With the linewidth scaled to the
       acceptance ratio (3,375 Hz per laser, ``test-top-range-dec64-narrow``)
       the same seed matches three frames with 1 wrong decision of 2,560
       and its first good frame after 8,560 symbols. The remaining error is
       the noise folding at 4 samples per symbol listed above. The ``nsy_ddc`` comparison also fails, see the
       next row.
   * - ``cmp-ddc`` and the ``nsy_ddc`` model comparison at D >= 2
     - The ``nsy_ddc`` chapter adds an output level limiter at D >= 2, built
       in the RTL and in the ``test-ddc`` reference. The C++ model in
       ``dv/model`` does not have it yet, so at D >= 2 the top-level
       comparisons of ``nsy_ddc`` and of every unit behind it fail wherever
       the limiter acts, which was the case in ``test-top-range-dec64``,
       ``-dec4`` to ``-dec32``, the three ``-narrow`` tests and
       ``test-top-range-doppler``. ``test-top-range-dec16-narrow`` fails
       only these comparisons. In
       ``test-top-range-dec2`` and the D = 2 step of
       ``test-top-range-retune`` the comparisons passed. ``cmp-ddc``, which
       runs the RTL against the model, fails 17 of 53 checks for the same
       reason, and ``cmp-front`` (with a D = 2 case) still passes.
       ``test-top-fade-slow`` (D = 64, 2 x 300 kHz) fails these comparisons
       too, and with the limiter it no longer reaches SUP_TRACK within
       600,000 cycles, where the same run without it reached SUP_TRACK near
       320,000 cycles with codewords that match no transmitted frame. Whether
       the limiter or the phase-noise-limited carrier acquisition decides
       this has not been found. D = 1 is unchanged bit for bit.
   * - Fade detection at D = 64 near the acceptance SNR
     - Found by reasoning in the review of the ``nsy_ddc`` level limiter, not
       run. At Es/N0 9.8 dB and 4 samples per symbol a 10 dB fade lowers the
       decimated beat power by about 4.4 dB and a total loss by about
       5.3 dB, because noise is a large share of the decimated beat. The reset
       onset level of ``nsy_sup`` is 0.2 (-7 dB), so neither opens a fade
       window. An onset level per decimation band or a detector normalized
       by the noise floor is needed.
   * - ``test-top-range-wrap``
     - At 1.8 GBaud (D = 1, 4 samples per symbol at nsy_tr) with
       ``NCO_FREQ`` at 1 GHz, 128 of 2,259 decisions in SUP_TRACK are wrong,
       growing from 3 to 9 per codeword over the first three frames, and
       834 of 28,877 over 40 frames. The same seed without the NCO offset
       fails as well, and at Es/N0 30 dB it makes no error, so the errors
       come from noise, not from the wrap. In ``range-dec 0`` over 30 frames
       at 4 samples per symbol the magnitude SNR of the centre samples at
       the ``nsy_tr`` output varied from 7.4 to 9.3 dB between runs (zero
       or 2 x 300 kHz linewidth, random or fixed polarization), with 30 to
       819 wrong decisions, against 10.8 to 10.9 dB and 4 to 5 wrong at
       2.88 samples per symbol. The drop of about 2 to 3 dB matches the noise
       folding at 4 samples per symbol (first row). The spread between runs
       has not been explained. The test requires zero errors.
   * - ``test-top-range-dec2`` to ``-dec32`` (outside CI)
     - Decisions wrong in SUP_TRACK with the level limiter: 3 of 1,791 at
       1.2 GBaud (D = 2), 2 of 2,558 at 720 MBaud (D = 4), none at
       257 MBaud (D = 8), 692 of 1,792 at 200 MBaud (D = 16) and 7,136 of
       13,806 at 60 MBaud (D = 32). Before the limiter the same seeds gave
       2 of 1,790 at D = 2 and none at D = 4, and with seeds 5 and 7 at
       D = 4 over ten frames 2 and 1 before and 1 and 0 after, so the few
       errors at D = 2 and D = 4 vary with the acquisition. Before the
       limiter the centre samples at D = 16 sat at the ±511 rails (mean
       magnitude 511). At D = 16 and D = 32 the cause is laser phase noise
       as in ``test-top-range-dec64`` (Δν·Ts = 3·10^-3 and 10^-2). With the
       linewidth scaled to the acceptance ratio the same seeds give none of
       2,560 at D = 16 (``test-top-range-dec16-narrow``) and 3 of 2,309 at
       D = 32 (``test-top-range-dec32-narrow``, 3.75 samples per symbol,
       noise folding). The tests from D = 4 up also fail the ``nsy_ddc``
       model comparison above, and D = 2 passed it. The test requires zero.
   * - ``test-top-range-doppler`` (outside CI)
     - At 28.125 MBaud (D = 64) SUP_TRACK is reached between 150,000 and
       200,000 cycles (300 to 400 µs), before the zero crossing of the ramp
       at 600 µs, and held to 900 µs without a break. None of the 42
       codewords delivered matches a transmitted codeword within 1/8 of its
       decisions, as in ``test-top-range-dec64`` (laser phase noise), so no
       frame is matched and the crossing is not judged on decisions. The
       ``nsy_ddc`` model comparison fails as listed above.
   * - Cold acquisition missed at 60 MBaud (D = 32) and 28.125 MBaud
       (D = 64) (``test-top-range-acquire``, outside CI)
     - At -50 ppm and -Rs/5 (D = 32) and at +50 ppm and +Rs/5 (D = 64) no
       frame is delivered whole and without a wrong decision within 1.5 times
       the limit of 67,584 symbols. The other seven rate points meet the
       limit with 12,757 to 16,827 symbols. The cause is the 2 x 300 kHz
       laser phase noise at these rates, as in ``test-top-range-dec64``.
       With ``NSY_RANGE_LINEWIDTH_HZ`` at 7,200 and 3,375 Hz (the acceptance
       ratio to the symbol rate) the same points meet the limit with 10,623
       and 11,634 symbols. Acceptance 3 states no linewidth.
   * - Slip erasure count
     - ``test-top-range-slip-fast`` requires at least 8 zero LLRs in
       SUP_TRACK when drops occur and no decision error, but does not check
       that each drop landing in the payload gives exactly 8 zero LLRs in
       the place of the dropped symbols.
       limit with 11,731 to 15,803 symbols.
   * - A slip drop that leaves no zero LLR is accepted
     - ``test-top-range-slip-fast`` places every zero LLR on its transmitted
       symbol and requires a run of exactly 8 for each drop, but it does not
       know the dropped symbols themselves, so a drop with no zero LLR at all
       passes as one whose symbols fell on the preamble or the frame's
       leftover. In the run with seed 5 three drops gave 8 zeros, flagged 183
       to 207 symbols after their run, and the fourth, flagged at frame
       position 32, gave none, which at that distance puts its symbols in the
       leftover (positions 832 to 1,023).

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
   * - Equalizer tap window in ``nsy_csr``
     - Its address range is reserved and returns ``pslverr``.
   * - Capture taps in the symbol domain
     - The capture SRAM taps the sample-domain beats of ``nsy_ain``,
       ``nsy_ddc``, ``nsy_pol`` and ``nsy_tr`` only. It has no tap after
       ``nsy_eq``.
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
     - Unit synthesis gives 230,044 cells for ``nsy_ain``, 284,968 for
       ``nsy_pol``, 306,726 for ``nsy_cfe`` (before its 23-beat loop) and
       459,873 for ``nsy_cpe`` (before its pilot stage), and
       earlier module runs put ``nsy_eq`` near 0.95 million and the
       interpolators of ``nsy_tr`` at 350,000 to 410,000, against an estimate
       of 450,000 to 600,000 for the whole block. The equalizer's 112
       gradient products run at the full beat rate even when decimated.
   * - Timing on ASAP7 checked for six units only
     - ``nsy_csr``, ``nsy_sup``, ``nsy_ain``, ``nsy_pol``, ``nsy_cfe`` and
       ``nsy_cpe`` were synthesized and timed before placement
       (implementation chapter). ``nsy_ddc``, ``nsy_tr``, ``nsy_eq``, ``nsy_fsy`` and
       ``nsy_llr`` were not, and the whole top was not. ``make pnr`` has not
       been run.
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
   * - No holdover-rate select in ``nsy_cfe``
     - Once the held rate h is complete, every window that is not clean adds
       it. At high symbol rates and physical Doppler rates holding F would be
       better (the nsy_cfe chapter gives the crossover). A register that
       selects between the two is not built.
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
   * - No hand-back of a carrier residual to the front NCO
     - In tracking, F is no longer kept in the estimator range, so a Doppler
       ramp can carry the residual past Rs/8 (QPSK) or Rs/4 (BPSK). Nothing
       then moves the front NCO to bring it back, and ``freq_report`` keeps
       reporting the extrapolated F during holdover as if it were measured.
       The front-NCO steps under lock that the requirements call for (at
       most Rs/256 each, compensated through the marker) are not built, and
       the front NCO does not move outside ``SUP_SWEEP``.
   * - The ``nsy_cfe`` pipeline has not been synthesized
     - The stage contents that give the 23-beat loop (carry-save sums in the
       frequency register, the lane phases, the beat sum and the loop update,
       sums of two products in the derotator and the differentials) are argued
       against a 16x16 multiply, not yet timed at 2.22 ns.
   * - A DP stream exchange leaves ``nsy_cpe`` unresolved
     - ``nsy_fsy`` signals the boundary and ``nsy_cpe`` erases both streams
       from it until the next pilot report or hand-over, because its unwrap
       state does not move with the stream. With pilots off that can be up
       to one frame. The 64 symbols before the boundary at N = 128 are not
       erased and can be up to π/8 off.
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
   * - Timing of the ``nsy_cpe`` pilot decision
     - The sector decision, the quadrant update and the output rotation sit
       in one cycle of the final stage. They have not been synthesized.
   * - A degenerate-detector reload of ``nsy_eq`` is not reported
     - ``eq_sts_t`` has no reload event or count, so ``nsy_sup``, software and
       the chain tests cannot tell that the Y row was replaced. The detector
       also covers lags of one symbol only, assumes independent data on the
       two polarizations and has no stability limit measured for DP-BPSK
       below s = 5 (``nsy_eq`` chapter).
   * - The DP-BPSK error stage of ``nsy_eq`` has not been synthesized
     - The product of y and v, the CMA error folded into its adder tree and
       the 15-bit saturation sit in one stage of the 10-beat loop.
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
   * - Tunables applied at a frame start are tested only at ``nsy_csr``
     - Whether the units take a change of estimator windows, gains and
       thresholds cleanly under frame lock has not been run at the top.
   * - Capture SRAM wastes macro area
     - Its 512 x 320 bits map onto nine 2,048 x 39 fakeram tiles, three
       quarters unused, because the wrapper tiles by the macro's full depth.
       Synthesis has not been run with it.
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
   * - ``nsy_cpe`` RAMs waste register-file area
     - Three 32-deep memories map onto 30 tiles of 128 x 64, three quarters
       unused, because the wrapper tiles by the macro's full depth.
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
