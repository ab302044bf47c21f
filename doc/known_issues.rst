Known issues
============

Each line names a missing feature, a failing test or a missed target, with
the reason. Tests listed here still run in ``make test`` and are reported as
known failures. The make targets among them are kept, with the same reasons,
in ``dv/known_failing.txt``, each with the FAIL lines that it is expected to
print. Any other failure of such a target fails ``make test``.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Loss budget (``make accept-budget``, outside CI)
     - On revision 79da5fa the ``none`` rows give 7.23 dB (0.44 dB) in
       SP-BPSK and 10.96 dB (1.16 dB) in DP-QPSK, no stage row moves by more
       than 0.07 dB, and ``late`` gains 0.15 dB and 0.22 dB. The budget has
       no row for converter and AGC quantization or for the resampling to
       T/2 (verification chapter, Loss budget). In DP-QPSK the model chain's
       frame numbers depart from the block's at 10.0 and 10.5 dB in the
       ``ddc`` row, at 10.0 dB in ``interpolator`` and at 9.5 and 10.0 dB in
       ``carrier``. Those points are not measured, the ``ddc`` crossing
       spans 9.5 to 11.0 dB, and the target exits with an error.
   * - False fades in acquisition while the AGC ripples
     - The AGC flag follows ``agc_locked`` of nsy_ain, which is set at the
       first attack, while the acquisition gear still ripples the gain by
       about a quarter for 255 more updates. The fade detector, enabled from
       ``SUP_SWEEP``, can open a fade on a ripple trough. nsy_ain restores its
       gain average for the fade, not the trough gain (nsy_ain chapter, Fade
       restore), so the fade ends by itself. In ``range-acquire 21 0 0
       corners`` (printed with ``NSY_RANGE_STATE_LOG``) the two 3.6 GBaud
       corners at -50 ppm each open such a fade in ``SUP_SWEEP``, which ends
       24 and 26 clocks later, and their first good frames come after 19,072
       (+Rs/5) and 18,048 symbols (-Rs/5). ``test-top-noisy-pilot`` also opens
       one in ``SUP_SWEEP`` and reaches ``SUP_TRACK`` at clock 5,568. The false
       fade itself is not removed. An ``agc_locked`` that also waits for the
       tracking gear met the four 3.6 GBaud corners at 19,072 to 21,136
       symbols with ``agc_timeout`` at 1,024, but it moves every acquisition,
       and ``test-top-dd-dp-bpsk`` then failed its frame rule (rows of nsy_eq
       not separated at carrier lock), so it was not kept. After a holdover
       expiry inside a complete loss (``test-top-fade-end-restart``) the
       reference is taken while the gain is still coming down from its limit,
       and the fade that opens on the undershoot is held until
       ``holdover_max`` restarts the sequence again, 4.6 µs after the
       signal's return. The first good frame then comes 127,840 symbols after
       the return, within the 196,608 of acceptance 3.
   * - Clipping at the reset AGC target
     - Negligible clipping is taken to mean a cost of at most 0.05 dB of
       SNR, a twentieth of the SP-BPSK loss target. The reset
       ``AIN_AGC.TARGET`` of 0x2000 is kept, and whether it meets that
       figure rests on an estimate, not a measurement. At SP-BPSK, 2.5 GBaud
       (2.88 samples per symbol) and Es/N0 7.7 dB, near the RTL's BER 10^-3
       point, 0.64 % of the rail values at the ``nsy_pol`` output and 0.02 %
       at ``nsy_tr`` reach ±511 (0.88 % and 0.09 % at 12 dB). Taking the
       rails as Gaussian, that clip rate at ``nsy_pol`` adds distortion
       worth 0.015 dB of SNR at 7.7 dB and 0.045 dB at 12 dB, and 0.002 dB
       and 0.005 dB at a target of 0x1800 (0.12 % and 0.13 % of the rails
       clip). The stage figures cannot resolve these costs. The magnitude
       SNR at the ``nsy_tr`` centres is 9.62 to 9.70 dB at 7.7 dB for every
       target from 0x2000 to 0x0800 (12.55 to 12.61 dB at 12 dB), highest at
       0x2000, because clipping narrows the magnitude spread that it
       measures. The SNR at the ``nsy_eq`` output rises as the target falls
       (10.59, 10.60, 10.66 and 10.86 dB at 0x2000, 0x1800, 0x1000 and
       0x0800 at 7.7 dB, 14.18 to 14.64 dB at 12 dB), also from 0x1000 to
       0x0800 where no rail clips anywhere, so most of that rise follows the
       signal level through the equalizer and is not clipping. Its cause was
       not traced. The earlier reading of this row, which took the rise at
       the ``nsy_eq`` output as the cost of clipping, is withdrawn. The
       decisions in ``SUP_TRACK`` (9 of 14,844 wrong at 0x2000, 9 to 10 of
       about 18,500 at the lower targets) are too few to tell the targets
       apart. A lower reset target was not made for these reasons: the
       detector gain of ``nsy_tr`` and ``ted_power`` scale with the signal
       power (``ted_power`` read once at the end of the 7.7 dB runs was 67,
       48, 45 and 15 at the four targets, against the reset timing threshold
       of 0x4000), so the loop shifts would need to fall by one per halving
       of the target. At 0x1000 with the four shifts one lower the first
       good frame came after 13,856 symbols at 7.7 dB, as at 0x2000, against
       16,939 without the change (12,844, 12,844 and 11,794 at 12 dB). The
       ``nsy_ddc`` limiter holds its level at T_L = 2^21 whatever the
       target, so at D = 4 (720 MBaud, 12 dB) 0.84 % of the ``nsy_pol``
       rails and 0.28 % of the ``nsy_tr`` rails clip at 0x1000 against
       0.81 % and 0.26 % at 0x2000, and a lower level at D > 1 needs a
       target input to ``nsy_ddc`` (design review L3). Every testbench also
       writes 0x2000 itself. One more bit on the ``nsy_pol`` and ``nsy_tr``
       rails changes the sample format of every unit downstream and was not
       tried. Runs: ``range-dec 0`` seed 3 with ``NSY_RANGE_SPS`` 2.88,
       ``NSY_RANGE_FRAMES`` 30 (about 24,000 centre samples in
       ``SUP_TRACK``), ``NSY_RANGE_ESN0_DB``, ``NSY_RANGE_AGC_TARGET`` and
       ``NSY_RANGE_STAGE_SNR``, ``NSY_RANGE_TR_SHIFT_DELTA`` -1 for the
       shifted run (eight frames), and ``range-dec 2`` seed 3 for D = 4.
   * - ``test-top-fade-doppler-steep``
     - On a carrier ramp of 2.5·10^-7 cycles per symbol squared at 2.5 GBaud
       (1.56·10^12 Hz/s, about 7,800 times the largest Doppler rate of the
       ``nsy_cfe`` chapter) the BER over the decisions due one pilot interval
       after the second fade is 1.74·10^-2 against 10^-2, with one run of
       zero LLRs outside the fades, because F is held in every fade at D = 1
       and falls behind the ramp
       (see the Doppler row of the limits). The figures vary with the draw
       (``build/top/Vnsy_top fade-doppler-steep`` with another seed). The held
       rate is also not complete when the fades begin. A ramp this steep is
       physical only at D = 64, where the held rate is added, and no test
       runs it there with a complete held rate. Before the start taps of
       ``nsy_eq`` the figures were 1.1·10^-2 and 2.1·10^-2 with 4
       misframed codewords. Those were also the figures of
       ``test-top-fade-doppler`` at this rate before that test was set to the
       largest stated rate, and they were the same with the carrier loop held
       or enabled in these fades.
   * - ``test-top-dp-bpsk-pair-y-fsy``
     - The scenario of ``test-top-dp-bpsk-pair-y`` on seed 6 was chosen
       because both rows of ``nsy_eq`` reached ``nsy_fsy`` on polarization Y.
       With the flush registered at the unit inputs the degenerate detector
       of ``nsy_eq`` splits them first, so the bench's precondition
       (``FSY_STATUS.DEGENERATE`` rises at least once) fails while the block
       acquires normally. No seed was found whose run reaches the pair-on-Y
       detection of ``nsy_fsy`` in acquisition and also fails on the
       revision before that detection for the original reason. The
       detection itself is run by ``test-fsy`` and ``cmp-fsy``, and in
       tracking by ``test-top-dp-degenerate-pair-y``.
   * - ``test-top-fade-shift``, ``test-top-fade-shift-qpsk``
     - The channel's path delay grows by one symbol inside the 10 dB fade
       and shrinks by one inside the complete loss. After each fade the
       pilot alignment check finds the shift, shows one ``realign`` report
       and steps the position by -1 and +1, 577 to 582 symbols after the
       fade end. From the settle point after the realignment none of 44,283
       LLRs is wrong in SP-BPSK and one of 103,158 in SP-QPSK, and no
       codeword after it is misframed or misnumbered. The BER from the decisions due
       one pilot interval after each fade is 1.21·10^-2 and 1.27·10^-2 in
       SP-BPSK and 1.12·10^-2 after both fades in SP-QPSK, against 10^-2. The
       first pilot report after each fade lies on a data symbol and leaves
       ``nsy_cpe`` unturned or turns it by a half turn (SP-BPSK), or by
       three quarter turns and one quarter turn (SP-QPSK). The decisions
       from that report to the realignment carry tags one symbol off, in
       SP-QPSK with the rotation (row on pilot reports after a fade that
       shifts the symbol timing), which gives 189 and 194 wrong decisions
       and 180 zero LLRs in 566 in SP-BPSK, and 401 and 389 wrong decisions
       and 394 and 396 zero LLRs in 1,388 in SP-QPSK.
   * - Laser phase noise at low symbol rates (``test-top-range-dec64``;
       ``test-top-stamp-d64`` passes on this release)
     - The range tests use 2 x 300 kHz at every rate. At 28.125 MBaud that
       is Δν·Ts = 2.1·10^-2, a phase walk of about 1.0 rad rms per 8-symbol
       beat, beyond what Viterbi-Viterbi over windows of 8 or more symbols
       can follow in BPSK. ``test-top-range-dec64`` reached SUP_TRACK, but
       2,688 of 5,358 decisions were wrong and two frames were matched where
       three are wanted. With the gear steps of the nsy_tr chapter it kept
       frame lock in SUP_TRACK to the end of the run, but none of the 27
       codewords delivered matched a transmitted codeword within the test's
       rule, so no frame was matched. With the start taps of nsy_eq it
       matches 5 whole frames, but 130 of the 256 decisions delivered in
       SUP_TRACK and 2,488 of 4,774 overall are wrong, and frame lock is
       lost before the end of the run (``SUP_STATE`` 0x00010000).
       ``test-top-stamp-d64`` did not reach SUP_TRACK
       within 400,000 cycles with its seed. With the gear steps it reaches
       SUP_TRACK at cycle 142,016 and its first four stamps lie -0.015 to
       -0.007 symbols from the channel's frame starts, but lock is lost
       after them, so 4 of the 6 wanted stamps are taken. ``test-top-stamp-d64-narrow``
       judges the D = 64 stamps at the acceptance linewidth. With the gear
       steps its stamps lie -0.014 to +0.005 symbols from the channel's
       frame starts, where they drifted to -0.90 symbols before, and it
       passes all 29 checks, the nsy_tr model comparison included. With
       the linewidth scaled to the acceptance ratio the range D = 64 run matches three frames with 1 wrong decision of 2,560,
       and none with the anti-alias filter of ``nsy_tr`` (``-narrow``
       targets below). The requirements state no linewidth for
       these rates.
   * - ``test-top-range-dec8`` to ``-dec32`` (outside CI)
     - Decisions wrong in SUP_TRACK at 2 x 300 kHz: 19 of 2,560 at
       257.14 MBaud (D = 8), 692 of 1,792 at 200 MBaud (D = 16) and 7,136 of
       13,806 at 60 MBaud (D = 32). The D = 8 figure is the same with and
       without the anti-alias filter of ``nsy_tr``. Without it all 19 lie in
       the first codeword delivered in SUP_TRACK. Its cause has not been
       found. At
       D = 16 and 32 the cause is the laser phase noise of the row above
       (Δν·Ts = 3·10^-3 and 10^-2). With the linewidth scaled to the
       acceptance ratio, ``-dec16-narrow``, ``-dec32-narrow`` and
       ``-dec64-narrow`` pass with the filter, where ``-dec32-narrow`` had 3
       of 2,309 wrong (3.75 samples per symbol, noise folding) and
       ``-dec64-narrow`` 1 of 2,560 before it. With the gear steps of the nsy_tr chapter
       ``test-top-range-dec32`` still had 1,663 of 3,071 wrong, so the
       timing loop is not the cause at this rate. ``test-top-range-dec2``
       and ``-dec4`` pass with the filter (none of 2,560 wrong in either), and
       again on 5a9eb00, which has the release RTL, with none of 1,792 and
       2,048 decisions in SUP_TRACK wrong (none of 7,344 and 16,557 overall).
   * - ``test-top-range-doppler`` (outside CI)
     - At 28.125 MBaud (D = 64, 2 x 300 kHz) SUP_TRACK is reached, but none
       of the 42 codewords delivered matches a transmitted codeword within
       1/8 of its decisions (laser phase noise as above), so no frame is
       matched and the zero crossing of the ramp at 600 µs is not judged on
       decisions.
   * - Cold acquisition at 2 x 300 kHz missed at 60 MBaud (D = 32) and
       28.125 MBaud (D = 64) (``test-top-range-acquire``, outside CI)
     - Acceptance 3, with the linewidth of acceptance 1 scaled to the symbol
       rate, is met at all nine rate points in all four sign pairs of clock
       and carrier offset (verification chapter). At 2 x 300 kHz, which the
       requirements do not set for these rates, no frame is delivered whole
       and without a wrong decision within 1.5 times the limit of 67,584
       symbols at these two points (101,380 and 101,378 symbols run). The
       other seven rate points meet the limit with 11,740 to 18,048
       symbols. The cause is the laser phase noise at these rates, as in
       ``test-top-range-dec64``.
   * - Mutant equivalence proofs are not run by eqy or mcy
     - The requirements name eqy or mcy for proving a surviving mutant
       equivalent. M04 is proved by the Yosys ``equiv`` passes and M17, M19,
       M25, M26, M31, M33, M43, M45, M51, M53, M56 and M57 by SymbiYosys on a
       miter of the original and the mutated module, by k-induction or, for
       M51, by ``abc pdr`` (``make prove-mutants``, ``dv/mutants/README.rst``),
       with the assumptions of M19 and M25 proved on the parent. No eqy or mcy
       configuration exists. The proofs run outside CI, and one link of the
       M25 argument (the flush wiring in ``nsy_top``) was read, not proved.
   * - Synthesis and timing of every unit at its current RTL
     - The whole top has not been synthesized. ``nsy_sup`` (ec6f1d0),
       ``nsy_ain`` and ``nsy_csr`` (703208f), ``nsy_fsy`` (7497dbf) and ``nsy_llr``
       (7be19bc) meet timing at their current RTL with the constraints of
       this release. ``nsy_pol`` and ``nsy_cfe`` (bd12ecd) met timing at
       earlier RTL without the driving cells, loads and reset timing of this
       release, and both register their flush input since. ``nsy_ddc``,
       ``nsy_tr`` and ``nsy_cpe`` changed after their last finished run, so
       their figures are from earlier RTL, and the port paths of the first
       three that failed the 30 % budget (``nsy_cpe`` -352.4 ps, ``nsy_ddc``
       -118.7 ps, ``nsy_tr`` -116 ps) are registered now but not yet timed
       with the registers. The runs of ``nsy_tr`` and ``nsy_cpe`` at bd12ecd
       were stopped for memory beside a layout run in detailed routing, and
       ``nsy_ddc`` was not started for time. ``nsy_eq`` has not finished a whole-unit
       run in two hours. Of its submodules run alone, ``nsy_eq_err`` and
       ``nsy_eq_win`` meet timing, ``nsy_eq_phase`` has -24.5 ps on a path
       from its input ``win_phase_count`` to its output ``phase_win_cfe_ok``
       that lies inside ``nsy_eq`` and carries both port budgets, and
       ``nsy_eq_sym`` and ``nsy_eq_taps`` had not finished and were not
       started again for time. The gradient stage of ``nsy_eq_taps``
       with the three-multiply form and the gear logic of ``nsy_tr`` have not
       been timed in the flow.
       ``make synth DESIGN=nsy_tr_aaf`` misses the port budget by 161.6 ps,
       on paths from the registered input beats through the whole anti-alias
       filter to its output port. Inside ``nsy_tr`` that output feeds the
       history register of the timing loop directly, and that path has not
       been timed, because the ``nsy_tr`` run has not finished.
   * - Area well over the estimate
     - The units sum to about 3.8 million cells (implementation chapter),
       6.4 to 8.5 times the estimate of 450,000 to 600,000 for the whole
       block. The largest are ``nsy_eq`` (about 950,000 from a module run of
       the previous release), ``nsy_tr`` (671,552) and ``nsy_ddc``
       (553,012). The equalizer's 84 gradient products run on every beat,
       although the requirements ask only for DD-LMS over a decimated subset
       of symbols. They stay because the ``nsy_eq`` chapter allows updates
       from every window (``cma_decim`` and ``dd_decim`` 0), and sharing one
       gradient datapath over several windows changes that chapter and the
       DD-LMS loop latency.
       The anti-alias filter of ``nsy_tr`` now forms its products from the
       signed digits of its coefficients, as 15 shifted pair sums per
       sample, and maps to
       130,506 cells in ``make synth DESIGN=nsy_tr_aaf``, against 219,414 for
       the 320 general products it replaced (implementation chapter). A
       table of 9 terms per sample on 7 fractional bits (30.1, 26.0 and
       23.9 dB of rejection in bands 1 to 3) made one wrong decision in the
       first acquisition of ``test-top-chain``, in ``SUP_FRAME``, where the
       test requires none, so the least-squares table was kept digit for
       digit. Fewer taps in the bands that need less rejection were not
       tried.
   * - ``nsy_csr`` not routed, and no layout of the larger units
     - Every layout of ``nsy_csr`` stopped in clock tree synthesis at the
       flow's hold buffer limit (RSZ-0060), or in power grid insertion at
       65 % utilization. On the release RTL at 55 % utilization the hold
       repair met 617 endpoints at the data inputs of the capture tiles,
       -504.5 ps before repair and -275.1 ps after 6,013 buffers, because the
       tiles' clock pins hang on long unbuffered wires of a tree of their own
       and see the clock about 250 ps after the tap line registers that write
       them. Two runs with other clock tree options left that tree as it was
       (implementation chapter, Layout, with the untried remedies). The
       requirement to route ``nsy_csr`` at both corners is missed after
       these attempts, and ``nsy_csr`` has not been laid out with the
       driving cells, loads and reset timing of ``syn/constraint.sdc`` or
       since its RTL last changed (the retune mode fields one clock later).
       ``make test-csr-netlist`` has not been run since that change.
       ``nsy_sup`` passes the layout gate at both corners (implementation
       chapter, Layout). Every unit other than ``nsy_sup``
       and ``nsy_csr`` has more than 60,000 cells, and a layout of that size
       needs about 18 GB in this flow, more than the machine used could give
       beside other work. The implementation chapter lists each unit's cell
       count and scaled memory need.
   * - Fast-corner libraries of another release
     - The platform's fast-corner standard-cell libraries are a later release
       than the slow-corner ones, and the flow warns (STA-1111) that some
       arcs of the fast cells, XOR and XNOR among them, have no match in the
       slow cells. The effect on the fast-corner slack of ``make pnr`` has not
       been examined.
   * - ``test-csr-netlist`` leaves checks out of the run from X
     - Icarus takes no concurrent assertions, so the bound APB checker runs
       on the netlist only in the two-state Verilator run, where every flop
       and RAM word starts from random values instead of X. The two stimulus
       counts and the checker that look into the RTL capture block are left
       out of both netlist runs, because the netlist keeps none of those
       signals. Icarus takes no seed for the process stream of ``$urandom``,
       so its run always draws the same stimulus. The cell models have no
       delays, and no timing annotation is simulated. The testbench sees the
       netlist outputs 0.2 ns after they change, so that a process woken by
       a clock edge takes the values from before the edge, as it does on
       the RTL.
   * - No toggle coverage of the top-level tests
     - ``make cover`` builds the top-level harness with line and cover-point
       coverage only, compiled at ``-O0``, because with toggle coverage at
       ``-O1`` the build did not finish in 44 minutes. The toggle figures of
       the verification chapter come from the unit tests and model
       comparisons. A top-level build with toggle coverage at ``-O0`` was
       started once and broke off after 6 minutes, when the wrapper script
       it was running was edited, so its build time is not known.
   * - Level limiter arms of ``nsy_ddc_gear.sv`` at its floor
     - Lines 350 and 355 cannot be reached from the ports of ``nsy_ddc`` and
       stay uncovered. Line 350 applies only below L = 64, which L never
       takes. Line 355 needs B_L > T_L while L = 64, with the samples of the
       beat scaled with L = 64 or 65, and B_L at L = 65 is bounded by
       1.60·10^6 against T_L = 2^21 (``make ddc-level-bound``, bound in the
       verification chapter, Uncovered points). Lines 358 and 359, which no
       test reached on a376333, are run by the ``level on target`` case of
       ``test-ddc`` from 0ea1e27.
   * - Arms that return from a function and share an ``if`` chain
     - Verilator 5.052 never counts the taken arm of an ``if`` whose arm
       returns from a function. From 9e1d651 ``dv/cover/run_cover.py``
       counts such an arm from the conditional of its return, or as the
       calls that reach its ``if`` less the counts of its other arms. Where
       two arms of one chain are left to that difference, the data give only
       their sum, so 13 points stay uncovered although their sums show each
       group reached: the three QPSK arms of ``sector`` in
       ``nsy_cpe.sv`` (182, 184 and 186) and the clamp pairs ``nsy_ain.sv``
       63 and 65, 72 and 74, ``nsy_ddc_gear.sv`` 102 and 104, 117 and 119
       and ``nsy_pol_comb.sv`` 48 and 50. The coverage table of the
       verification chapter was taken on a376333 before the correction and
       counts 36 such points as uncovered.
   * - ``c_slip_in_fade`` rests on a test without laser phase noise
     - ``nsy_cpe`` leaves the phase walk over a fade as a multiple of π
       in BPSK, so the quadrant that the first hand-over after the fade
       carries is the jump plus that walk, rounded to a multiple of π.
       ``test-top-slip-in-fade`` runs a 4 µs loss at 2 x 300 kHz, which
       walks about 3.9 rad rms, and with its seed 3 the hand-over carried
       quadrant 0 on bd12ecd, so ``c_slip_in_fade`` was not hit (quadrant 2
       with seeds 1, 2, 4 and 5). At 2 x 1 kHz the same loss still gave
       quadrant 0 with seeds 2 and 5, because the held ``nsy_cfe``
       frequency also leaves a drift (about 0.4 rad/µs before the fade in
       a run of seed 3 without phase noise). ``test-top-slip-in-fade-clean``
       runs the lasers without phase noise over a 0.4 µs loss and checks
       quadrant 2. Seeds 1 to 11 all handed over quadrant 2 this way, where
       the 0.4 µs loss at 2 x 300 kHz gave quadrant 0 with seeds 2 and 3 of
       1 to 5. A slip inside a long fade at the acceptance linewidth cannot
       be told from the walk, so the point is hit only in the clean form.
   * - Gap of a free coast measured modulo 2^24
     - ``nsy_fsy`` measures the time across a kept flush modulo 2^24
       sixteenths of a converter sample, so step 1 must come within 65,536
       converter beats (146 µs) of the last beat that left before the
       restart. A step timeout shorter than the refill of the units behind
       ``nsy_ain`` restarts the free coast again and again before step 0,
       and the lag is then lost. The numbering is still judged at the next
       detection. No test runs such a timeout.
   * - Budget of the ``nsy_llr`` FIFO at a restart with pilots off
     - At 3.6 GBaud in DP-QPSK with ``N_cw`` of 16,384 and pilots off the
       reader has a spare clock only at preambles, and the catch-up or lead
       that a restart leaves (-16 to +8 symbols at D = 1, measured before the
       free steps stopped at the sixth beat, which moves it by one beat at
       most) adds up to three words above the read rate, as a slip does. The margin of the write
       buffer was worked out by hand from the cycle rules, and no run with
       pilots off, F = 262,144 and +50 ppm was made.
   * - ``test-top-return-dp-pair``
     - After a holdover expiry in a 50 µs loss at 3.6 GBaud in DP-BPSK the
       rows of ``nsy_eq`` come back four symbols apart in seed 44 (X row
       peak at tap 1, Y row at tap 5), beyond the pattern B check of
       ``nsy_fsy`` (-3 to +3) and the largest map delay of ``nsy_eq`` (3).
       Every preamble is then unpaired, so both streams stay erased and no
       good frame arrives within the limit of acceptance 3, though no wrong
       LLR is delivered. A Y row reload after an unpaired detection was
       tried and left out, because the reload rebuilt the same two rows.
       Seeds 41 and 60, with the rows three symbols apart, reacquire with
       both streams in order (first good frame 34,480 and 31,824 symbols
       after the return). Seed 41 also delivers codewords in ``SUP_TRACK``
       before the loss with both streams one symbol late (frame 36 on),
       which the test counts as misframed. That shift was not traced.
   * - DP map step against a map that is not the identity
     - The map step of ``nsy_fsy`` moves the frame count by the offset
       ``d`` of a hit that delays the pattern A stream, but the composed map
       takes the common delay off both streams. When a hit pairs against a
       map that is not the identity, which takes a Y row reload after an
       earlier map, both streams can move where the count does not, and
       the tags then lie up to 3 symbols off, with nonzero LLRs, until the
       window finds the frame again (up to four frames at a window of 2).
       Found by reasoning in the design review, no test reproduces it. The
       fix is a map step equal to the change of the pattern A stream's
       delay in the composed map.
   * - Slip of a resolved DP stream at an unpaired hit
     - With pilots off and the streams resolved, a preamble hit whose
       pattern B is missed in noise is unpaired and hands nothing over, so
       a quadrant that it measures on stream ``a`` (a slip in a fade) is not
       applied and that stream leaves inverted until the next hit. Found by
       reasoning in the design review, no test reproduces it.
   * - Late DP-BPSK reacquisition after a holdover expiry
     - In the scenario of ``test-top-return-dp-pair`` on 388b0b3, seeds 43,
       47 and 56 of 1 to 60 reach ``SUP_FRAME`` 2,145 to 4,337 clocks after
       the signal's return with the CMA and frame flags clear (``SUP_STATE``
       0x01B06) and stay in frame search until the frame step timeout. Their
       first good frames come 576,360, 117,168 and 92,648 symbols after the
       return, against a limit of 67,838. In seeds 43 and 47 the carrier
       estimate is 0.020 and 0.028 cycles per symbol off when ``SUP_FRAME``
       is reached. Seed 58 takes two step timeouts after the return and
       delivers its first good frame after 74,504 symbols. The cause was not
       traced, and no make target runs these seeds.
   * - Sweep check latency at 2 samples per symbol and with long lag windows
     - The sweep check of ``nsy_sup`` decides on disjoint blocks of 16 lag
       windows, so a carrier loop locked on an alias is restarted up to
       16,384 / S symbols after the flags set, plus the flush. At S = 2
       this exceeds the 8,192 symbols of margin in the acquisition budget
       by up to 2,048 symbols, and a larger ``POL.ACC_LOG2`` lengthens the
       blocks in proportion. A sliding sum over the last 16 windows would
       halve the wait and was not built. ``test-top-return-false-lock``
       runs at S = 2.88 only.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage in CI
     - ``make cover`` builds every unit and top-level test again with
       coverage, which took about 50 minutes on up to twelve jobs, so it runs
       outside CI. ``make formal`` runs in CI.
   * - ``FSY.MAP_LEAD`` on a request without an exchange
     - ``nsy_fsy`` ends its correction of an exchange on the exchange mark,
       but a map request that only changes the delays raises no mark, so its
       correction still ends ``L_map`` beats after the request. With a value
       other than 48 up to ``|MAP_LEAD - 48|`` beats leave ``nsy_fsy`` with
       one stream shifted against the other by the relative delay. A mark of
       every map change from ``nsy_eq`` is not built.
   * - A resolved flag per ``nsy_cpe`` lane
     - A Y row reload of ``nsy_eq`` clears the one resolved flag of
       ``nsy_cpe``, so both streams are erased until the hand-over at the
       next preamble hit although the X lane did not change. Clearing only
       the lane fed by the Y row is not built.
   * - Concurrent acquisition steps and step timeouts per decimation band
     - The ``nsy_sup`` sequencer runs its acquisition steps one after the
       other with one set of timeouts. Acceptance 3 is met at seven of nine
       rate points and missed at 60 and 28.125 MBaud, where the misses come
       from the laser phase noise of 2 x 300 kHz at those rates (the same
       points meet the limit with the linewidth at the acceptance ratio), not
       from the order of the steps, so neither change was built.
   * - Holdover-rate select in ``nsy_cfe``
     - ``nsy_sup`` selects from the decimation: from D = 16 up ``nsy_cfe``
       adds its held rate h in fades once h is complete, and below that F is
       held, because there the walk of h over a long fade exceeds the drift
       of the largest Doppler rate (design review F1). No register overrides
       the choice, and no run has a complete held rate in a fade at D = 16 to
       64.
   * - An interrupt cause for a renumbered frame
     - ``FSY_STATUS.RENUMBERED`` is read-only and stays set until a retune
       or a clear of ``CTRL.ACQ_EN``. No interrupt cause of its own and no
       count exist, so software reads the bit at the ``LOCK`` interrupt
       after a reacquisition (design review N5).


Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mutant M54 is waived, not proved
     - M54 resets the band of the ``nsy_tr`` anti-alias filter to 3 instead
       of 0. It is argued equivalent in ``dv/mutants/waived.txt``: both
       copies hold the band of the nominal step from the first clock after
       reset, before the filter output can be taken. A miter of ``nsy_tr``
       with its other submodules cut out passed its base case, but its
       induction did not finish in 900 s, because it has to show the two
       copies of the filter datapath equal. It is the only waiver of the
       two that the requirements allow.
   * - Timing holdover before the first long-window result
     - A fade that comes within 2^15 input beats of lock or of an earlier fade
       (about 73 µs at 2.5 GBaud and 2.88 samples per symbol, 36 µs at
       3.6 GBaud, 4.66 ms at 28.125 MBaud) finds no long-window result, and
       ``nsy_tr`` holds its integrator as it stands, with whatever settling
       error it carries. More than 1 ppm drifts past half a symbol in a
       200 µs fade at 2.5 GBaud. Before the ``nsy_eq`` start taps,
       ``test-top-fade-long`` (outside CI) left frame 1037 one symbol off
       after the 200 µs loss for this reason: pulling in the -0.26 symbol
       drift of the first fade swung the step from +50.69 to +27.4 ppm of
       nominal against the channel's +50 ppm, it was still 1.9 ppm low at the
       start of the loss, and the timing drifted by +0.96 symbols. The pilot
       alignment check did not correct it, because a turn of ``nsy_cpe``
       split its sums (next row). On this revision the
       test passes (29 checks), which was not traced further, so the
       weakness stands by reasoning. A holdover that loads the integrator
       value of the previous holdover was withdrawn after its design review
       (rows H1 to H4), and the proposed fix, a long window that a
       ridden-through fade does not restart, is not built. The trace is
       printed with ``NSY_CHAIN_ALIGN_TRACE``.
   * - The pilot alignment check after a fade needs every BPSK pilot sign
       right, and assumes one turn of ``nsy_cpe`` inside it
     - The check sums its pilots in two parts, before and after the beat from
       which ``nsy_cpe`` applies its resolution from the first report of the
       check, and adds their magnitudes, so a turn between the parts leaves
       the metric. With a single sum, in the run of ``test-top-fade-long``
       before the ``nsy_eq`` start taps, the first report of the check lay on
       a data symbol, ``nsy_cpe`` turned by a half turn between the second
       and the third pilot, the metric at the true offset fell to 4 under the
       threshold of 6, and frame 1037 stayed one symbol off.
       ``test-fsy-half-turn`` drives that case and passes. Sums taken apart
       raise the metric of random signs, so the threshold is 8 of 8 in BPSK
       and 14 of 16 in QPSK. At a pilot sign error rate of 1% a shift is
       therefore found in 91% of checks in BPSK, where the single sum found
       98% when no turn came (``make fsy-pil-odds``). The parts follow the
       first pilot of the check. When ``nsy_cpe`` resolves from a later
       report, or corrects a slip from four later reports inside the check,
       the turn can fall inside a part, which is not covered.
       ``test-top-fade-shift`` and ``-qpsk`` run a shifted fade through
       ``nsy_cpe`` at the top level with the resolution from the first
       report of the check (failing rows above). A resolution from a later
       report inside the check is run by no top-level test.
   * - DP acquisition time not run against acceptance 3
     - In the DP modes ``SUP_CMA`` waits for the dispersion to level off at
       the acquisition step, about four blocks of 1,024 ticks before frame
       search (32,768 symbols at 2 samples per symbol), which uses the
       carrier allotment and, with a fifth block when the CMA flag sets late
       in the wait, the margin of the ``nsy_sup`` acquisition budget. ``make accept ACCEPT_ONLY=acquire``
       runs SP-BPSK only, so no DP acquisition has been measured against
       the limit of two frames plus 65,536 symbols.
   * - The SP modes judge the equalizer settle at the tracking step
     - The SP modes reach ``SUP_FRAME`` before the settle wait, and the
       block test of ``nsy_sup`` then runs at the tracking step, where a
       QPSK equalizer that is still converging can lose less than a
       sixteenth of its dispersion per block. ``SUP_TRACK`` can then come
       before the SP equalizer has settled. This stands by reasoning, since
       the SP start taps already match the pulse and no run has shown it.
   * - Small acquisition margins of ``test-top-dp-bpsk-mixed`` and
       ``test-top-nco-handover``
     - Both pass on this revision. With the anti-alias filter of ``nsy_tr``
       and before the fade re-arm, the unlock window, the kept frame count
       and the pilot-report gate were merged, both failed on their seeds.
       In ``test-top-dp-bpsk-mixed`` the first ``SUP_CARRIER`` step ended at
       its timeout (2,048 ticks) because the two rows of nsy_eq did not
       separate, and later relocks restarted the frame numbers. In
       ``test-top-nco-handover`` a phase slip flagged by nsy_cpe just before
       the preamble of frame 3 in ``SUP_FRAME`` failed that preamble's
       check, and frame 3 was delivered with one codeword. Which change of
       this revision moved the two acquisitions was not traced, and each
       test runs one seed. With channel seeds 4, 5, 6 and 8 the mixed test
       had passed one or two of four runs. The DP-BPSK separation of nsy_eq
       within the carrier step is the part to work on.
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
   * - The nsy_sup model takes the unit statuses of the block
     - The chain and range benches score nsy_sup against its model and drive
       the unit models from it, but the model takes the status structs of
       the block, not those of the unit models, so a status that departs
       from its chapter is seen only through the unit test of the unit that
       forms it. ``test-top-range-acquire`` and the acceptance 3 run compare
       no model and do not check nsy_sup. The register
       model of nsy_csr (``dv/model/nsy_model_csr.h``, checked by
       ``cmp-csr``) runs beside the block in ``test-top-registers`` and
       ``test-top-tunables`` only, so the other top tests take the nsy_csr
       outputs from the design.
   * - The nsy_sup chapter leaves clocks open
     - The chapter gives no clock for the running counters and the copies
       of the report and stamp in ``sup_csr_sts``, and the model of nsy_sup
       compares them with two clocks of slack (``doc/verification.rst``,
       Model comparison).
   * - One clause of the unlock window is not checked
     - Rule 6 of the unlock window moves ``finish`` of a held window up to
       o(k) when it would come before it. No ``cmp-sup`` case reaches that
       clause, and a copy of the model without it still passes every case.
       Read from the rules, rule 5 closes a held window once t is H past
       ``finish``, before o(k) = t - 16,384 can pass it, so the clause may
       be unreachable. The rest of the window is compared in every clock.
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
   * - A Doppler ramp is followed through a fade only with a complete held
       rate and from D = 16
     - ``nsy_cfe`` adds its held rate h in fades only from D = 16 and once h
       has averaged 65,536 symbols per stream of clean windows in the
       tracking gear, and holds F otherwise. A ramp that goes on through a
       fade with F held leaves F behind by the rate times the fade length,
       and recovery within
       one pilot interval needs that product below about 3.9·10^-3 cycles per
       symbol for QPSK and 7.8·10^-3 for BPSK (the VV window of 32 symbols).
       At the largest stated rate of 200 MHz/s that is more than 540 µs of
       fade for QPSK at every symbol rate, and ``test-top-fade-doppler``
       passes at that rate. Both paths still miss that limit inside the reset
       ``holdover_max`` at D = 8 and above (design review F6): with F held
       at 225 MBaud after 4.3 ms against 4.66 ms, and with h added for
       DP-QPSK at 9.8 dB after about 2.9 ms at 112.5 MBaud against 9.3 ms and
       6.3 ms at 28.125 MBaud (12 dB) against 37 ms. These are review
       estimates from the loop model, not runs. The fade tests reach their first fade before h is
       complete. With h complete and added at D = 1 (a development
       revision), a run with the fades moved 90 µs into tracking walked F by
       about 340 kHz per 20 µs fade (``nsy_cfe`` chapter). The walk of about
       100 MHz per 4.4 µs recorded for an earlier held rate was not
       reproduced, so its cause was not found.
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
     - r, h and the window counts are rescaled, and the window offset of the
       gains follows the length of each window, but the register shifts are
       taken later (beat c + 22). Shifts written together with a new window
       length can therefore meet 1 to 4 windows of the old length. The
       rescale and the gain offset sit in front of the stage-24 sum of U and
       r, which no synthesis has timed (design review F5). With the reset
       gains windows of 64 and 128 beats settle two and four times slower
       in beats than W = 32 and are not for acquisition, and no acquisition
       through ``nsy_sup`` was run at those lengths. Windows of 256 beats
       and more have no acquisition gains (``nsy_cfe`` chapter, Gears).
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
   * - Sweep estimates from before the fade decision
     - nsy_pol discards lag windows with faded beats and the sweep takes no
       estimate while a fade is in effect, but a lag window that closes
       within the N + 4 power samples before the onset decision reaches
       nsy_pol is not masked. A dropout that starts in the sweep can still
       end it if that window passes the in-range test.
       ``test-top-sweep-dropout`` drops the signal 0.15 µs into the sweep
       and passes, but no test places the loss so that such a window falls
       in range. After a restart in a complete loss the reference is taken
       from noise, no fade opens, and the sweep can end on filtered noise
       until the sweep check finds the carrier loop on an alias or a step timeout
       restarts the sequence.
   * - Fade levels are set by software per samples per symbol
     - The detector needs runs of N low samples, and at 4 samples per symbol
       at the DDC output one faded sample in ten tests high at the reset
       onset level, so software writes the higher levels of the ``nsy_sup``
       chapter. ``test-top-fade-slow`` passes with them at 4 samples per
       symbol, and no other point between 3 and 4 samples per symbol was run.
       A detector that decided on the mean of the last N samples marked
       every faded beat of ``test-top-fade-slow`` at the reset levels. In
       ``test-top-fade`` it also opened a second fade on a power dip after
       the 10 dB fade, which nsy_ain no longer makes since it keeps its AGC
       gear through a fade, and it has not been tried again.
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
     - One pilot cannot tell the offsets of the alignment check apart, so the
       first report after a fade is sent and resolves ``nsy_cpe`` also when
       the fade shifted the timing. The rotation it sets can be wrong, and
       the beats from it to the step of the check (8 pilots and 4 beats)
       leave with that rotation and unerased. Their tags are one symbol off
       over the same span, so their codewords are wrong in any case. Erasing
       also the beats for which the check favours a shift made
       ``test-top-fade-pilot`` fail (design review P1) and is not built. A
       slip that drops the check leaves the rotation of the first report and
       the shifted tags unerased until the preamble hit of the next frame
       (design review P3).
   * - Degenerate convergence in tracking
     - The detector of ``nsy_eq`` runs in the CMA setting only, that is until
       carrier lock, covers lags of one symbol, assumes independent data on
       the two polarizations and has no stability limit measured for DP-BPSK
       below s = 5 (``nsy_eq`` chapter). A degenerate convergence in
       tracking, on either polarization and up to two symbols apart, is found
       by ``nsy_fsy`` at the next preamble check, and until then one stream
       carries the data of the other and is delivered as resolved
       (``test-top-dp-degenerate`` prints the count of that interval). Rows
       three or more symbols apart on one polarization are not found.
   * - Erasures after a Y row reload
     - After every reload, ``nsy_cpe`` erases both streams until the
       hand-over at the next preamble hit, up to one frame, with pilots on
       as with pilots off, because ``nsy_fsy`` withholds its pilot reports
       from the reload mark to that hand-over. A mark on the beats of a
       hand-over (``s - 1`` to ``s + 7``) waits for the hit after it, so the
       erasure then lasts up to one frame more. At a frame of 1,024 symbols ``test-top-dp-degenerate-pilots-off``
       counts 1,952 zero LLRs from the load to two frames after the reload
       and ``test-top-dp-degenerate`` (pilots at 64) 1,756.
   * - Detector reloads after the frame is found, tested at the top
     - The reload mark path to ``nsy_fsy`` is covered by ``test-fsy`` and
       ``cmp-fsy`` (marks in mid-frame and on the beat before, two after
       and eight after the step of a hit that hands over) and at the top
       only by ``test-top-dp-bpsk-pair-y``, pilots off. A top-level test
       that loads a degenerate Y row through the tap window in ``SUP_CMA``
       after the frame is found, with pilots on and off, and unit cases with
       a mark inside a blind window are not built.
   * - Seed of ``test-top-dp-bpsk-pair-y-fsy``
     - On seed 6 ``nsy_fsy`` reports a degenerate pair (one rise of
       ``FSY_STATUS.DEGENERATE``), which seed 3 no longer shows. On the
       sources of revision 12b8f12 (whose RTL is that of 1033085) seed 6
       detects the frame without a degenerate report and passes, so it does
       not reproduce the acquisition that never detected on that revision.
       Only seed 3 does, and no seed that does both has been found (seeds 1
       to 25 were run on this branch, seeds 3 and 6 on 12b8f12).
   * - Seed 21 of ``test-top-dp-bpsk-pair-y``
     - Run by hand, seed 21 reaches its first good frame after 105,306
       symbols against the limit of 69,410, with three runs of Y row
       reloads and no degenerate report. The cause was not traced.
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
       start. The acceptance points stop at 100 errors. On revision 79da5fa
       the DP-QPSK points from 10 to 11 dB count from clock 9,626, and
       DD-LMS starts at about clock 11,450 and the runs end at clocks 11,808
       to 15,650, so ``make accept ACCEPT_ONLY=dp-qpsk`` measures the CMA
       tracking interval after lock followed by up to 4,200 clocks of
       DD-LMS. The 11 dB point counted from the 80th frame in ``SUP_TRACK``
       (``Vnsy_top ber 21 11.0 100 4000000 3000000 80 dp-qpsk``) gave
       7.1·10^-4 (114.5 errors in 161,792 bits) with DD-LMS and 6.7·10^-4
       (111 in 166,912) with ``NSY_CHAIN_EQ`` 0x00070005, against
       9.7·10^-4 from the 16th frame in the acceptance run.
       ``test-top-chain-cma`` is the one top-level test of CMA tracking.
   * - DD-LMS is no better than CMA tracking in SP-BPSK at one step
     - With the start taps of nsy_eq, the ``dd_converge`` case of
       ``test-eq`` gave a mean squared decision error 1.02 times that of
       CMA tracking alone in SP-BPSK (median of the 23 channels of 24
       without a wrong decision, 0.70 to 1.14), where DP-QPSK gives 0.99 and
       DD is lower on all 24. The DD error of a BPSK symbol also carries the
       noise across the real axis, which the CMA error does not. The case
       therefore holds SP-BPSK to within 5 % of CMA tracking and no longer
       to a lower error (``nsy_eq`` chapter, Verification). In acceptance 1
       the two settings gave losses of 0.22 dB (DD-LMS) and 0.20 dB (CMA
       tracking), again on revision bd12ecd. The reset value of ``EQ.DD_LMS`` was not revisited.
   * - DD-LMS phase references are old
     - The extrapolated ``nsy_cfe`` phase is 15 beats old and the ``nsy_cpe``
       estimate that starts the residual phase tracker 33 beats, also with the
       5-beat ``nsy_cfe`` schedule, which would allow 11 and 29. The stability
       of the tangential mode below a DD step of 3 is a root estimate and is
       not tested.
   * - Frame numbering through a restart rests on a drift bound
     - A restart by holdover expiry, loss of lock or step timeout keeps the
       frame count once a frame has been numbered. The numbers stay exact
       while the count drifts less than F/2 and are flagged
       (``FSY_STATUS.RENUMBERED``) from a bound that assumes a symbol clock
       within 122 ppm and at most 4 symbols per restart. A larger error
       gives a number one off without the flag. The flag is raised after
       ``F x 2^11`` coasted symbols (0.84 ms at 2.5 GBaud and F = 1,024),
       well before the drift at 50 ppm is reached, so long outages at short
       frames are flagged even when the numbers are right. The per-restart
       error of the gap measure was reasoned from the ``nsy_tr`` chapter and
       not measured on the chain. ``cmp-fsy`` raises the flag from the bound
       with 70 kept restarts. ``test-top-holdover-expiry``,
       ``test-top-outage-dp-qpsk`` and ``test-top-outage-frame-end`` each run
       one loss with step-timeout restarts at 2.88 samples per symbol (3, 6
       and, with timeouts of 407 ticks, 39 of them).
   * - A count behind the signal delays the first frame after a
       reacquisition
     - A preamble found while the count is behind the signal becomes lag
       instead of a detection, so that ``nsy_llr`` delivers the coasted
       frame whole, and the first frame is delivered one frame period later.
       A preamble is also taken only once the coast positions have caught up
       with the count, about 340 steps after a restart at D = 1. Both delays
       lie inside the acquisition budget, and no test measures them.
   * - State kept through a restart that keeps the frame count
     - ``nsy_ain`` and ``nsy_llr`` are not flushed by such a restart. The AGC
       reacquires from the gain and gear it holds, and the first LLRs after
       the reacquisition are scaled with the noise estimate from before the
       outage until a new block of 64 qualifying beats completes.
       ``test-top-holdover-expiry`` (SP-BPSK), ``test-top-outage-dp-qpsk``
       and ``test-top-outage-frame-end`` run this path, each on one seed.
   * - The gap multiply and the drift logic of ``nsy_fsy`` are not timed
     - The gap product (24 by 32 bits) is registered in the first step after
       a flush and used in the next, and the drift, the lag and the coasted
       count are formed in the flywheel step. ``nsy_fsy`` has not been
       synthesized with them.
   * - The 256-tick lock guard after a fade rests on an estimate
     - The latency from the DDC output to the VV status at 4 samples per
       symbol was estimated at about 120 ticks from the unit latency tables,
       not measured. The guard also delays the detection of a real loss of
       lock that follows a fade by 256 ticks.
   * - Tap snapshot under adaptation not compared with the model
     - ``test-top-taps`` compares snapshots with loaded values only while
       adaptation is off. The snapshot taken in tracking is loaded back and
       the unit outputs are compared with the models, but its words are not
       compared with the nsy_eq model, whose snapshot the top model does not
       expose.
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
   * - The unlock window misses its edges when a dwell outlasts the margin
     - A flag change reaches ``nsy_llr`` (d - 1) ticks plus 5 clocks after
       the edge tick, and the symbols of that edge reach it M ticks after
       their status was sampled (4 S ticks for VV). Symbols past the
       difference keep their LLRs after an onset and are erased after an
       end. At the reset dwells (64 and 16) the VV window misses 52 to 60
       ticks at the onset and 4 to 12 at the end, and the frequency window
       up to 31 ticks at S = 2 (table in the ``nsy_sup`` chapter, computed
       from the latencies). ``test-top-unlock-dwell`` measured the VV onset
       miss at S = 2.88 as 314 symbols (57 ticks), and the other entries
       were not measured. Holding the symbols in ``nsy_llr`` for the dwell
       would close the gap and is not built.
   * - The smoothed lock statuses lag the ages of their windows
     - The window ages count pipeline stages only. ``ted_power``, the
       dispersion and the variance are smoothed, and the frequency status
       closes once per ``nsy_cfe`` window, so the timing, CMA and frequency
       windows open and end later than the symbols that changed by their
       time constants. Only the VV window is measured against the channel
       (``test-top-unlock-align``).
   * - A loop that fails to relock after a fade is erased only after the
       guard
     - The lock flags stay frozen for 256 ticks after a fade ends, so the
       window of a loop that does not come back opens at the first tick
       after the guard less its age, about 900 symbols after the end for VV
       at 2.5 GBaud. The symbols in between keep their LLRs. Freezing by
       the tag that a status describes, instead of for a fixed guard, would
       close this and is not built.
   * - The VV flag keeps clearing for 3,000 symbols after a carrier burst
     - In ``test-top-unlock-align`` (reset carrier gains, dwells of 4
       ticks) a carrier offset of Rs/16 over 256 symbols is followed by 14
       more short VV windows over the next 3,000 symbols, with the VV
       magnitude near its threshold (555 against 512) at the end of the
       run. In ``test-top-unlock-dwell`` a burst of 640 symbols leaves a
       codeword about 1,000 symbols after its start with 149 of 256
       decisions wrong, and both tests leave the two frames after the burst
       out of their misframe check. The erasures follow the flag, but the
       carrier recovery after such a burst has not been traced.
   * - Parts of the unlock window are run by no test
     - ``test-sup`` checks exact VV edges, a reopen within the hold, the
       onset trailing the newest tick after a flush and a dwell run across
       a fade, ``cmp-sup`` compares ``llr.unlock`` with the nsy_sup model in
       every clock, and ``test-top-unlock-align`` checks the VV edges
       against the channel. A window held open past 2^15 tags and the
       timing, CMA and frequency edges against the channel are run by no
       test.
   * - The tentative mark of the first frame is not at the output
     - ``frm.tentative`` reaches ``nsy_llr`` but no ``tuser`` bit or register
       carries it, so a falsely detected first frame cannot be told apart.
   * - The leftover retune test was not run against a timing fault in
       nsy_csr
     - ``test-top-range-retune-len`` lengthens the frame from 1,024 to 2,048
       symbols at flushes in a leftover and checks the mode fields at the
       nsy_llr port in the first two flush clocks. No copy of nsy_csr with
       the mode fields one clock early or late was run against it. Only the
       ``test-llr`` copy with the configuration changed one clock early was
       run, and it fails the two first-frame cases. After a normal frame
       end the same fault leaves the leftover decision unchanged, so in the
       five tracking steps only the port check and the model comparison
       would see it. In the two first-frame steps the codewords before the
       flush carry only zero LLRs, so they cannot be matched to the
       transmitted bits, and the leftover is judged by codeword index,
       discard count and model comparison.
   * - The leftover test of nsy_llr just after a configuration change
     - nsy_llr tells a frame's leftover at a flush from the frame length,
       with a quotient by the pilot spacing that is valid from the 21st
       clock after the registered ``frame_len``, ``pilots_on`` or
       ``pilot_spacing`` last changed (the 22nd after the port). A flush within those clocks falls back to the count of the
       last normal frame end, and without one it closes a leftover with
       erasures. In the block the configuration changes only at the start of
       a flush of at least 256 clocks, so this is reached only by driving
       the unit alone. The nsy_llr model has no clocks and always takes the
       quotient as valid.
   * - ``POL`` fields other than ``LPF_SHIFT`` written during a run
     - ``ACC_LOG2`` and ``ACC_STRIDE`` can change while ``nsy_pol`` sums a
       window, and ``ALPHA_MIN`` while an estimate is in progress. The
       ``nsy_pol`` chapter treats them as static and no test writes them
       during a run.
   * - A first restart in frame 0xFFFF_FFFF loses the numbering
     - ``nsy_sup`` takes a numbered count from ``fsy_sup_sts.fnum`` differing
       from its reset value 0xFFFF_FFFF, which is also a legal frame number.
       A first restart of ``nsy_sup`` decided while that frame is reported
       (once in 2^32 frames, about 20 minutes at F = 1,024 and 3.6 GBaud)
       does not keep the count, and the outage is numbered from a new
       detection. A numbered bit in ``fsy_sts_t`` would remove the limit.
       It is not added because the ``nsy_sup`` model reads that struct.
   * - A hang without simulated time escapes the testbench watchdogs
     - The cycle watchdogs of the ``nsy_fsy`` and ``nsy_llr`` testbenches
       count clock edges, so a mutant that stops simulated time (a loop
       without a delay in a testbench task fed by the design) is still
       stopped only by the runner's wall-clock limit, which is no kill.
