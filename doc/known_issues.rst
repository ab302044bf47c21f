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
   * - No filter ahead of the T/2 resampling at D = 1
     - Model runs attributed about 0.37 dB of the SP-BPSK loss to it. The
       loss target is met without it (0.79 dB, ``make accept``), and the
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
     - Around the retune of the frame length and codeword length the block
       delivers codewords longer than N_cw without ``tlast``, and a frame
       number jumps inside one epoch. The test now writes the frame length,
       pilot and codeword registers ahead of the retune command, as their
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
       Acceptance 3 runs outside CI in ``test-top-range-acquire``.
   * - Carrier tracking gains at reset
     - With ``CFE.KF_TRK`` 4 and ``KR_TRK`` 9 in use, about half the decisions
       of ``test-top-chain`` in SUP_TRACK were wrong. With both set to the
       acquisition gains (2 and 6) it tracks. The feature tests use the
       acquisition gains for this reason, and ``nsy_sup`` no longer selects
       the tracking gains.
   * - ``test-top-fade`` and ``test-top-fade-pilot``
     - At Es/N0 11 dB with the fade detector set to an onset level of 0.5, the
       BER over the decisions due after the first fade is 2.7·10^-2 against
       10^-2 within 8,192 symbols plus one pilot interval, one run of zero
       LLRs falls outside the fades and their recovery spans, and 3
       codewords are misframed.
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
   * - ``test-top-range-dec64``
     - SP-BPSK at 28.125 MBaud (D = 64, +46.7 ppm, carrier +0.096 Rs)
       reaches SUP_TRACK after about 180,000 cycles, but none of its 22
       delivered codewords matches a transmitted codeword within 1/8 of its
       decisions (the best match of the first one in SUP_TRACK has 119
       errors in 255, neither the bits nor their inverse), so no frame is
       aligned within 300,000 cycles. The test wants three whole frames
       without a decision error in SUP_TRACK.
   * - ``test-top-range-wrap``
     - At 1.8 GBaud (D = 1, 4 samples per symbol at nsy_tr) with
       ``NCO_FREQ`` at 1 GHz, 168 of 2,268 decisions in SUP_TRACK are wrong,
       growing from 4 to 15 per codeword over the first three frames. The
       same seed without the NCO offset gives 38 of 2,281, so 1.8 GBaud
       fails without the wrap too. The ``nsy_sup`` chapter declares the
       output reliable from SUP_TRACK, and the test requires zero.
   * - ``test-top-range-dec2``, ``-dec16`` and ``-dec32`` (outside CI)
     - Decisions wrong in SUP_TRACK: 2 of 1,790 at 1.2 GBaud (D = 2), 468
       of 2,560 at 200 MBaud (D = 16) and 858 of 2,303 at 60 MBaud
       (D = 32). The test requires zero.
   * - ``test-top-range-doppler`` (outside CI)
     - At 28.125 MBaud (D = 64) SUP_TRACK with a whole frame is reached only
       at 650 µs, after the zero crossing of the ramp at 600 µs. It is then
       held to 900 µs, but 5,086 of 10,721 decisions in it are wrong, as in
       ``test-top-range-dec64``. The crossing is therefore not exercised on
       a tracking receiver.
   * - Cold acquisition missed at 60 MBaud (D = 32) and 28.125 MBaud
       (D = 64) (``test-top-range-acquire``, outside CI)
     - At -50 ppm and -Rs/5 (D = 32) and at +50 ppm and +Rs/5 (D = 64) no
       frame is delivered whole and without a wrong decision within 1.5 times
       the limit of 67,584 symbols. The other seven rate points meet the
       limit with 11,731 to 15,803 symbols.
   * - Slip erasure count
     - ``test-top-range-slip-fast`` requires at least 8 zero LLRs in
       SUP_TRACK when drops occur and no decision error, but does not check
       that each drop landing in the payload gives exactly 8 zero LLRs in
       the place of the dropped symbols.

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
     - Unit synthesis gives 230,044 cells for ``nsy_ain``, 284,968 for
       ``nsy_pol``, 306,726 for ``nsy_cfe`` (before its 23-beat loop) and
       459,873 for ``nsy_cpe`` (before its pilot stage), and
       earlier module runs put ``nsy_eq`` near 0.95 million and the
       interpolators of ``nsy_tr`` at 350,000 to 410,000, against an estimate
       of 450,000 to 600,000 for the whole block. The equalizer's 112
       gradient products run at the full beat rate even when decimated.
   * - ``cmp-fsy`` fails against the present model
     - The ``nsy_fsy`` chapter hands the quadrant over after a stream exchange
       and adds pilot reports, the map boundary and the preamble zone. The
       model has none of them, and ``dp_swap_only`` fails (1 of 94 checks).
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
   * - Carrier loop gains are not gear-shifted
     - ``nsy_sup`` holds ``cfe.track`` low. In ``test-top-chain`` a switch to
       the tracking gains at carrier lock (entry to ``SUP_FRAME``) misaligned
       the first frames after acquisition (2 failed checks, 28,512 bit errors
       in 57,286 decisions before the reset in traffic, none after it), a
       switch at the entry to ``SUP_CMA`` gave 6 failed checks and one at the
       entry to ``SUP_TRACK`` 4, while the acquisition gains alone give the
       listed 93 errors. The cause in ``nsy_cfe`` or downstream has not been
       found.
   * - Frame length, pilots and codeword length change only by a retune
     - ``FRAME_LEN``, ``PILOT`` and ``LLR_NCW`` are mode registers, because
       ``nsy_fsy``, ``nsy_cpe`` and ``nsy_llr`` take them as static between
       flushes. They can become tunables once those units latch them at their
       own frame starts.
   * - The held carrier rate walks F during long fades
     - In holdover each window adds the last rate r, whose noise in tracking
       integrates over a 200 µs fade to about 10^-2 cycles per symbol at
       12.8 dB. A rate measured over a long baseline is not built yet.
   * - ``nsy_cfe`` gains are not scaled with the window
     - The reset gains suit W = 32. Shorter windows need the larger shifts in
       the chapter's table, and W = 4 with the reset gains diverges.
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
   * - PRBS trust after a slip drop is not run
     - ``test-fsy`` checks the rule after a position step only. No test drops
       8 symbols over a pilot.
   * - Timing of the ``nsy_cpe`` pilot decision
     - The sector decision, the quadrant update and the output rotation sit
       in one cycle of the final stage. They have not been synthesized.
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
