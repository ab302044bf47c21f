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
   * - QPSK errors shortly after lock (``test-top-sweep-alias``,
       ``test-top-dp-swap``, ``test-top-dp-offset``)
     - The six frames that these tests count from the second whole frame in
       SUP_TRACK have BER 2.1·10^-3 (SP-QPSK at Rs/5), 1.4·10^-3 (DP-QPSK,
       swapped streams) and 6.3·10^-3 (DP-QPSK, Y one symbol after X) with
       CMA equalizer tracking, the reset value of ``EQ``, against the bound
       of the 1.5 dB loss target. The cause is the equalizer still converging
       in the first frames of SUP_TRACK: counted from the 16th frame in
       SUP_TRACK the DP-QPSK BER at Es/N0 11 dB was 1.3·10^-3, from the 60th
       7.7·10^-4 and from the 250th 6.5·10^-4 (``ber`` mode of the harness,
       run by hand before the settle wait). ``SUP_FRAME`` now waits for the
       dispersion to level off (nsy_sup chapter), but at the CMA tracking
       step the dispersion falls by less than a sixteenth per block of 1,024
       ticks while it is still converging, so the wait ends too early
       (``-dp-offset`` reaches SUP_TRACK in the same clock as without it).
       With ``EQ.DD_LMS`` set (``NSY_CHAIN_EQ`` 0x10070005), where the
       equalizer keeps its CMA acquisition step until the DD start, the three
       pass with BER 5.2·10^-4 (``-dp-offset``), 3.9·10^-4 (``-dp-swap``)
       and 1.9·10^-4 (``-sweep-alias``), against 1.6·10^-3 (failing),
       6.5·10^-4 and 1.0·10^-3 on the revision before the settle wait, and
       ``test-top-dp-bpsk-mixed`` passes. ``test-top-nco-handover`` fails
       with ``EQ.DD_LMS`` set on both revisions, with the ``nsy_cfe``
       frequency 0.0555 cycles per symbol after the first handover step
       against 0.0469. Two other forms were run with CMA tracking and
       dropped. Blocks of 2,048 ticks passed the three (``-dp-offset``
       5.0·10^-4, ``-dp-swap`` 8.0·10^-4, ``-sweep-alias`` 2.3·10^-4), but
       ``test-top-doppler`` then reached SUP_TRACK only after its carrier
       ramp had crossed zero, and ``test-top-stamp-d64-narrow`` not within
       its 400,000 clocks, so both failed. Keeping the CMA acquisition
       setting until SUP_TRACK passed the three (7.2·10^-4, 4.8·10^-4,
       2.8·10^-4) and those two, but ``test-top-nco-handover`` then saw a
       frame of one codeword in SUP_FRAME and ``test-top-dp-bpsk-mixed`` a
       BER of 5.2·10^-2.
   * - ``test-top-fade-doppler``
     - On a carrier ramp of 2.5·10^-7 cycles per symbol squared the BER over
       the decisions due one pilot interval after the two fades is
       1.1·10^-2 and 2.1·10^-2 against 10^-2, and 4 codewords are misframed,
       because the held frequency falls behind the ramp (see the Doppler row
       of the limits). An earlier run gave 1.4·10^-2, 1.8·10^-2 and 4. The
       figures were 1.1·10^-2, 2.0·10^-2 and 5 before
       sweep loads were repeated until the front NCO takes them, which
       changed the acquisition of this run.
   * - ``test-top-chain-cma`` sees one decision error
     - Every unit's output matches its model over both acquisitions, and one
       hard decision is wrong at Es/N0 12 dB, in codeword 0 of the second
       frame delivered in SUP_TRACK (transmitted frame 11): one of 67,110
       with CMA tracking. The error lies some 10,000 cycles before the DD
       start, in the CMA tracking interval (run with the gear steps of the
       nsy_tr chapter and a model that follows them; before them it was one
       of 67,016, in SUP_FRAME). The test requires zero. At 12 dB theory
       gives about 10^-8, so the error comes from the implementation
       (clipping of the T/2 rails at the reset AGC target is one
       candidate). ``test-top-chain`` saw the same error with DD-LMS
       tracking. With the equalizer settle wait of ``SUP_FRAME``, before
       DD-LMS became the reset tracking mode, that error (one of 67,105)
       lay in frame 2, delivered in SUP_FRAME, and the 55,552 decisions in
       SUP_TRACK of the first acquisition had none. On the revision with
       both, ``test-top-chain`` decides 67,177 and 66,530 symbols without
       error in its two acquisitions and passes. ``test-top-chain-cma`` has
       not been rerun on that revision.
   * - ``test-top-nco-handover`` delivers its third frame short
     - The third delivered frame (transmitted frame 5) carries one
       codeword, with 3 bit errors, so the check of whole frames with
       continuous numbers fails. Without the equalizer settle wait the frame
       came after the entry to SUP_TRACK at cycle 1,664, and with it
       SUP_TRACK is reached at cycle 4,224 and the frame is delivered in
       SUP_FRAME. Every unit model comparison passes, that of nsy_sup
       included, and the ramp checks pass (96 steps, BER 0 in tracking
       outside the fade). The revision with DD-LMS as the reset tracking
       mode fails the same way without the nsy_sup model update. The cause
       has not been traced.
   * - ``cmp-csr`` capture case
     - The case draws its status sources from one random stream, and the
       reload interrupt cause and ``STAT_RELOADS`` added two sources, which
       changed the stream. It then reads ``CAPTURE_RAM`` as 0xfe110185 in
       clock 2,661 where the register model gives 0xfed10066. The register
       model and RTL of the previous revision, unchanged, fail the same case
       with seeds 62 to 68 (capture RAM words and ``CAPTURE_STATUS``) and
       pass it with 61 and 69, so the mismatch lies in the capture path and
       predates the new registers. It has not been traced further.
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
       against 4 of 23,296 at 2.88 (2.5 GBaud), both at Es/N0 12 dB. Part
       of that loss came from the timing gear shift (see
       ``test-top-range-wrap``). With the gear steps, ``range-dec 0`` runs of
       the same seed, which stop after three whole frames (about 2,000
       cycles), gave a magnitude SNR of the ``nsy_tr`` centre samples
       of 10.48 dB and 3 wrong decisions of 2,295 at 4 samples per symbol
       against 11.67 dB and none of 2,559 at 2.88.
   * - ``test-top-range-wrap``
     - At 1.8 GBaud (D = 1, 4 samples per symbol at ``nsy_tr``) with
       ``NCO_FREQ`` at 1 GHz, 5 of 2,293 decisions in SUP_TRACK are wrong,
       where the test requires none. Before the
       gear steps of the nsy_tr chapter it was 128 of 2,259, with the errors
       growing from codeword to codeword. The tracking gear then took over
       a frequency error of a few hundred ppm left by the acquisition gear,
       and the sampling instant drifted until the tracking integrator caught
       up, which also explains the spread of the centre SNR between runs.
       The centre SNR is now about 1 dB below that at 2.88 samples per
       symbol (row above), within what the noise folding costs, but 5 errors
       in 2,293 are far more than a 1 dB loss gives at 12 dB, and their cause
       has not been found. The run is short, so the loop has not reached the
       tracking gear in SUP_TRACK. With the equalizer settle
       wait of ``SUP_FRAME`` the run ends before any decision is delivered in
       SUP_TRACK (7 of 11,764 decisions wrong in all), so the test fails on
       its count of decisions in SUP_TRACK.
   * - ``test-top-range-retune``
     - 1 decision error in 12,086 hard decisions in SUP_TRACK, where the
       test requires none, in a codeword delivered shortly before the
       retune of the symbol rate. Before the gear steps of the nsy_tr
       chapter it was 19, 18 of them in the first codeword after the retune
       of the frame length, while the timing loop worked off the frequency
       error that the acquisition gear left. The codeword rules, the cut
       codewords and the frame numbering pass. With the equalizer settle wait
       of ``SUP_FRAME`` the test passes, but only because the run ends before
       SUP_TRACK after the retune of the frame length (0 decisions there) and
       the 2 decision errors of the run are delivered in SUP_FRAME, so its
       zero-error check no longer covers the frames after that retune.
   * - Laser phase noise at low symbol rates (``test-top-range-dec64``,
       ``test-top-stamp-d64``)
     - The range tests use 2 x 300 kHz at every rate. At 28.125 MBaud that
       is Δν·Ts = 2.1·10^-2, a phase walk of about 1.0 rad rms per 8-symbol
       beat, beyond what Viterbi-Viterbi over windows of 8 or more symbols
       can follow in BPSK. ``test-top-range-dec64`` reached SUP_TRACK, but
       2,688 of 5,358 decisions were wrong and two frames were matched where
       three are wanted. With the gear steps of the nsy_tr chapter it keeps
       frame lock in SUP_TRACK to the end of the run, but none of the 27
       codewords delivered matches a transmitted codeword within the test's
       rule, so no frame is matched. ``test-top-stamp-d64`` did not reach SUP_TRACK
       within 400,000 cycles with its seed. With the gear steps it reaches
       SUP_TRACK at cycle 142,016 and its first four stamps lie -0.015 to
       -0.007 symbols from the channel's frame starts, but lock is lost
       after them, so 4 of the 6 wanted stamps are taken. ``test-top-stamp-d64-narrow``
       judges the D = 64 stamps at the acceptance linewidth. With the gear
       steps its stamps lie -0.014 to +0.005 symbols from the channel's
       frame starts, where they drifted to -0.90 symbols before, and it
       passes all 29 checks, the nsy_tr model comparison included. With
       the linewidth scaled to the acceptance ratio the range D = 64 run matches three frames with 1 wrong decision of 2,560
       (``-narrow`` targets below). The requirements state no linewidth for
       these rates.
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
       passes in these runs. The tests require zero errors. With the gear
       steps of the nsy_tr chapter ``test-top-range-dec32`` still had 1,663
       of 3,071 wrong, so the timing loop is not the cause at this rate.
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
       needed. With the gear steps of the nsy_tr chapter the run is
       the same in kind: no two frames are matched, and 7 of 53 beats carry
       no fade bit.
   * - ``test-top-fade-long`` (outside CI)
     - With fades of 200 µs (10 dB, then complete loss) both fades are
       detected and erased, the frame numbers are continuous and the BER
       over the decisions due after the fades is at most 8.5·10^-4 (0 and
       6.2·10^-5 from 8,192 symbols plus one pilot interval after them), and
       every model comparison passes. Two codewords of the frame that holds
       the end of the 10 dB fade are delivered before their decisions are
       due with about half their decisions wrong, so they count as
       misframed. This run predates the carrier and timing changes of this
       release and was not repeated. Acceptance 2 now meets both of its fades
       with no frame misaligned (verification chapter).
   * - Acceptance 3 missed at 60 MBaud (D = 32) and 28.125 MBaud (D = 64)
       (``make accept ACCEPT_ONLY=acquire``, which runs
       ``test-top-range-acquire``)
     - At 2 x 300 kHz no frame is delivered whole and without a wrong
       decision within 1.5 times the limit of 67,584 symbols at these two
       points, and lock is lost and retaken (frame numbers restart). The
       other seven rate points meet the limit with 12,757 to 18,040 symbols,
       the same figures on this release as on the previous one.
       The cause is the laser phase noise at these rates, as in
       ``test-top-range-dec64``. With the linewidth at the acceptance ratio
       (7,200 and 3,375 Hz per laser) the same points met the limit with
       10,623 and 11,634 symbols before the last carrier changes. Acceptance 3
       states no linewidth.
   * - Mutant equivalence proofs are not run by eqy or mcy
     - The requirements name eqy or mcy for proving a surviving mutant
       equivalent. M04 is proved by the Yosys ``equiv`` passes and M17, M19,
       M25, M26 and M31 by SymbiYosys k-induction on a miter of the original
       and the mutated module (``make prove-mutants``,
       ``dv/mutants/README.rst``), with the assumptions of M19 and M25 proved
       on the parent. No eqy or mcy configuration exists. The proofs run
       outside CI, and one link of the M25 argument (the flush wiring in
       ``nsy_top``) was read, not proved.
   * - CI wall time over the ten-minute aim
     - ``bash .ci/run`` took 13 min 57 s (13 min 31 s one revision earlier)
       on 8 cores in a clean clone with an empty home folder while one
       synthesis run shared the machine, and
       16 min 52 s in an earlier run of this release with four (26 min 41 s
       in the previous release). ``make mutants`` took 202 s and 237 s of it
       for the 22 mutants that run, against 682 s before, because
       ``.ci/run`` now installs ccache and every Verilator build goes through
       it, so a mutant reuses the objects that ``make test`` compiled for its
       unit wherever the mutation leaves the generated file alone. Most of
       the rest is ``make test`` (69 targets) and the Verilator build of the
       top-level harness.
   * - Synthesis and timing of every unit at its current RTL
     - The whole top has not been synthesized. ``nsy_ain``, ``nsy_pol``,
       ``nsy_ddc``, ``nsy_cfe`` and ``nsy_llr`` were synthesized at their
       current RTL, ``nsy_csr``, ``nsy_sup``, ``nsy_tr``, ``nsy_cpe`` and
       ``nsy_fsy`` at the previous release, and ``nsy_eq`` did not finish
       (implementation chapter). No register-to-register path fails in these
       runs. The port paths that fail against the 30 % port budget, in
       ``nsy_cpe`` (-352.4 ps), ``nsy_llr`` (-144.6 ps), ``nsy_ddc``
       (-118.7 ps), ``nsy_tr`` (-116 ps), ``nsy_fsy`` (-62 ps) and
       ``nsy_ain`` (-49.9 ps), start at a register of
       ``nsy_csr`` or ``nsy_sup`` at the top and have not been timed there.
       The gradient stage of ``nsy_eq_taps`` is longer with the
       three-multiply form and the gear logic of ``nsy_tr`` is new, and
       neither has been timed in the flow. ``make pnr`` has not been run.
   * - Area well over the estimate
     - Unit synthesis gives 671,552 cells for ``nsy_tr``, 553,012 for
       ``nsy_ddc``, 466,028 for ``nsy_cpe``, 423,721 for ``nsy_cfe``,
       288,607 for ``nsy_pol`` and 227,641 for ``nsy_ain``, and an earlier
       module run put ``nsy_eq`` near 0.95 million, against an estimate of
       450,000 to 600,000 for the whole block. The equalizer's 84 gradient
       products (three per complex tap, previously 112) run at the full beat
       rate, because DD-LMS must be able to update from every window, the
       sixteen interpolators of ``nsy_tr`` are full-rate Farrow structures,
       and the 32 rotations per clock of the ``nsy_ddc`` front NCO and its
       halfband stages run at the converter rate. ``nsy_eq`` has not been
       synthesized with the three-multiply gradient.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage and mutation of every unit in one CI stage, and formal proofs
       in CI
     - ``make formal-tr`` proves the repacker but runs outside CI. Coverage is
       not measured.
   * - ``FSY.MAP_LEAD`` is writable
     - ``nsy_fsy`` ends its own stream-map correction ``L_map`` beats after a
       request, while ``nsy_eq`` and ``nsy_cpe`` change the streams on the
       beat that carries the exchange mark. With any value other than 48 the
       beats between the two ends leave ``nsy_fsy`` with the streams exchanged
       (or exchanged twice) and are delivered as resolved. The bound checker of
       ``nsy_cpe`` catches the mismatch in simulation only. Ending the
       ``nsy_fsy`` correction on the mark, or fixing ``L_map`` at 48, is not
       built.
   * - A resolved flag per ``nsy_cpe`` lane
     - A Y row reload of ``nsy_eq`` clears the one resolved flag of
       ``nsy_cpe``, so both streams are erased until the next hand-over or
       pilot, and the first pilot report then decides the rotation of the X
       lane alone although that lane did not change (design review E2).
       Clearing only the lane fed by the Y row is not built.
   * - Concurrent acquisition steps and step timeouts per decimation band
     - The ``nsy_sup`` sequencer runs its acquisition steps one after the
       other with one set of timeouts. Acceptance 3 is met at seven of nine
       rate points and missed at 60 and 28.125 MBaud, where the misses come
       from the laser phase noise of 2 x 300 kHz at those rates (the same
       points meet the limit with the linewidth at the acceptance ratio), not
       from the order of the steps, so neither change was built.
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
   * - The range bench takes nsy_sup outputs from the design
     - The chain bench scores nsy_sup against its model and drives the unit
       models from it, but ``dv/top/nsy_tb_range.cpp`` still takes the ctl
       and fade values of nsy_sup from the design, so the range tests do not
       check nsy_sup. In both benches the nsy_sup model takes the unit
       statuses of the block, not those of the unit models. The register
       model of nsy_csr (``dv/model/nsy_model_csr.h``, checked by
       ``cmp-csr``) runs beside the block in ``test-top-registers`` and
       ``test-top-tunables`` only, so the other top tests take the nsy_csr
       outputs from the design.
   * - The nsy_sup chapter leaves clocks open
     - The chapter gives no clock for the running counters and the copies
       of the report and stamp in ``sup_csr_sts``, and the model of nsy_sup
       compares them with two clocks of slack (``doc/verification.rst``,
       Model comparison).
   * - ``TR_ACQ.LW_SHIFT`` is static in nsy_tr
     - The register table makes the ``TR_ACQ`` word a tunable, and nsy_tr
       takes its gain shifts with every beat, but ``LW_SHIFT`` is static in
       the unit, so a write under lock changes the length of a long window
       under way. ``test-top-tunables`` does not write it.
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
   * - ``nsy_cfe`` fine-angle test between 150 and 900 MBaud
     - The magnitude test compares ORed rail magnitudes, whose ratio to the
       true magnitude depends on the angle, so windows fall back to the
       coarse angle more often than the laser walk requires. In the
       floating-point model of the ``nsy_cfe`` chapter the SP-QPSK estimate
       as used has 1.6·10^-3 cycles per symbol rms at 450 MBaud and 12 dB,
       against 8.4·10^-4 for the fine angle alone. At 28.125 MBaud windows
       that pass the test often carry a wrong period. A comparison of true
       magnitudes with a programmable threshold is not built. No top-level
       test runs between 150 and 900 MBaud with QPSK.
   * - ``win_log2`` changed under the ``nsy_cfe`` loop
     - The window length is taken per window, but r and h are not rescaled to
       it, and the gains and N are sampled later than the length. On a
       Doppler ramp a shorter window multiplies the rate that r adds to F,
       and h is complete at once after a longer window with too small a
       rate. The transient has not been run. Windows of 256 beats and more
       have no acquisition gains (``nsy_cfe`` chapter, Gears).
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
   * - A restart clears the sweep part of the sweep offset
     - Every restart flushes F and clears the sweep part of
       ``sweep_offset``. The handover part is kept, so a drift that the
       handover followed in tracking is kept, but a drift that F alone
       carried (a fade, or a residual below the handover threshold) is lost,
       and the new sweep covers only ``sweep_span`` around the kept offset.
       A handover part that a false lock walked away is cleared only by a
       retune or by clearing ``CTRL.ACQ_EN``.
   * - No fade detection in ``SUP_SWEEP``
     - The fade detector is off in the sweep, and nsy_pol does not mask
       faded beats in the lag sums. A dropout can pass the in-range test on
       filtered noise and end the sweep with the residual outside the
       carrier loop range.
   * - ``freq_report`` across a restart
     - ``freq_report`` keeps its last value after a restart while
       ``SUP_SWEEP_OFFSET`` is cleared, so the two do not add up to the
       carrier until the loop reports again. ``SUP_STATE.FREQ_HELD`` is set
       for that time, but ``freq_report_valid`` does not show it.
   * - The handover hold of 256 ticks rests on an estimate
     - A front-NCO step under lock is in flight for 256 ticks after the
       front NCO takes it, because ``front_step`` must hold until the marked
       beat reaches ``nsy_cfe``. The latency was taken from the estimate of
       about 120 ticks to the ``nsy_cpe`` VV status at 4 samples per symbol,
       not measured at every decimation. ``test-top-nco-handover`` checks the
       value of ``front_step`` on every marked beat at ``nsy_cfe`` at D = 1
       only.
   * - A Doppler ramp is followed only up to one handover step per 256 ticks
     - With the reset step the limit is about 1.9·10^-6 cycles per symbol
       squared at D = 1 and 2.88 samples per symbol. A steeper ramp keeps F
       above ``SUP_HAND_THRESH`` and can carry it out of the estimator range
       over a long enough time.
   * - The preamble zone loop is 57 beats long
     - ``fsy_tr_defer`` is formed from frame positions that a slip drop
       reaches 57 beats later, over the 24-cycle limit for feedback loops.
       The loop has no gain and its zone has margin for a drop in flight.
   * - Pilot reports after a fade that shifts the symbol timing
     - Until the pilot alignment check of ``nsy_fsy`` steps the position,
       reports are taken on the symbol next to the pilot, so ``nsy_cpe`` can
       resolve or correct a stream wrongly until the next preamble hand-over.
   * - Degenerate convergence in tracking
     - The detector of ``nsy_eq`` runs in the CMA setting only, that is until
       carrier lock, covers lags of one symbol, assumes independent data on
       the two polarizations and has no stability limit measured for DP-BPSK
       below s = 5 (``nsy_eq`` chapter). A degenerate convergence in
       tracking is found by ``nsy_fsy`` at the next preamble hit, and until
       then stream Y carries the data of X and is delivered as resolved
       (``test-top-dp-degenerate`` prints the count of that interval).
   * - Erasures after a Y row reload
     - After a reload ``nsy_cpe`` erases both streams until the first pilot
       report 10 beats on or, with pilots off, until the hand-over at the
       next preamble hit, up to one frame (1,954 zero LLRs in
       ``test-top-dp-degenerate-pilots-off`` at a frame of 1,024 symbols).
   * - DD-LMS is the reset tracking setting
     - ``EQ.DD_LMS`` resets to 1. The equalizer runs CMA tracking from
       carrier lock and DD-LMS from the DD start, 8,191 clean ticks after
       carrier lock with the carrier tracking gear and the VV flag (about
       12,000 cycles at D = 1 and 2.88 samples per symbol). That start lies
       beyond the end of every top-level test in CI except
       ``test-top-chain`` (DD start near cycle 12,000 of each acquisition),
       the two ``test-top-dp-degenerate`` tests and the four
       ``test-top-dd-*`` tests, one per format, and fades pause the DD settle
       counter, so the other tests run CMA tracking in ``SUP_TRACK``
       whatever ``EQ.DD_LMS`` says. Their chain status lines show no DD
       start. The acceptance points stop at 100 errors, and the DP-QPSK
       points from 10 to 11.5 dB stop within 80,640 bits of the 16th frame
       in ``SUP_TRACK``, before the DD start, so ``make ACCEPT_ONLY=dp-qpsk
       accept`` measures the CMA tracking interval after lock. A DP-QPSK
       point at 11 dB counted from the 80th frame in ``SUP_TRACK``
       (``Vnsy_top ber 21 11.0 100 4000000 3000000 80 dp-qpsk``) gave
       8.5·10^-4 (111 errors in 130,048 bits) with DD-LMS and 7.6·10^-4
       (113 in 148,992) with ``NSY_CHAIN_EQ`` 0x00070005, against 1.9·10^-3
       from the 16th frame in the acceptance run. ``test-top-chain-cma`` is
       the one top-level test of CMA tracking.
   * - DD-LMS phase references are old
     - The extrapolated ``nsy_cfe`` phase is 15 beats old and the ``nsy_cpe``
       estimate that starts the residual phase tracker 33 beats, also with the
       5-beat ``nsy_cfe`` schedule, which would allow 11 and 29. The stability
       of the tangential mode below a DD step of 3 is a root estimate and is
       not tested.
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
   * - Stamp accuracy against the channel has few specified bounds
     - Each stamp is checked exactly against the stamp that the nsy_fsy
       model's frame start and the testbench's time log give under the
       nsy_sup chapter. Against the channel's symbol centre only the quarter
       symbol of the nsy_tr chapter comes from the specification. The other
       bounds there (0.5 DDC-output samples for the point, 0.25 for its
       fraction, 0.1 symbols of spread) are the tests' own. The D = 64
       placement rests on the group delay 6(D - 1) of the nsy_ddc chapter,
       which ``test-top-range-stamps-d64`` confirms to within 0.1 DDC-output
       samples once the stamps settle.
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
   * - No cycle watchdog in the ``nsy_fsy`` and ``nsy_llr`` testbenches
     - A mutant that hangs either unit is caught only by the runner's
       wall-clock limit of 1,800 s per test, which counts as a failure of the
       run, never as a kill. The limit was raised from 600 s after a
       ``test-fsy`` build of M05 passed 600 s on a loaded machine.
