Verification
============

The block is verified at two levels. Each unit has its own testbench under
``dv/<unit>`` and a model comparison under ``dv/model/tests``. The whole chain
is verified in ``nsy_top`` under a self-checking Verilator testbench in
``dv/top``, from converter words to LLRs, starting from reset. Acceptance of
the performance requirements runs separately from CI under ``dv/accept``.

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - Top harness
     - ``dv/top``. nsy_top is built with ``--assert``, random initial state
       and every bound checker of ``dv/checkers``. The C++ testbench drives
       ``clk``, ``rst_n``, the converter words and ``m_axis_tready``, owns an
       APB4 master (``nsy_tb_apb.h``) and programs the block through the
       offsets and fields of ``sw/nsy_regs.h``. A probe module
       (``nsy_tb_top_probe.sv``) is bound into nsy_top in the test build only
       and makes the unit-to-unit beats and the configuration and control
       fields at every unit port readable by the testbench.
   * - Channel emulator
     - ``dv/env``. Transmitter with the frame format of ``doc/interface.rst``
       and a channel with RRC pulses (roll-off 0.25), AWGN at a given Es/N0 per
       polarization, Wiener phase noise per laser, carrier offset and Doppler,
       symbol clock offset, polarization rotation, fades and 8-bit
       quantization into converter words.
   * - Unit models
     - ``dv/model``. Bit-accurate C++ models of the nine datapath units,
       written from the unit chapters. ``nsy_model_top`` chains them as in
       nsy_top.
   * - Checkers
     - ``dv/checkers``. Concurrent assertions bound to each unit. A failing
       assertion in a top test is counted and fails the test.
   * - Floating-point chain
     - ``dv/accept/nsy_float_rx.py``. NumPy receiver used as the reference for
       implementation loss (see Acceptance).

Test targets
------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Target
     - Runs in
     - Checks
   * - ``test-top-reset``
     - CI
     - No output active during reset, APB read of ID together with the release
       of reset, reset value of every readable register, write and read back
       of every rw register with its field mask, ``pslverr`` on reserved and
       read-only addresses, AXI4-Stream stability under random backpressure
       with random converter words, and a reset asserted between clock edges
       in traffic followed by an APB access and converter words from the
       first cycle after release.
   * - ``test-top-chain``
     - CI
     - SP-BPSK acquisition from cold on the channel emulator, then a reset in
       traffic and a second acquisition. Details below.
   * - ``accept``
     - outside CI
     - Acceptance 1, SP-BPSK implementation loss at BER 1e-3, through the RTL
       and through the floating-point chain. ``ACCEPT_MODE=short`` runs fewer
       points and bits.

Chain test
~~~~~~~~~~

The chain test programs the mode registers and the following tunables over
APB, issues ``COMMAND.RETUNE`` and lets nsy_sup acquire.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Mode, decimation
     - SP-BPSK, D = 1
   * - Symbol rate, clock offset
     - 2.5 GBaud, +50 ppm
   * - Carrier offset
     - 312.5 MHz (Rs/8). The BPSK estimator range is Rs/4. ``NCO_FREQ`` is 0.
   * - Laser linewidth
     - 300 kHz for each of the transmitter and the local oscillator
   * - Polarization
     - Random fixed state from the seed
   * - Es/N0
     - 12 dB
   * - Frame, pilots, codeword
     - 1,024 symbols, pilots off, ``N_cw`` = 256
   * - Converter words
     - 90 % of cycles valid, 32 LSB rms
   * - Sink
     - ``m_axis_tready`` high in 75 % of cycles, at random
   * - ``TR_STEP``, ``TR_STEP_RECIP``, ``CFE_FRONT_SCALE``
     - From 2.88 samples per symbol
   * - ``AIN_AGC.DECAY``
     - 7, because the reset value cannot close the gap to ``agc_target`` within
       the reset AGC timeout from a converter level of 32 LSB rms
   * - ``SUP_THR_CARRIER``
     - VV 0x200 and FREQ 0xFFFF, because the reset thresholds cannot be met
       in SP-BPSK (a clean 32-symbol window gives ``vv_mag`` 1,024)

The test fails on any of the following.

* A beat changes or is withdrawn while stalled, a codeword does not start
  with tuser bit 0 on a new beat, is not ``N_cw / 32`` beats long ending on
  ``tlast``, changes frame number inside itself, or carries the erasure bit
  without a zero LLR.
* A frame number is not the previous one or the next one, or a frame does not
  deliver exactly its ``floor(960 / N_cw)`` = 3 codewords.
* Any hard decision of a nonzero LLR differs from the transmitted bit. Frames
  are aligned to the transmitter by the first codeword whose decisions match
  a transmitted frame, and codewords before it are checked once the
  alignment is known. The bound is zero errors.
* Frame lock is not reached: after each acquisition ``FSY_STATUS.LOCKED``,
  ``SUP_STATE.STATE`` = SUP_TRACK and ``IRQ_STATUS.LOCK`` must be set, and at
  least 6 (then 3) whole frames must have been delivered.
* A unit output beat differs from its model, or a delivered codeword differs
  from the model's committed codeword, or a checker assertion fails.

The environment variables ``NSY_CHAIN_CARRIER_HZ``, ``NSY_CHAIN_PPM``,
``NSY_CHAIN_ESN0_DB``, ``NSY_CHAIN_LINEWIDTH_HZ``, ``NSY_CHAIN_FREQ_THRESH`` and
``NSY_CHAIN_VV_THRESH`` override the channel and thresholds for diagnosis.
CI sets none of them.

Model comparison
~~~~~~~~~~~~~~~~

Every unit model steps in the cycles in which the block delivers a beat to
that unit's input. Its data input is the output of the upstream model, so a
divergence is reported at the first unit whose model output departs from the
block, with the beat number and field. The output beats of each unit are
compared in order, and delivered codewords are compared with the codewords
the nsy_llr model commits, where only codewords counted as dropped by
``LLR_DROP_COUNT`` may be skipped.

nsy_sup and nsy_csr have no bit-accurate model. The configuration, control and
fade inputs of each unit model are therefore taken from the values nsy_csr and
nsy_sup present at that unit's ports in the same cycle, and the feedback nets
between units (``fsy_eq_map``, ``fsy_cpe_amb``) from the block. The comparison
therefore does not check nsy_sup or nsy_csr themselves, nor the feedback
values (``cfe_eq_phase``, ``cpe_eq_phase``, ``llr_eq_snr``,
``fsy_cpe_timing``) as seen by the receiving unit. The output of
``test-top-chain`` states this limit.

Acceptance
----------

``make accept`` builds the top harness and a channel sample writer
(``dv/accept/nsy_accept_channel.cpp``) and runs ``dv/accept/nsy_accept.py``.
Both receivers see the channel of the chain test at a range of Es/N0.

* The RTL runs in the ``ber`` mode of the harness, which acquires as the
  chain test does and counts errors in steady tracking only. A codeword is
  counted when nsy_sup is in SUP_TRACK as it is delivered and its frame number
  is at least 16 above that of the first codeword delivered in SUP_TRACK, so
  the 16 frames (16,384 symbols) after the first verified preamble are left
  for the loops to settle in their tracking gears. The decisions of the
  counted codewords are compared with the transmitted bits, a zero LLR as half
  an error, until 100 errors or a bit limit (2,000,000 bits or 1,500,000
  clocks in the full mode). A bracketing point with fewer than 100 errors is
  reported as a miss.
* The floating-point chain combines the polarizations on the principal
  eigenvector (MRC), removes a coarse carrier offset from the line of the
  squared signal, applies an RRC matched filter, recovers timing with a
  Gardner detector and cubic Lagrange interpolation at two samples per
  symbol, equalizes with an 11-tap T/2 CMA, removes the residual frequency
  with a squared differential estimate over windows of 256 symbols and a
  first-order low-pass, corrects the phase by Viterbi-Viterbi over 64
  symbols, and resolves the ambiguity per frame on the preamble. The first
  20 frames are not counted.

The Es/N0 at BER 1e-3 is interpolated in log BER between the two points that
bracket it, and the loss is its distance from the BPSK theory
``0.5 erfc(sqrt(Es/N0))``, which gives 6.79 dB. The target is 1.0 dB. The
script prints a list of misses, including bracketing points with fewer than
100 errors.

Unit tests and mutants
----------------------

Every unit has a testbench of its own under ``dv/<unit>`` (target
``test-<unit>``), whose expected values come from a reference written from the
unit chapter inside the testbench. Every datapath unit also has a comparison
against its C++ model under ``dv/model/tests`` (target ``cmp-<unit>``).
``test-carrier`` runs nsy_cfe and nsy_cpe back to back, ``cmp-front`` chains
nsy_ain to nsy_eq on the channel emulator, and ``test-env`` checks the
emulator. ``make formal-tr`` proves the nsy_tr repacker with SymbiYosys
outside CI.

``make mutants`` applies each deliberate test bug of ``dv/mutants/mutants.tsv``
to a copy of the RTL and runs the tests listed for it (see
``dv/mutants/README.rst``). A test failure or an assertion kills a mutant. A
build error or a time-out does not. Survivors that still need a new test or
a proof are listed in ``dv/known_failing.txt`` and ``doc/known_issues.rst``.

Results
-------

Results at this revision, from ``bash .ci/run`` in a clean clone and from
``make accept``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - Unit tests and model comparisons
     - ``test-ain``, ``test-llr`` and ``cmp-llr`` pass. ``cmp-ain`` fails
       until the ``nsy_ain`` model has the AGC tracking gear, and is listed.
       The others were not re-run at this revision.
   * - ``test-top-reset``
     - Passes (177 checks).
   * - ``test-top-chain``
     - Fails, listed as a known issue. No decision error in 55,345 and
       55,296 decisions of the two acquisitions, the AXI4-Stream rules and
       frame numbering hold and frame lock is reached twice. The unit model
       comparisons differ from ``nsy_ain`` on, because the ``nsy_ain`` and
       ``nsy_llr`` models do not yet have the AGC tracking gear and the erase
       control.
   * - ``mutants``
     - 23 of 30 killed. M04 and M17 are waived as equivalent. M02, M19, M25,
       M26 and M31 survive and are listed.
   * - ``accept`` (full)
     - Both receivers meet the loss target. The RTL points at 7.0, 7.5 and
       8.0 dB counted 117, 117.5 and 118.5 errors in steady tracking.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Receiver
     - Es/N0 at BER 1e-3
     - Loss
     - Against the 1.0 dB target
   * - RTL
     - 7.58 dB
     - 0.79 dB
     - met
   * - Floating-point chain
     - 7.05 dB
     - 0.26 dB
     - met

DP-QPSK acceptance (target 1.5 dB), fades, Doppler, slips at 3.6 GBaud and
the other decimations have not been run at the top level. Coverage is not
measured.
