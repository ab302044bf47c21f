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
   * - ``test-top-chain`` unit model comparisons
     - The decision checks pass (no error in either acquisition when run on
       the branch with the carrier gear fix of ``nsy_sup``), but the
       ``nsy_ain`` model does not yet have the AGC tracking gear, so every
       unit comparison from ``nsy_ain`` on differs once the gear is set, and
       the ``nsy_llr`` model does not yet have the erase control. Both follow
       from the chapters.
   * - ``cmp-ain``
     - The ``nsy_ain`` model does not yet have the AGC tracking gear of the
       chapter. The unit test ``test-ain`` checks the gear against its own
       reference and passes.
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
   * - Surviving mutants M02, M19, M25, M26 and M31 (``make mutants``)
     - M02 needs a repacker fill pattern that no test reaches yet. The other
       four are argued equivalent by hand but not yet proved with eqy. M04 and
       M17 are waived as equivalent in ``dv/mutants/waived.txt``.
   * - Fades, DP-QPSK, other decimations and 3.6 GBaud are not run at the top
     - The chain test covers SP-BPSK at 2.5 GBaud only. Acceptance 2 and 3 and
       the DP-QPSK part of acceptance 1 have no run yet.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Decision-directed LMS, SNR-scaled step and tap read and load in
       ``nsy_eq``
     - The structure leaves room for them and the ``nsy_eq`` chapter states
       them as later additions. CMA alone runs after acquisition.
   * - DP-BPSK separation step
     - A unitary polarization state can leave both CMA outputs mixed with
       constant modulus. The rule is stated in the ``nsy_eq`` chapter and the
       case is in its test plan, not yet run.
   * - Pilot-aided ambiguity and cycle-slip correction in ``nsy_cpe``
     - The final stage knows pilot positions from ``nsy_fsy`` but corrects
       only from the preamble hand-over.
   * - Slip deferral out of the preamble
     - ``nsy_tr`` has no frame position. The rule is stated in its chapter.
   * - Tunable shadows, capture SRAM and equalizer tap window in ``nsy_csr``
     - Their address ranges are reserved and return ``pslverr``.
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
   * - The rest of a frame after a position skip of more than 16 symbols, or
       after an early frame end
     - ``nsy_llr`` closes the open codeword with erasures and drops the
       frame's later codewords, so that frame is delivered short. A skip that
       large needs a preamble step near the largest ``verify_win`` together
       with a slip, and an early end needs the flywheel to return to search.
   * - Model comparison at the top takes nsy_sup and nsy_csr outputs from the
       design
     - There is no bit-accurate model of nsy_sup and nsy_csr yet.
   * - Equalizer tracking uses CMA
     - Until decision-directed LMS is built, ``dd_en`` runs CMA with its own
       step and decimation, as the ``nsy_eq`` chapter states.
   * - A DP stream-map change is not signalled to ``nsy_cpe``
     - Its per-stream quadrant and unwrap state stay with the old stream
       until the next hand-over from ``nsy_fsy``.
   * - Repeated RTL
     - ``nsy_cfe_cordic`` and ``nsy_cpe_cordic`` are the same vectoring CORDIC
       at two widths, and the quarter-wave sine table of ``nsy_ddc`` repeats the
       one in ``nsy_sincos``. Each pair should become one parameterized module
       or one table.
   * - ``nsy_cpe`` RAMs waste register-file area
     - Three 32-deep memories map onto 30 tiles of 128 x 64, three quarters
       unused, because the wrapper tiles by the macro's full depth.
