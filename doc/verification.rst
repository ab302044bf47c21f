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
       and every bound checker of ``dv/checkers``. A model draws its initial
       values in its constructor from its own ``VerilatedContext``, which
       ``Verilated::commandArgs`` does not reach, so the testbench passes the
       command arguments to each context it makes before the model is built
       (``dv/model/tests/common/nsy_tb_context.h``, shared with the C++ unit
       testbenches and model comparisons). The C++ testbench drives
       ``clk``, ``rst_n``, the converter words and ``m_axis_tready``, owns an
       APB4 master (``nsy_tb_apb.h``) and programs the block through the
       offsets and fields of ``sw/nsy_regs.h``. A probe module
       (``nsy_tb_top_probe.sv``) is bound into nsy_top in the test build only
       and makes the unit-to-unit beats and the configuration and control
       fields at every unit port readable by the testbench. A second probe
       (``nsy_tb_csr_probe.sv``) brings out every status field that the
       register map reads and every ``csr_all_cfg`` field that it drives,
       with the lists generated from the register table, so the register
       model of nsy_csr can run beside the block (``nsy_tb_csr_watch.h``).
   * - Channel emulator
     - ``dv/env``. Transmitter with the frame format of ``doc/interface.rst``
       and a channel with RRC pulses (roll-off 0.25), AWGN at a given Es/N0 per
       polarization, Wiener phase noise per laser, carrier offset and Doppler,
       symbol clock offset, steps of the path delay by whole symbols,
       polarization rotation, fades and 8-bit quantization into converter
       words.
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
       traffic and a second acquisition, with the reset ``EQ`` (DD-LMS
       tracking). Details below.
   * - ``test-top-chain-cma``
     - CI
     - The same with ``EQ.DD_LMS`` clear, the one top-level test of CMA
       equalizer tracking.
   * - ``test-top-fade``, ``test-top-fade-pilot``
     - CI
     - Fade ride-through, described below.
   * - ``test-top-fade-doppler``
     - CI
     - As ``test-top-fade-pilot`` on a carrier ramp of 200 MHz/s, the largest
       Doppler rate of the ``nsy_cfe`` chapter (3.2·10^-11 cycles per symbol
       squared at 2.5 GBaud).
   * - ``test-top-fade-doppler-steep``
     - CI
     - As ``test-top-fade-pilot`` on a carrier ramp of 2.5·10^-7 cycles per
       symbol squared (1.56·10^12 Hz/s), the largest rate of the ``nsy_cfe``
       chapter in cycles per symbol squared, which is that of 28.125 MBaud.
   * - ``test-top-fade-shift``, ``test-top-fade-shift-qpsk``
     - CI
     - As ``test-top-fade-pilot``, in SP-BPSK and in SP-QPSK (Es/N0 14 dB,
       carrier Rs/16), with the channel's path delay one symbol longer from
       the middle of the 10 dB fade and one symbol shorter again from the
       middle of the complete loss. Each fade ends where frame position 96
       arrives, so no preamble falls inside the pilot alignment check. After
       each fade exactly one ``realign`` report and exactly one position
       step at the ``nsy_fsy`` output must be seen, of -1 after the first
       fade and +1 after the second, no later than L plus 8 pilot
       intervals plus 40 symbols after the fade end. Zero LLRs are allowed up to the
       settle point, 192 symbols plus one pilot interval after that bound,
       which covers the 9 beats that nsy_fsy erases and the resolution by
       the next report. The BER windows of the fade tests apply as in
       ``test-top-fade-pilot``, and the BER from the settle point to the
       next fade must also be below 1e-2. Codewords with a symbol from the
       early margin before a fade to its settle point are left out of the
       misframe check. The first pilot report after each fade and the
       sector that ``nsy_cpe`` takes from it are printed.
   * - ``test-top-fade-long``
     - outside CI
     - As ``test-top-fade`` with fades of 200 µs.
   * - ``test-top-fade-slow``
     - outside CI
     - SP-BPSK at 28.125 MBaud (D = 64) from cold, one 10 dB fade of 500
       symbols 6,000 symbols into tracking, detected and erased, with the
       erasure and numbering checks of ``test-top-fade`` and 4,000 symbols
       after the point where decisions are due again. The laser linewidth is
       scaled to the ratio it has at 2.5 GBaud (3,375 Hz per laser), as for
       acceptance 3, because at 2 x 300 kHz no frame is matched at this rate.
       ``SUP_SWEEP_STEP`` and ``SUP_SWEEP_SPAN`` are scaled
       from their reset values by the symbol rate over 2.5 GBaud. Apart from
       frame alignment, every ``nsy_fsy`` output beat received from L after
       the fade start to its end must carry the fade bit, and no beat received
       more than L before the start or after the end may carry it, with L as
       below and the receive time of a beat taken from its converter-beat
       tag.
   * - ``test-top-fade-end-loss``
     - CI
     - SP-BPSK at 2.5 GBaud with the reset tunables, Es/N0 18 dB, carrier
       +2 MHz, pilots at 64, six complete losses of 4 µs in SUP_TRACK, 8.8 µs
       apart. For each loss ``AIN_AGC_STATUS.GAIN`` is read back to back over
       the 1,000 converter beats before the onset and the 1,000 beats from the
       end decision, and its peak-to-peak range must be below 8 % of its mean
       both times, the tracking-gear bound of the nsy_ain chapter.
       ``SUP_STATE`` must read SUP_TRACK without a fade in effect 8,192
       symbols plus one pilot interval after the end, ``SUP_FADE_COUNT`` must
       rise by exactly one per loss, and the fade checks below apply with
       decisions due one pilot interval plus 16 symbols after L. Seed 1 places
       the fifth loss so that an AGC left in its acquisition gear would open
       a second fade on a ripple trough after it.
   * - ``test-top-fade-end-accept``, ``test-top-fade-end-hidden``
     - CI
     - The conditions of acceptance 2 with the reset tunables: SP-BPSK at
       2.5 GBaud, Es/N0 9.79 dB (3 dB above the theory BER 10^-3 point),
       2 x 300 kHz, +50 ppm, carrier -Rs/8, frames of 4,096 symbols, pilots
       at 64, and 10 dB fades of 20, 20, 20 and 200 µs in SUP_TRACK. The
       gain, state and fade count checks of ``test-top-fade-end-loss``
       apply, and the BER from 8,192 symbols plus one pilot interval after
       each fade to the next must be below 10^-2, with a zero LLR counted as
       half an error. Seed 8 places the third fade so that an AGC left in its
       acquisition gear would reopen it within the held window.
       ``test-top-fade-end-hidden`` runs the first two fades with seed 5,
       where noise breaks the first runs of low power samples of the second
       fade.
   * - ``test-top-fade-end-acquire``
     - CI
     - SP-BPSK at 2.5 GBaud with the reset tunables on a clean link, Es/N0
       14 dB, +20 ppm, carrier +20 MHz, frames of 1,024 symbols, pilots off.
       Ten acquisitions in a row, each from a reset in traffic and the
       programming with its ``COMMAND.RETUNE``. Each must deliver a good
       frame (whole, every decision right and at most 1 % of its LLRs zero)
       within two frame periods plus 65,536 symbols of the end of the
       retune flush (acceptance 3). The fades opened in each acquisition and
       the state in which the first took effect are printed. With seed 1 the
       fifth and tenth acquisitions reach ``SUP_FRAME`` while the AGC is still
       in its acquisition gear, where a ripple trough opens a fade.
   * - ``test-top-fade-end-restart``
     - CI
     - DP-QPSK at 3.6 GBaud with the fade test's settings, Es/N0 25 dB,
       carrier Rs/16, frames of 65,536 symbols, ``m_axis_tready`` high. Two
       whole frames into SUP_TRACK ``SUP_HOLDOVER`` is written with 2,000
       ticks and a complete loss of 15 µs starts 4 µs later. The write takes
       effect at the next frame start, inside the loss, so the holdover timer
       expires there and the sequencer restarts with the frame count kept
       while the signal is absent, which the test checks. The first good
       frame after the signal returns must come within two frame periods
       plus 65,536 symbols (acceptance 3), and the chain test's checks apply
       outside the span from the loss to that frame.
   * - ``test-top-settle-dp-qpsk``
     - CI
     - DP-QPSK at 2.5 GBaud from cold with the reset tunables, Es/N0 25 dB,
       carrier +7 MHz, frames of 1,039 symbols, a fixed random polarization
       (seed 45) on which the CMA dispersion stays near 0x550 for several
       thousand clocks before it falls. Every decision delivered in
       SUP_TRACK, over 40 frames from its entry, must meet the BER bound of
       ``test-top-dp-qpsk`` (the 1.5 dB loss target). In ``SUP_STATE`` reads
       every 64 clocks in SUP_TRACK all six lock flags must be set,
       ``CPE_SLIP_COUNT`` must not change, and ``NCO_FREQ`` plus
       ``SUP_SWEEP_OFFSET`` plus ``SUP_FREQ_REPORT`` must lie within Rs/100
       of the carrier in every read with ``FREQ_HELD`` and ``HAND_BUSY``
       clear. The misframe and model checks of the chain test apply from
       the entry to SUP_TRACK.
   * - ``test-top-reset-status``
     - CI
     - Every status register read in the start-up flush after the power-on
       reset, and again after a reset in traffic from SP-BPSK tracking, must
       equal its reset value in the register table, and ``SUP_STATE`` read
       after them must still show ``SUP_IDLE``. ``AIN_POWER``,
       ``DDC_POWER``, ``POL_LAG_RE`` and ``POL_LAG_IM`` must be nonzero
       before the reset in traffic. The bench builds the model on a context
       of its own, which does not take ``+verilator+rand+reset+2``, so every
       flop starts at zero and only the read after the reset in traffic can
       find a source without reset.
   * - ``test-top-jump-bpsk-pi``, ``test-top-jump-qpsk-half-pi``,
       ``test-top-jump-qpsk-pi``
     - CI
     - A carrier phase jump of π (SP-BPSK) or of π/2 and π (SP-QPSK) at
       frame position 100 in tracking, pilots at 64, with the reset carrier
       gains. The jump is placed in the third frame after the carrier loop is
       seen in its tracking gear (``cfe.track`` high) in ``SUP_TRACK``. Decisions before the jump have a BER below 1e-3,
       and from four pilot intervals plus 104 symbols after the jump (the
       beat that holds the fourth pilot and the 12 beats to the beat its
       decision applies to in ``nsy_cpe``), for four frames, a BER below
       1e-2. ``CPE_SLIP_COUNT`` counts the
       corrected slip and ``IRQ_STATUS.SLIP`` is set. Codewords with a symbol
       between the jump and that point are left out of the misframe check,
       because the symbols of a slip keep their rotation until the
       correction. The QPSK runs use a carrier offset of Rs/16.
   * - ``test-top-unlock-align``
     - CI
     - SP-BPSK at 2.5 GBaud, Es/N0 12 dB, pilots at 64, the reset carrier
       gains, ``SUP_LOCK`` dwells of 4 ticks written in ``SUP_TRACK``. In the
       third frame after the carrier loop is seen in its tracking gear, the
       channel adds a carrier offset of Rs/16 for 256 symbols from payload
       position 300, which turns the squared symbols of every VV window
       inside it by four turns and adds 16 whole turns in all. The bench
       records every tick with its tag and every change of the VV flag in
       ``sup_csr_sts.locks``. A change shown in clock k was decided by the
       tick of clock k - 4, and its edge is the tag of the tick ``dwell`` - 1
       ticks before that, less the VV age of the nsy_sup chapter (93 ticks
       at S = 2.88). Each span of a clear flag becomes a window in channel
       time from the receive times of its two edge tags. Every LLR more than
       the edge bound of the nsy_sup chapter (8 + 48/S symbols, 24.7 at
       S = 2.88) inside a window must be zero, no run of four or more zero
       LLRs may lie outside the windows widened by the bound, the first
       window must open and end within the bound of the burst start and end,
       the BER before the burst must be below 1e-3, and there must be no
       LOSS, the sequencer still in ``SUP_TRACK``. Codewords from the burst
       to two frames after it are left out of the misframe check while the
       carrier loop recovers. The test also reports the lag of the
       ``nsy_cpe`` output beat behind the newest tick, the pipeline age of
       the VV status.
   * - ``test-top-unlock-dwell``
     - CI
     - As ``test-top-unlock-align`` with the reset dwells (16 and 64 ticks)
       and a burst of 640 symbols, 40 turns, long enough to clear the VV
       flag. The window edges must still lie within the bound of the burst
       start and end, and the erasures must follow the window moved by the
       misses of the nsy_sup chapter, (d - 1) ticks to (d - 1) ticks plus 5
       clocks after each edge less the margin of 4 S ticks (286 to 314
       symbols at the onset, 19 to 47 at the end at S = 2.88).
   * - ``test-top-sweep-dropout``
     - CI
     - SP-BPSK from cold with the carrier at Rs/5, so that the sweep takes
       several steps, and a complete loss of signal of 2 µs from 0.15 µs
       after ``SUP_SWEEP`` is entered. A fade must be in effect in
       ``SUP_SWEEP``, the sequencer must not leave ``SUP_SWEEP`` and the
       front NCO must take no new frequency while it is, the front NCO must
       leave the carrier within Rs/4 after acquisition, and eight frames in
       tracking must have a BER below 10^-2, with the stream, numbering,
       misframe and model checks of the chain test.
   * - ``test-top-slip-in-fade``
     - CI
     - SP-BPSK, pilots off, a phase jump of π in the middle of a 4 µs loss of
       signal. The first preamble after the fade correlates inverted, and the
       fade checks below apply with decisions due from that frame's payload.
   * - ``test-top-slip-in-fade-clean``
     - CI
     - As ``test-top-slip-in-fade`` with lasers without phase noise and a
       0.4 µs loss, so that the rotation after the loss is the jump alone.
       The hand-over of the first preamble after the fade must also carry
       quadrant 2 for stream X.
   * - ``test-top-holdover-expiry``
     - CI
     - SP-BPSK with the fade test's channel, pilots at 64, F = 1,024 and
       ``SUP_HOLDOVER`` 2,000 ticks (about 4.4 µs), a complete loss of
       30 µs after two whole frames in SUP_TRACK, then signal again. The
       sequencer must return to SUP_TRACK, ``SUP_LOSS_COUNT`` must rise and
       ``IRQ_STATUS.EXPIRE`` be set, and ``FSY_STATUS.RENUMBERED`` must be
       clear. From the last frame delivered before the loss to the end of
       the run every frame number must appear once and in order with its
       whole set of codewords, and more frames must be delivered than the
       loss spans. Every codeword whose transmitted symbols lie inside the
       loss must be wholly erased, and the decisions from the return to
       SUP_TRACK for six frames, placed by the frame offset found before the
       loss, must have a BER below 10^-2. The chain test's stream,
       numbering and misframe checks apply, and the unit models are compared
       as in the chain test, driven by the nsy_sup model through the kept
       restart. On seed 3 it passes 24 checks:
       SUP_TRACK again 7.9 µs after the signal returns, 3 step timeouts in
       the outage, frames 12 to 121
       delivered once and in order with 3 codewords each, 219 of 219
       codewords of the loss wholly erased, and no error in the 4,073 LLRs
       of the six frames after the reacquisition. The same binary with seed
       5 (``build/top/Vnsy_top holdover-expiry 5``) and with seed 3 at
       -50 ppm (``NSY_CHAIN_PPM=-50``) also passes its 24 checks, with
       SUP_TRACK again 13.4 µs and 7.9 µs after the signal returns.
   * - ``test-top-outage-dp-qpsk``
     - CI
     - As ``test-top-holdover-expiry`` in DP-QPSK at Es/N0 25 dB, carrier
       Rs/16, ``LLR_NCW`` 512, ``m_axis_tready`` high in every clock and a
       complete loss of 15 µs. With the sink always
       ready no codeword may be dropped, so ``LLR_DROP_COUNT`` must read 0 and
       ``IRQ_STATUS.CW_DROP`` must be clear at the end, besides the checks of
       ``test-top-holdover-expiry``.
   * - ``test-top-outage-frame-end``
     - CI
     - As ``test-top-holdover-expiry`` with pilots off, F = 7,168 and
       ``LLR_NCW`` 192, which cut a frame into 37 codewords with no leftover,
       ``m_axis_tready`` high in every clock, ``SUP_TMO_AGC`` to
       ``SUP_TMO_CARRIER`` written to 407 ticks in SUP_TRACK and a complete
       loss of 67 µs. The loss then holds many step-timeout restarts, and
       the catch-up skips of their coasts cross frame ends. Every frame of
       the outage must leave with its 37 codewords, ``LLR_DISCARD_COUNT``
       must not change over the outage and ``LLR_DROP_COUNT`` must read 0.
   * - ``test-top-outage-dp-qpsk-reset-ncw``,
       ``test-top-outage-dp-qpsk-reset-ncw-fast``
     - CI
     - As ``test-top-outage-dp-qpsk`` at the reset ``LLR_NCW`` of 16,384
       with F = 65,536 and pilots at 64, at 2.5 GBaud and at 3.6 GBaud. The
       loss starts one frame period and 4 µs after the write of
       ``SUP_HOLDOVER``, so that the new ``holdover_max`` is in force.
       ``LLR_DROP_COUNT`` must read 0 and every frame of the outage must
       leave with its 15 codewords.
   * - ``test-top-outage-dp-qpsk-short``
     - CI
     - As ``test-top-outage-dp-qpsk`` at the reset ``LLR_NCW`` of 16,384
       with a carrier of +5 MHz and short frames, one codeword and a
       leftover to a frame. Four seeds run in turn (2 to 5), each with a
       frame length drawn from its seed between 4,599 and 4,969 symbols
       (4,659, 4,653, 4,816 and 4,730), and the checks of
       ``test-top-outage-dp-qpsk`` apply to each.
   * - ``test-top-outage-slow-sink``,
       ``test-top-outage-stalled-sink``
     - CI
     - As ``test-top-outage-dp-qpsk-reset-ncw``, at 3.6 GBaud and then at
       2.5 GBaud in one run, behind a sink that lets the output FIFO fill.
       In ``-slow-sink`` ``m_axis_tready`` is high in 90 % of clocks at
       random from the write of ``SUP_HOLDOVER`` on, which at 3.6 GBaud
       takes fewer words than the block delivers. In ``-stalled-sink`` it
       is held low for 100 µs from the first restart in the loss and is
       then high in every clock. Codewords may be dropped, and the checks
       below replace those of the frames of the outage.

       * SUP_TRACK with frame lock within 2F + 65,536 symbols (196,608) of
         the signal's return, the limit of acceptance 3. This holds in the
         stall as well, because the datapath never waits for the sink.
       * From the frame after the last one delivered before the loss to the
         frame before the last one delivered, the delivered codewords and
         the drops of each frame add up to its 15 codewords. A drop is
         charged to the frame of the beat entering ``nsy_llr`` in the clock
         in which ``drop_count`` changes, which lies in the same frame
         because a codeword's last index is thousands of symbols from
         either end of its frame.
       * Frame numbers never go back, and the codewords that carry
         decisions come in index order within their frame.
       * ``LLR_DROP_COUNT`` covers these drops, ``IRQ_STATUS.CW_DROP`` is
         set exactly when it rose, and the stall drops at least one
         codeword.
       * The first good frame is delivered within 2F + 65,536 symbols and
         the sink time of the return, or of the end of the stall. A good
         frame has no decision error and at most 1 % zero LLRs, and it is
         delivered whole, or behind the slow sink with every missing
         codeword counted as dropped. The sink time is
         (512 + N_cw/32 + 64) / r clocks at a ready fraction r (the
         array's 512 words ahead of the frame's last codeword, that
         codeword's 512 beats, and 64 clocks, more than five standard
         deviations of the random draw). It adds 9,671 and 6,716 symbols
         behind the slow sink and 8,704 and 6,044 after the stall, at 3.6
         and 2.5 GBaud.
       * At most 3 clocks in a row with ``m_axis_tready`` high, a committed
         codeword not yet taken and no transfer, since a codeword committed
         into an idle FIFO is on the output after 3 edges. Committed
         codewords are counted by ``cw_count``.
       * After the stall only the codeword open at its end can still be
         dropped, so no drop is counted later than 2 N_cw / B symbols
         (8,192) after the release.

       Both pass with seeds 1 to 5 on the coast with a catch-up of the
       whole restart lag after the flush (388b0b3) and with seeds 1 to 3 on
       the real-time coast. A coast that holds its catch-up back until the
       FIFO has room cannot reacquire while the stall lasts, which the first
       check catches. Such a coast was not run against these tests.
   * - ``test-top-return-dp-pair``
     - CI
     - As ``test-top-holdover-expiry`` with the reset tunables in DP-BPSK at
       3.6 GBaud, -50 ppm, carrier +32.6 MHz, Es/N0 12 dB, pilots off, F =
       1,151, ``LLR_NCW`` 256 and the fixed unitary state cos(a) x + j sin(a)
       y, sin(a) x - j cos(a) y with a = 0.803 rad. ``SUP_HOLDOVER`` is written
       to 20,000 ticks and the loss lasts 50 µs, so the holdover expires inside
       it and the sequence restarts on noise with the reset step timeouts. The
       checks of ``test-top-holdover-expiry`` apply except the BER after the
       reacquisition, which counts zero LLRs as half errors, because a stream
       may stay erased in SUP_TRACK until it is resolved. Instead, every
       codeword taken in SUP_TRACK after the reacquisition is scored stream by
       stream against the transmitted bits of that stream (X on X, Y on Y),
       placed by the frame offset found before the loss. Zero LLRs are not
       errors. A codeword may carry at most k wrong non-zero LLRs, where k is
       the smallest count whose binomial tail over ``N_cw`` LLRs stays below
       10^-6 at the bit error probability of the Es/N0 less the loss target
       (2.6·10^-7 here, so k = 1). The first good frame must be taken within
       two frame periods plus 65,536 symbols of the signal's return. A good
       frame has all its codewords taken after the return under the frame
       number that names it, at most 1 % of its LLRs zero and fewer than 1 % of
       its non-zero LLRs wrong. The bench also prints the carrier estimate when
       SUP_FRAME is reached, the peak tap of each equalizer branch at the end,
       and for the first failing codeword the transmitted stream, delay and
       rotation that fit each output stream best. Seeds 41, 44 and 60 run in
       turn. It is a listed known failure for seed 44 (rows four symbols
       apart) and for the codewords that seed 41 misframes before the loss.
   * - ``test-top-return-false-lock``
     - CI
     - As ``test-top-return-dp-pair`` in DP-QPSK at 2.5 GBaud, -50 ppm,
       carrier +10.65 MHz, Es/N0 16 dB, F = 1,654 and a = 1.287 rad, with
       the loss target of 1.5 dB (5.5·10^-8, k = 1). Seeds 1 and 3 run in
       turn. On the block before the sweep check their carrier loops locked
       a quarter of the symbol rate off and the first good frames came after
       the frame step timeout.
   * - ``test-top-dp-qpsk``, ``test-top-dp-bpsk``
     - CI
     - Dual polarization from cold at 2.5 GBaud, +50 ppm, Rs/8, random
       polarization rotating at 2π·20 krad/s, Es/N0 12 dB. Six frames in
       tracking must have a BER below three times that of the Es/N0 less the
       loss target (1.5 dB for QPSK, 1.0 dB for BPSK), and no run of four
       or more zero LLRs.
   * - ``test-top-dp-bpsk-mixed``, ``test-top-dp-swap``, ``test-top-dp-offset``
     - CI
     - As above with a fixed polarization state: DP-BPSK received as
       (x + jy)/√2 and (x - jy)/√2, DP-QPSK with X and Y swapped, and DP-QPSK
       with Y sent one symbol after X.
   * - ``test-top-dp-bpsk-pair-y``
     - CI
     - As ``test-top-dp-bpsk-mixed`` with the state turned to
       cos(a) x + j sin(a) y and sin(a) x - j cos(a) y at a = 0.824 rad,
       Es/N0 25 dB, no clock offset, carrier 5 MHz, F = 1,937 and
       ``LLR_NCW`` 512, seed 3. Both rows of ``nsy_eq`` converge on
       polarization Y in acquisition, the detector of ``nsy_eq`` reloads the
       Y row before ``nsy_fsy`` detects the frame and once more after it, in
       ``SUP_CMA`` with pilots off, so only the hand-over at the next hit
       resolves ``nsy_cpe``. The first good frame (acceptance 3: delivered
       whole, no wrong decision, at most 1 % of its LLRs zero, timed by the
       channel when the sink takes its last codeword) must come within two
       frame periods plus 65,536 symbols of the release of reset, besides
       the checks of ``test-top-dp-bpsk``. The run prints the rises of
       ``FSY_STATUS.DEGENERATE`` and the runs of Y row reloads.
   * - ``test-top-dp-bpsk-pair-y-fsy``
     - CI
     - As ``test-top-dp-bpsk-pair-y`` on seed 6, where ``nsy_fsy`` reports a
       degenerate pair. ``FSY_STATUS.DEGENERATE`` must rise at least once.
   * - ``test-top-dp-swap-lead``
     - CI
     - As ``test-top-dp-swap`` with ``FSY.MAP_LEAD`` written to 40 before
       acquisition, where the correction of ``nsy_fsy`` ends on the exchange
       mark. It also requires at least one exchange mark at the ``nsy_cpe``
       input, so that the run contains an exchange.
   * - ``test-top-dp-degenerate``
     - CI
     - DP-QPSK with pilots at 64. After the DD start in SUP_TRACK the Y row
       of the equalizer is loaded as a copy of the X row through the tap
       window, so both rows carry one polarization. ``IRQ_STATUS.RELOAD``
       must be set within 4,096 cycles and ``STAT_RELOADS`` must count one
       reload. From the load to two frames after the reload at least 64 LLRs
       must be zero (the erased streams, whose symbols were received before
       the reload reached the interrupt status). The two frames after the
       reload and the eight frames after them must each have a BER below the
       bound of ``test-top-dp-qpsk``, the first counted over the LLRs that
       were not erased, and the run stays in SUP_TRACK with every unit model
       comparison passing.
   * - ``test-top-dp-degenerate-pilots-off``
     - CI
     - The same with pilots off, so the streams are resolved again by the
       hand-over of ``nsy_fsy`` at the next preamble hit.
   * - ``test-top-dp-degenerate-pair-y``
     - CI
     - As ``test-top-dp-degenerate`` with the X row loaded as a copy of the
       Y row, so both rows carry polarization Y and neither stream carries
       pattern A. The same reload, statistics, erasure and BER checks apply.
   * - ``test-top-dd-sp-bpsk``, ``-dd-sp-qpsk``, ``-dd-dp-bpsk``,
       ``-dd-dp-qpsk``
     - CI
     - Each format from cold with the reset ``EQ`` until ``nsy_sup`` starts
       DD-LMS in SUP_TRACK (within 60,000 cycles of the second whole frame),
       then eight frames from one frame after the DD start, which must have
       a BER below the bound of ``test-top-dp-qpsk`` and end in SUP_TRACK
       with DD-LMS running and every unit model comparison passing. QPSK
       runs with the carrier at Rs/16.
   * - ``test-top-doppler``
     - CI
     - SP-BPSK with a carrier ramp of 2·10^-6 cycles per symbol squared
       (1.25·10^13 Hz/s), the steepest of the ``nsy_cfe`` test plan, through
       zero 15 µs after the start. While in SUP_TRACK, ``SUP_FREQ_REPORT``
       plus ``DDC_FREQ`` must stay within Rs/100 of the carrier 0.5 µs
       earlier, and the BER across the ramp must be below 1e-2. The
       specification gives no largest Doppler rate.
   * - ``test-top-nco-handover``
     - CI
     - SP-BPSK at 2.5 GBaud with a carrier ramp of 10^-6 cycles per symbol
       squared through zero 15 µs after the start, to 135 µs, and a 10 dB
       fade of 1 µs at 60 µs. Under lock the front NCO must move by more
       than Rs/4, every step by at most Rs/256 and with exactly one marker
       at the DDC output and one at ``nsy_cfe``, where ``front_step`` must
       equal the step, and no step may be loaded while a fade is in effect
       or within the stimulus fade. ``SUP_FREQ_REPORT`` plus ``DDC_FREQ``
       must stay within Rs/100 plus Rs/256 (one step in flight) of the
       carrier 0.5 µs earlier in every read without ``FREQ_HELD``, which
       must be set in some reads and only in the fade and the 2 µs after it.
       After the first step the ``nsy_cfe`` frequency must stay within the
       reset threshold (Rs/32) plus Rs/64, and the BER outside the fade must
       meet the 1.0 dB loss target of BPSK.
   * - ``test-top-sweep-alias``
     - CI
     - SP-QPSK from cold with the carrier at Rs/5 (500 MHz), outside the
       ±Rs/8 range of the fourth-power estimator. After acquisition
       ``DDC_FREQ`` must leave less than Rs/8 to the carrier. While in
       SUP_TRACK, ``SUP_FREQ_REPORT`` plus ``DDC_FREQ`` must stay within
       Rs/100 of the carrier in at least 10 reads, which fails on an Rs/4
       alias. Six frames in tracking must meet the BER bound of the 1.5 dB
       loss target.
   * - ``test-top-noisy-pilot``
     - CI
     - SP-BPSK, pilots at 64, the fifth pilot of a frame sent with the wrong
       sign in tracking. The two pilot intervals after it must have a BER
       below 1e-2 and six frames around it below 1e-3. Without pilot-aided
       correction in ``nsy_cpe`` this cannot fail on the present RTL.
   * - ``test-top-alpha-x``, ``test-top-alpha-y``
     - CI
     - As above in SP-BPSK with the signal 0.05 rad from X or from Y.
   * - ``test-top-pilots-off``, ``test-top-pilots-16``,
       ``test-top-pilots-4096``
     - CI
     - As above in SP-BPSK with pilots off, at 16 (frame 1,024) and at 4,096
       (frame 8,192).
   * - ``test-top-registers``
     - CI
     - 4,000 random APB transfers from a fixed seed, without converter
       words, with random ``pstrb`` and ``pprot``, two ninths of them to
       unmapped addresses, a ninth to ``CAPTURE_RAM`` and a ninth to
       ``EQ_TAPS``, against a register model built from ``nsy_reg_table`` in
       ``sw/nsy_regs.h``. ``pslverr``, every predictable read value and the
       wait states (one for a tap window read, none otherwise) are checked. The model follows ``COMMAND.ARM`` and
       ``TRIGGER`` for the state of the capture, which fails window reads
       while armed or triggered and is read back in ``CAPTURE_STATUS.STATE``.
       A command acts in the setup clock of the next transfer, which still
       sees the state from before it. The tap snapshot reads zero until the
       first ``TAP_SNAP`` and the start taps after it, because no beat
       reaches nsy_eq. Other status registers and the capture window contents
       are checked for ``pslverr`` only. The register model of nsy_csr
       (``dv/model/nsy_model_csr.h``) runs beside the block in every clock,
       with the status sources, capture tap beats and the nsy_eq side of the
       tap window taken from the block's nets into nsy_csr. ``pready``,
       ``pslverr``, ``prdata`` (other than capture words never written),
       ``irq``, every ``csr_all_cfg`` field and ``csr_eq_tap`` must equal the
       model in every clock.
   * - ``test-top-tunables``
     - CI
     - Tunable shadows under frame lock. See Tunable shadows.
   * - ``test-top-stall``
     - CI
     - ``IRQ_STATUS`` W1C with and without byte strobes and the ``irq`` pin,
       then ``m_axis_tready`` low for 20,000 cycles in tracking.
       ``LLR_DROP_COUNT`` must rise with ``IRQ_STATUS.CW_DROP``, delivered
       codewords must stay whole and match the model's committed codewords
       (skipping only counted drops), and eight frames after the release
       must have a BER below 1e-3.
   * - ``test-top-taps``
     - CI
     - SP-BPSK at 2.5 GBaud with the sequencer held in ``SUP_SWEEP`` (sweep
       tolerance zero, timeout off), where nsy_eq takes beats with both
       adaptations off. A snapshot must read the start taps, then 28
       random taps near the identity are written and loaded, and a second
       snapshot must read them exactly. A write without ``pstrb[2]`` must
       fail. ``LOAD_PENDING`` must read one in the transfer right after
       ``TAP_LOAD`` and clear after a beat. The sweep is then released, and
       in tracking the adapted taps are read, must equal the snapshot that
       the nsy_eq model took on the same request, and are loaded again under DD
       adaptation, after which eight frames must have a BER below 1e-3. The
       tap requests are fed to the nsy_eq model, so every unit output is
       compared with the models across both loads. A snapshot taken while
       adaptation runs is not compared with the model, because the top model
   * - ``test-top-capture``
     - CI
     - A capture at tap 0 (nsy_ain output, stream X) with a pre-trigger of 40
       rows and a software trigger, with random converter words at about
       three beats in four clocks and the AGC off. A window read while armed
       and while triggered must fail and return zero. After done,
       ``IRQ_STATUS.CAPTURE`` and ``irq`` must be set and must clear on a
       write of one. ``START`` and all 8,192 samples read from the window
       must match the rows that the nsy_csr capture rules select from the
       nsy_ain model output for the words the testbench drove, placed by the
       clocks of the arm and trigger commands.
   * - ``test-top-capture-symbols``
     - CI
     - A capture at tap 4 (nsy_cpe output symbols, stream X) in SP-BPSK at
       2.5 GBaud, armed in ``SUP_TRACK`` after two whole frames, with a
       pre-trigger of 64 rows and a software trigger 1,500 clocks after the
       arm. ``START``, ``CAPTURE_STATUS.HALF`` and all 8,192 symbols read
       from the window must match
       the nsy_cpe model output beats that the testbench pairs into rows from
       the arm clock on, in the clocks the block presents them. The chain
       stays in ``SUP_TRACK`` and every unit output is compared with its
       model as in the other chain tests.
       does not expose the nsy_eq snapshot.
   * - ``accept``
     - outside CI
     - Acceptance 1 (implementation loss at BER 1e-3, SP-BPSK through the RTL
       and the floating-point chain, DP-QPSK through the RTL) and acceptance 2
       (fade recovery). ``ACCEPT_MODE=short`` runs fewer points and bits,
       ``ACCEPT_ONLY`` (``sp-bpsk``, ``dp-qpsk`` or ``fade``) runs one part,
       and ``ACCEPT_EQ`` selects the RTL equalizer tracking, ``dd`` (the
       reset ``EQ``, default) or ``cma`` (``EQ.DD_LMS`` clear).
   * - ``test-csr-netlist``
     - outside CI
     - The csr testbench on the synthesized netlist of nsy_csr
       (``CSR_NETLIST``, by default the output of
       ``make synth DESIGN=nsy_csr``), in two simulators. Icarus runs it on
       the platform's ASAP7 cell models with the ``fakeram7_2048x39`` model
       of ``dv/csr``, every flop and RAM word starting from X and nothing
       forced. Every register access and outcome, the interrupts, the
       counters, the capture cases and the tap window are checked through
       the ports with the same expected values as in ``test-csr``. Every
       output must be known in every clock from the first reset release on,
       and every transfer must return a known ``prdata`` and ``pslverr``.
       Capture data is read only from words that a capture has written.
       Verilator runs the same testbench with the bound APB checker, on the
       cell functions that yosys takes from the liberty files, with every
       flop and RAM word started from random values on seeds 1 to 3. The
       two stimulus counts that look at signals of the RTL capture block,
       and its bound checker, are left out of both runs. On a copy of the
       netlist with the reset value of one flop of ``TR_STEP_RECIP``
       inverted, both runs fail the reset value check of that register.
   * - ``accept-budget``
     - outside CI
     - The loss budget of acceptance 1 (see Loss budget). ``BUDGET_ONLY``
       (``sp-bpsk`` or ``dp-qpsk``) runs one mode, ``BUDGET_STAGES`` selects
       the stages and ``BUDGET_JOBS`` the number of sweeps run at once
       (2 by default).
   * - ``eq-stage-snr``
     - outside CI
     - The SNR of the nsy_eq input and output in ``test-top-chain-cma``
       (``dv/scripts/nsy_eq_stage_snr.py`` on the ``NSY_CHAIN_DUMP`` files of
       the harness), with the NumPy receiver of ``make accept`` on the same
       converter codes. The run's own verdict is not taken. The figures are
       in the nsy_eq chapter (Tap state).
   * - ``test-top-stamp-d1``, ``test-top-stamp-d64``,
       ``test-top-stamp-d64-narrow``
     - CI
     - Frame-arrival stamps at 2.5 GBaud (D = 1) and 28.125 MBaud (D = 64),
       described below. The ``-narrow`` run has 3,375 Hz per laser, the
       linewidth of the range ``-narrow`` targets.
   * - ``test-top-range-dec64``, ``test-top-range-slip-fast``,
       ``test-top-range-slip-slow``, ``test-top-range-retune``,
       ``test-top-range-retune-len``, ``test-top-range-wrap``
     - CI
     - Run-time range: 28.125 MBaud at D = 64, the slip gate at 3.6 GBaud,
       retunes under traffic, frame length changes at a flush in a leftover
       and NCO wrap. See Range tests.
   * - ``test-top-range-stamps-d1``, ``test-top-range-stamps-d64``
     - CI
     - Frame stamps at 1.8 GBaud with D = 1 and at 28.125 MBaud with D = 64
       (seed 3, random clock and carrier offsets), with the unit model
       comparison. The bench numbers the output beats of nsy_ddc from its
       input beats as the nsy_ddc chapter places them in the time log, and
       every stamp time must be the ``time_in`` of one of them. The stamps
       under frame lock from ``SUP_CMA`` on are placed on the converter
       samples through the converter beats that opened each stamped beat and
       judged as in the stamp tests below, together with the stamp of the
       detection that they follow. At D = 1 the frame numbers must
       also agree with the codewords matched to the transmitted bits.
   * - ``range-long``
     - outside CI
     - One rate in each of the bands D = 2 to 32
       (``test-top-range-dec2`` to ``test-top-range-dec32``), the bands
       D = 16 to 64 with a narrower linewidth
       (``test-top-range-dec16-narrow`` to ``-dec64-narrow``), a Doppler ramp
       through zero at D = 64 (``test-top-range-doppler``) and cold
       acquisition over the rate range (``test-top-range-acquire``,
       acceptance 3).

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
``NSY_CHAIN_VV_THRESH`` override the channel and thresholds for diagnosis,
and ``NSY_CHAIN_EQ`` gives the value written to ``EQ`` (the acceptance runs
use it for ``ACCEPT_EQ``). CI sets none of them.

Feature tests
~~~~~~~~~~~~~

The tests above other than ``test-top-reset``, ``test-top-chain`` and
``test-top-registers`` start from the chain test's settings and channel and
compare every unit with its model in the same way. They differ from it in
one tunable. ``CFE.KF_TRK`` and ``CFE.KR_TRK`` are set to the acquisition
gains (2 and 6), which were the only gains that tracked before nsy_sup
waited for the carrier settle time. The jump tests use the reset gains, and
the other feature tests have not been run with them. Each test finds its frame alignment as the chain test does, places
every LLR at the receive time of its transmitted symbol, and fails on the
chain test's stream, numbering and model checks and on any codeword whose
decisions match neither the transmitted bits nor their inverse (between 20 %
and 80 % errors).
Codewords delivered after the frame numbering breaks are left out of the
timing and BER checks, because their alignment to the transmitter is unknown,
and the break itself fails the test.

Fade ride-through
~~~~~~~~~~~~~~~~~

The fade tests run SP-BPSK at 2.5 GBaud with the chain test's channel at
Es/N0 11 dB, 3 dB above the BER 1e-3 point measured by ``make accept``, with
pilots at 64, and with the fade detector at its reset settings. After two
whole frames in SUP_TRACK the channel applies a 10 dB fade of 20 µs and,
12 µs after it, a complete loss of signal of 20 µs.

The detection latency L is N + 6 power samples (N = ``SUP_FADE_WIN.WIN``,
four samples of decision pipeline, one for the partially faded beat and one
for the output clock) plus 16 symbols for the tag of an 8-symbol beat. The
early margin is two power samples plus 16 symbols. Every LLR is placed at the
receive time of its transmitted symbol, and the test fails on any of the
following.

* An LLR from L after a fade starts to its end is not zero.
* A run of four or more zero LLRs lies outside the span from the early
  margin before a fade to the point where decisions are due again. A single
  zero can be a rounded LLR and is not counted.
* The BER, with a zero LLR counted as half an error, exceeds 1e-2 from the
  point where decisions are due to the next fade, from 8,192 symbols plus one
  pilot interval after each fade, or before the first fade.
* ``SUP_FADE_COUNT`` does not rise by exactly two, ``IRQ_STATUS`` lacks
  FADE_ON or FADE_OFF or has LOSS, the sequencer is not back in SUP_TRACK,
  or any check of the chain test on numbering, stream rules, misframed
  codewords and the models fails.

In ``test-top-fade`` decisions are due from the payload of the first frame
whose preamble starts L after the fade ends, because ``nsy_cpe`` resolves only
on a preamble hand-over. In ``test-top-fade-pilot`` they are due one pilot
interval plus 16 symbols after L, as pilot-aided resolution would give.

Model comparison
~~~~~~~~~~~~~~~~

Every unit model steps in the cycles in which the block delivers a beat to
that unit's input. Its data input is the output of the upstream model, so a
divergence is reported at the first unit whose model output departs from the
block, with the beat number and field. The output beats of each unit are
compared in order, and delivered codewords are compared with the codewords
the nsy_llr model commits, where only codewords counted as dropped by
``LLR_DROP_COUNT`` may be skipped.

The chain bench (``dv/top/nsy_tb_chain.cpp``) and the range bench
(``dv/top/nsy_tb_range.cpp``), with every test built on them, run the nsy_sup
model (``dv/model/nsy_model_sup.h``) beside the block. The model
takes the status structs of the units, ``time_in`` and the configuration as
the block presents them to nsy_sup, and its fade window and ctl outputs drive
the unit models in place of the design's. The model does not yet form the
unlock window. Its erase level is compared with the open state of the
design's window, which the nsy_sup chapter makes equal in every clock, and
the window edges of the design drive the nsy_llr model. The edges themselves
are checked only by ``test-top-unlock-align``. The configuration inputs of the unit
models come from the values nsy_csr presents at the unit ports in the same
cycle, or in the cycle before for the inputs that a unit registers at its
boundary (the configuration of nsy_ain, nsy_ddc, nsy_cpe and nsy_fsy, the fade
window of nsy_tr, and the mode, configuration and controls of nsy_llr). Every output of nsy_sup is compared
with the model in every clock (``dv/top/nsy_tb_sup_watch.h``), and the first
mismatch fails the test with the clock, the field and both values. The
register model of nsy_csr runs beside the block only in
``test-top-registers`` and ``test-top-tunables``, so the configuration
inputs of the unit models come from the design, and the feedback nets
between units (``fsy_eq_map``, ``fsy_cpe_amb``, ``cfe_eq_phase``,
``cpe_eq_phase``, ``llr_eq_snr``) come from the block. A feedback value is
therefore checked only through the unit that forms it, not as the receiving
unit sees it. ``test-top-range-acquire`` and the acceptance 3 run built on it
compare no model, so there the unit ports take every control from the design.
The output of ``test-top-chain`` and of every range test states these limits.

The nsy_sup chapter gives the clock of every output except the running
counters (``fade_count``, ``relock_count``, ``loss_count`` and
``timeout_count``) and the copies of the report and stamp in
``sup_csr_sts``. These may differ from the model for up to two consecutive
clocks. Every other output is compared exactly in every clock, among them
``cfe.front_step`` in a flush, ``sweep_offset``, ``fade``, ``hand_busy``,
``eq.dd_wait``, ``fsy.keep`` and ``llr.unlock``.

Where the chapter leaves a point open, the model takes the reading below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Question
     - Reading of the model
   * - What is the reset value of ``eq.dd_wait``? The reset section sets
       the ctl fields other than the flushes low, while ``eq.dd_wait`` is
       high in every clock without the DD start condition and the checker
       allows it low only with ``eq.dd_en``.
     - High, as in ``SUP_IDLE``. The reset value cannot reach nsy_eq,
       which is flushed then.
   * - Which step is "a step made in the clock in which the restart is
       decided", which ``front_step`` still shows in the first flush clock?
     - A handover step promoted in that clock, or a sweep step that moves
       the sweep part in it (the clock after its evaluation). A sweep step
       evaluated in that clock moves nothing and never reaches
       ``front_step``.
   * - Does nsy_sup merge ``eq_sup_sts.reload`` pulses into one
       ``ev_reload`` per run of reloads?
     - No. ``ev_reload`` follows ``eq_sup_sts.reload`` by one clock, and
       ``STAT_RELOADS`` adds one for each clock in which it is high, as
       for ``tr.slip``. nsy_eq reports one clock per run, so ``cmp-sup``
       never drives the pulse in two consecutive clocks.
   * - Does a tick count towards an equalizer settle block when
       ``dispersion_valid`` is low in its counting clock? The chapter
       counts a tick when ``dispersion_valid`` is high in clock c + 3, and
       also says that a block of 1,024 ticks holds about 700 dispersion
       samples.
     - No. Every counted tick adds the ``dispersion`` of its counting
       clock, and the 700 samples are the windows that the smoothed
       dispersion of nsy_eq takes in over a block. The unit agrees in
       ``cmp-sup``, and a model that counts the other ticks too fails the
       ``sequence`` case at its ``ev_lock``.
   * - Which clock decides whether a sweep estimate falls in a fade? The
       chapter discards an estimate whose decision falls in a clock with a
       fade in effect.
     - The evaluation clock c + 5 of a ``lag_valid`` clock c, with the fade
       in effect as ``sup_dp_fade`` stands in that clock. Such an estimate
       neither counts down the settle counter nor steps nor ends the sweep,
       and the counter is loaded in the same clock.
   * - Does a sweep step decided in the clock before a fade comes into
       effect still move the offset?
     - Yes. The step was decided outside the fade and moves the sweep part
       in the next clock as usual, and the faded clocks that follow load the
       settle counter again.
   * - Which values of ``dec_log2`` keep ``cfe.loop_en`` high through a
       fade? The chapter names D = 16 to 64, while the field also holds 7.
     - Every value from 4 up, 7 included. ``cmp-sup`` draws ``dec_log2``
       from 0 to 7 in its cases with random settings.
   * - Does nsy_sup choose its fade levels by the samples per symbol?
     - No. Software writes ``SUP_FADE`` for the symbol rate, and nsy_sup
       takes ``fade_thresh`` and ``fade_hyst`` as nsy_csr presents them.
       Nothing in the unit or its model depends on the samples per symbol.
   * - Which ``fsy.fnum`` decides whether a restart sets the keep register?
     - The one nsy_fsy presents in the clock in which the restart is
       decided. ``cmp-sup`` sets ``fnum`` to 0xFFFF_FFFF after every flush
       with ``fsy.keep`` low, as nsy_fsy does, and counts the restarts made
       before a numbered frame.
   * - Which ticks give t, "the tag of the newest tick whose flag update is
       complete", in the unlock window rules?
     - Every tick that was outside ``SUP_IDLE`` in its tick clock and in the
       clock after, also one that meets a restart in the clock of its flag
       update and so leaves the flags alone. A flush does not clear t. A
       model that takes only the ticks that update the flags places the
       onset of rule 1 one tick earlier at a restart, and ``cmp-sup`` fails
       ``fades_random_settings`` at its first restart.
   * - Which value of the holdover timer re-arms the fade detector in
       acquisition?
     - The timer as it stands in the clock, before the count of that
       clock. The expiry compares the counted value. A model that re-arms on
       the counted value clears the window one clock early in
       ``fades_random_settings``.

``cmp-sup`` keeps ``dec_log2`` constant except in the clocks that follow a
retune, because it is a mode field, and keeps ``step_recip`` between 2 and 4
samples per symbol, for which the chapter states that the stamp position
fits 22 bits. In a first run that changed ``dec_log2`` in mid-run, the unit
closed a fade window with the value of an earlier clock than the decision,
and with ``step_recip`` up to 2^19 - 1 it truncated the position to 22 bits.
Neither is a legal use, and neither is compared.

Range tests
~~~~~~~~~~~

The range tests (``dv/top/nsy_tb_range.cpp``) reuse the settings of the chain
test except for the rate, decimation, offsets and frame format below. The
timing NCO step, its reciprocal and ``CFE_FRONT_SCALE`` follow from the
symbol rate and decimation, and ``SUP_SWEEP_STEP`` and ``SUP_SWEEP_SPAN`` are
scaled from their reset values by the symbol rate over 2.5 GBaud.
``CFE.KF_TRK`` and ``KR_TRK`` are set to the acquisition gains, as in the
feature tests. The environment variable
``NSY_RANGE_RESET_GAINS`` keeps the reset gains for diagnosis. Clock and
carrier offsets are drawn from the seed within ±50 ppm and ±Rs/5 unless
stated. Each rate in a decimation band is chosen for 2 to 4 samples per
symbol at nsy_tr and is never at a band edge. The laser linewidth is that
of the chain test at every rate, so Δν·Ts grows from 2.4·10^-4 at
2.5 GBaud to 2.1·10^-2 at 28.125 MBaud.

Further environment variables change the range tests other than
``range-retune`` for diagnosis. No make target sets them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Variable
     - Effect
   * - ``NSY_RANGE_LINEWIDTH_HZ``
     - linewidth of each laser in Hz
   * - ``NSY_RANGE_ESN0_DB``
     - Es/N0 in dB
   * - ``NSY_RANGE_SPS``
     - samples per symbol at nsy_tr of every band rate
   * - ``NSY_RANGE_FRAMES``
     - whole frames that ``range-dec`` and ``range-wrap`` wait for
       (3 otherwise)
   * - ``NSY_RANGE_AGC_TARGET``
     - ``AIN_AGC.TARGET`` (0x2000 otherwise)
   * - ``NSY_RANGE_CPE_WINDOW``
     - ``CPE.WIN_LEN``
   * - ``NSY_RANGE_TR_SHIFT_DELTA``
     - added to the four reset shifts of ``TR_ACQ`` and ``TR_TRK``
   * - ``NSY_RANGE_STAGE_SNR``
     - prints, for ``range-dec``, the mean magnitude and magnitude SNR of
       the X samples leaving nsy_tr (centres only), nsy_eq, nsy_cfe and
       nsy_cpe in SUP_TRACK, the BPSK decision SNR at nsy_cpe, and
       ``TR_STATUS.TED_POWER`` and ``AIN_AGC_STATUS.GAIN`` at the end of the
       run
   * - ``NSY_RANGE_FIXED_POL``
     - identity polarization state instead of a random one
   * - ``NSY_RANGE_STAGE_BLOCKS``
     - with ``NSY_RANGE_STAGE_SNR``, also prints the nsy_tr figures for
       every 2,048 centre samples
   * - ``NSY_RANGE_STATE_LOG``
     - prints every change of the sequencer state, the lock flags, the fade
       in effect and the front NCO frequency, with its clock

.. list-table::
   :header-rows: 1
   :widths: 12 12 16 60

   * - D
     - Symbol rate
     - Samples per symbol at nsy_tr
     - Run by
   * - 1
     - 1.8 GBaud
     - 4
     - ``test-top-range-wrap``, ``test-top-range-acquire``
   * - 2
     - 1.2 GBaud
     - 3
     - ``test-top-range-dec2``, ``test-top-range-retune``
   * - 4
     - 720 MBaud
     - 2.5
     - ``test-top-range-dec4``
   * - 8
     - 257.14 MBaud
     - 3.5
     - ``test-top-range-dec8``
   * - 16
     - 200 MBaud
     - 2.25
     - ``test-top-range-dec16``
   * - 32
     - 60 MBaud
     - 3.75
     - ``test-top-range-dec32``
   * - 64
     - 28.125 MBaud
     - 4
     - ``test-top-range-dec64``, ``test-top-range-doppler``

Every range test but ``test-top-range-acquire`` compares each unit's output
beats and the delivered codewords with the chained models, scores every
output of nsy_sup against its model in every clock as the chain test does
(Model comparison), applies the AXI4-Stream and frame-number
rules of the chain test, and compares the hard decision of every nonzero LLR
with the transmitted bit. The decision bound is zero errors among the
codewords delivered while ``SUP_STATE`` is ``SUP_TRACK``, from which the
``nsy_sup`` chapter declares the output reliable. Errors before
``SUP_TRACK`` are printed and not bounded. The decimation tests, the NCO wrap
test and every reacquisition of ``test-top-range-retune`` go on for three
frames after ``SUP_TRACK`` is reached, because the equalizer settle wait of
``SUP_FRAME`` can hold the output out of ``SUP_TRACK`` for the whole
acquisition run, and at least one decision in ``SUP_TRACK`` is required.

* The decimation tests (``test-top-range-decN``) start from cold and
  require frame lock and three whole matched frames. The ``-narrow``
  variants at D = 16, 32 and 64 run the same seeds with the linewidth of
  each laser at 1.2·10^-4 of the symbol rate (24 kHz, 7.2 kHz and
  3,375 Hz), the ratio of 300 kHz to 2.5 GBaud in the acceptance
  conditions, which judges the decimated path apart from the phase noise
  limit of the carrier recovery. ``test-top-range-dec64``
  stops at 300,000 clocks, which covers the acquisition to ``SUP_TRACK``
  seen at about 180,000 clocks and three frames of about 18,000 clocks.
* The slip tests run 3.6 GBaud from cold with a converter word in every
  clock, ``test-top-range-slip-fast`` at +50 ppm and
  ``test-top-range-slip-slow`` at -50 ppm, for 90,000 clocks after two
  frames in ``SUP_TRACK``. At +50 ppm the excess of T/2 outputs is
  16 · 5·10^-5 slots per converter beat, so one 16-sample drop is due every
  20,000 converter beats. The test requires the number of ``slip`` flags at
  the nsy_tr output over the run to be within one of that rate, the mean
  spacing of the drops in ``SUP_TRACK`` to be within 5 % of 20,000 beats,
  ``TR_SLIP_COUNT`` and ``STAT_GATE_DROPS`` (after ``COMMAND.SNAPSHOT``) to
  match the flags, and no decision error, so the frames stay aligned across
  every drop. Every zero LLR delivered in ``SUP_TRACK`` is placed on its
  transmitted symbol. Past the first two frames delivered there, the zeros
  must form runs of exactly 8 consecutive payload symbols, one for each drop
  flagged at the nsy_tr output within the 1,024 symbols after the run, and
  there must be no other zero LLR. A run next to positions that give no LLR
  (preamble and the frame's leftover) can be shorter. With two or more drops,
  at least one must give a whole run of 8. The first two frames are left out
  because symbols that passed nsy_llr before every lock flag was set are
  delivered erased after ``SUP_TRACK`` begins. Each drop is also named by the
  nsy_fsy output beat that carries its ``slip``, which is tagged 8 positions
  past the dropped symbols, so the frame number, position and frame offset of
  the delivered codewords give its 8 transmitted symbols. Every one of them
  on a delivered payload position must have a zero LLR, and a drop that
  removed delivered symbols without any zero LLR fails. At -50 ppm the flags
  and both counters must stay at zero.
* ``test-top-range-retune`` acquires 2.5 GBaud, then retunes four times
  under traffic: to a frame of 2,048 symbols with ``N_cw`` = 512, to
  2.0 GBaud, to D = 2 at 1.2 GBaud, and back to 2.5 GBaud. The mode
  registers are written first and ``COMMAND.RETUNE`` is issued, with the
  transmitter switching in the same clock. In the first three, nsy_fsy
  hands a beat at frame position 96 to ``64 + N_cw/2`` to nsy_llr, so the
  flush falls inside a codeword. In the fourth it hands a beat at least 48
  positions past the frame's last whole codeword and 24 before the frame
  end, so the flush falls inside the frame's leftover. The tunables follow
  the command. After each retune the test requires reacquisition with two
  whole frames, output beats taken in the last 2,000 clocks, and a new
  frame numbering whose first number is not above the number of frames
  sent since the retune. After the first three it requires the codeword
  open at the flush delivered at its old ``N_cw`` with ``tlast``, at least
  32 trailing zero LLRs and the erasure bit on their beats. After the
  fourth it requires the last codeword delivered before the new numbering
  to be the frame's last whole codeword, so that no leftover is
  delivered. A fifth retune, to 2.5 GBaud with the carrier at -Rs/7, is
  followed by a sixth once the whole codewords of the first frame delivered
  after the fifth have left and nsy_fsy hands nsy_llr a beat in that frame's
  leftover, with no other frame delivered before it. nsy_llr has then seen
  no normal frame end since its flush, and the test requires the same as
  after the fourth. The modulation stays
  SP-BPSK, so a retune between modulation formats is not run.
* ``test-top-range-retune-len`` acquires 2.5 GBaud with a frame of 1,024
  symbols, ``N_cw`` = 256 and pilots off, then retunes seven times between
  frames of 1,024 symbols with ``N_cw`` = 256 and frames of 2,048 symbols
  with ``N_cw`` = 512, with pilots off or at 64 and a new carrier offset
  each time. The mode registers are written ahead, and ``COMMAND.RETUNE``
  is issued when nsy_fsy hands nsy_llr a beat at least 48 positions past
  the frame's last whole codeword and 48 before the frame end, so every
  flush meets a leftover. Five retunes are taken in ``SUP_TRACK`` after
  at least two whole frames. The other two, from 1,024 to 2,048 symbols
  with pilots off and at 64, are taken in the leftover of the first frame
  that nsy_llr places after the flush of the retune before, so no normal
  frame end precedes them. At
  each flush the test requires the following:

  * the old ``frame_len``, ``n_cw``, ``pilots_on`` and ``pilot_spacing``
    at the nsy_llr port in the first two flush clocks and the new ones in
    the third,
  * a rise of ``llr_sup_sts.discard_count`` over the first 16 flush clocks
    equal to the payload LLRs placed past the frame's last whole codeword,
    which the testbench counts from the frame positions of the beats that
    nsy_llr accepted before the flush, less the last four,
  * the frame's last whole codeword as the last codeword delivered before
    the new numbering, and in the ``SUP_TRACK`` steps every codeword of the
    old settings matched to a transmitted codeword,
  * reacquisition and a restarted numbering as in ``test-top-range-retune``.

  The codewords of the first frame after a flush leave before
  ``SUP_TRACK`` with every LLR zero, so in the two first-frame steps the
  leftover is judged by codeword index, the discard count and the model
  comparison, not against the transmitted bits. Those
  two steps are needed because a frame length that reached nsy_llr one
  clock early would restart its pilot quotient in the first flush clock,
  and after a normal frame end the count of that frame decides the
  leftover as the old length does. Without a frame end since the flush
  the leftover would be closed with erasures and delivered, as the
  ``test-llr`` run below shows.
* ``test-top-range-wrap`` runs 1.8 GBaud at D = 1 (4 samples per symbol,
  four turns of the nsy_tr NCO per clock) with ``NCO_FREQ`` at 1 GHz
  (2.22 turns of the front NCO per clock) and the carrier 1 GHz plus an
  offset within ±Rs/5.
* ``test-top-range-doppler`` runs 28.125 MBaud at D = 64 with a carrier ramp
  of 2·10^-6 cycles per symbol squared that passes zero 600 µs after the
  start, and requires ``SUP_TRACK`` before the crossing, held without a
  break to 900 µs, and every frame after lock whole and without a decision
  error.
* ``test-top-range-acquire`` runs cold acquisition at 3.6 GBaud, 2.5 GBaud
  and the seven band rates above at 2 x 300 kHz, each from cold with the
  offsets at the limits (±50 ppm and ±Rs/5, signs alternating), converter
  words in every clock and no model comparison. Acceptance 3
  (``range-acquire 21 0 8 corners``, run by ``make accept
  ACCEPT_ONLY=acquire``) runs the same nine points with all four sign pairs
  of clock and carrier offset and the linewidth of acceptance 1 scaled to
  the symbol rate (300 kHz per laser times Rs / 2.5 GBaud), so that every
  point sees the same Δν·Ts. The figure is the number of symbols sent from the
  release of reset to the delivery of the last codeword of the first frame
  whose codewords are all delivered, without a wrong decision and with at
  most 1 % zero LLRs. The limit is two frames plus 65,536 symbols, 67,584
  symbols for the 1,024-symbol frame. Each run stops at 1.5 times the limit,
  and every miss is printed.

Frame stamps
~~~~~~~~~~~~

The stamp tests run SP-BPSK from cold with the feature tests' settings, a
converter word in every cycle, ``time_in`` equal to the cycle count and the
unit model comparison. The
2.5 GBaud run has D = 1, the 28.125 MBaud runs D = 64 with the sweep scaled as
in ``test-top-fade-slow``. In ``SUP_TRACK`` each of six ``stamp_valid``
pulses is recorded, and ``STAMP_FRAME``, ``STAMP_TIME_LO``,
``STAMP_TIME_HI`` and ``STAMP_FRAC`` are read right after it. The stamp of
the detection that lock followed is kept as well. It is the last stamp
before ``SUP_TRACK`` whose frame start the nsy_fsy model made from
``FSY_SEARCH``, and it is judged on its frame and numbering only, because the
timing loop may still be in its acquisition gear.

The stamp is turned into a converter sample with the rules of the unit
chapters. The log tick of DDC-output beat j comes the cycle after DDC input
beat e_j + 9 + 4n, nsy_ain delivers a beat 7 cycles after its converter
word, and stage-n output sample m lies at converter sample
D·m - 6(D - 1). The converter word presented 8 cycles before ``stamp_time``
is therefore the input beat e_j + 9 + 4n, which gives beat j, and
``STAMP_FRAC.SIDX`` with ``stamp_frac`` place the symbol inside it. The
range stamp tests reach the same converter sample through the converter
beat that opened DDC-output beat j after the last flush.

Every stamp is first checked exactly against the stamp of the nsy_sup
chapter. Each frame start that the nsy_fsy model reports gives the start
sideband and lane, which are moved by L times ``tr.step_recip`` as the
chapter states, and the testbench keeps its own time log, in which output
beat j of nsy_ddc enters address j mod 256 in the clock after its input beat
(j + 1)·D - 1 + 9 + 4n with that clock's ``time_in``. Stamps and model frame
starts are paired in order from the last flush.

The distance of the stamped point from the channel's symbol centre is the
timing error of the receiver and is printed as a figure. Its bound is a
quarter symbol, the timing criterion of the nsy_tr chapter (holdover case).

Both benches apply the same checks (``dv/top/nsy_tb_stamp_check.h``), with
the frame taken as the transmitted frame whose first symbol lies nearest the
stamped point. The test fails on any of the following.

* A stamp differs from the model stamp in frame number, time, sidx or mu,
  or a stamp has no model frame start to pair with.
* The timing error of a stamp exceeds a quarter symbol.
* The registers differ from the stamp ports, ``STAMP_FRAC.SIDX`` included
  (the sidx is read from ``sup_csr_sts`` through the probe).
* Fewer stamps are placed than the test wants (six in the stamp tests, five
  in the range tests), or a unit output differs from its model.
* A stamp lies half a symbol or more from the centre of the first symbol of
  its frame, or the stamps spread over more than 0.1 symbols.
* A stamped point lies more than 0.5 DDC-output samples from that centre.
  At D = 1 that is 0.5 converter samples.
* The fraction of the stamped point (sidx plus mu) differs from the fraction
  of the centre in the DDC-output sample grid by more than 0.25 samples,
  taken modulo one sample. This isolates mu from a wrong sidx.
* Consecutive stamps do not have consecutive frame numbers, or do not lie
  one frame of the channel's symbol clock apart within 0.25 DDC-output
  samples.
* The transmitted frame minus ``stamp_frame`` changes. When delivered
  codewords have been matched to the transmitter, it must equal their
  offset, because ``stamp_frame`` is the number of the stamped frame.
* No detection stamp is found ahead of the judged stamps, or the stamp of
  that detection lies half a symbol or more from the first symbol of a
  transmitted frame, or its transmitted frame minus ``stamp_frame`` differs
  from that of the judged stamps.

Tunable shadows
~~~~~~~~~~~~~~~

``test-top-tunables`` runs SP-BPSK at 2.5 GBaud with the feature tests'
settings, a converter word in every cycle and the unit model comparison.
Once ``SUP_TRACK`` is reached with two frames matched, 26 single tunable
writes are placed at chosen distances from a rise of
``fsy_sup_sts.frame_start``, from four clocks before to four after and once
in mid-frame, at least 400 cycles apart. The next frame start is predicted
from the last two. The writes cover the estimator windows (``CPE.WIN_LEN``,
``CFE.WIN_LOG2``, ``POL.ACC_LOG2``), the loop gains of both gears
(``CFE``, ``TR_ACQ``, ``TR_TRK``), thresholds (``FSY.THRESH_MULT``,
``SUP_THR_LOOP``, ``SUP_THR_CARRIER``, ``SUP_FADE``), the six step timeouts,
``SUP_LOCK``, ``SUP_FADE_WIN``, ``SUP_HOLDOVER``, ``EQ``, ``LLR`` and
``AIN_IQ_GAIN``. Several are written back later. A burst of six writes
then completes 40 to 30 clocks before one frame start. The test fails on
any of the following.

* A field of ``csr_all_cfg`` that a write changes does not change in the
  clock after the first frame start that rises after the write's completing
  clock, or changes to another value. A write that completes in the clock of
  a frame start must wait for the next one.
* Fewer than two writes complete at each of -1, 0 and +1 clocks from a frame
  start, fewer than 30 fields change, or the fields of the burst change in
  different clocks.
* nsy_csr differs from its register model in any clock, frame lock is lost
  in any clock from the first write on, or the sequencer is not in
  ``SUP_TRACK`` after the writes.
* A unit output differs from its model, the chain test's stream and
  numbering checks fail, or the BER over six frames sent after the writes
  is 1e-3 or more.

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
  reported as a miss. Beside its result the mode prints the clock of the DD
  start and the delivery clock of the first counted codeword
  (``dd_start_cycle`` and ``counted_from_cycle``, zero when none).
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

DP-QPSK runs through the RTL only, in the ``ber`` mode with the argument
``dp-qpsk``: the chain test's channel with DP-QPSK, a fixed random
polarization state and the carrier at Rs/16, half the QPSK estimator range.
Its BER per bit is compared with ``0.5 erfc(sqrt(Es/N0 / 2))``, which gives
9.80 dB at 1e-3, and the target is 1.5 dB. The floating-point chain combines
the polarizations for SP-BPSK and has no DP-QPSK path.

Acceptance 2 runs the ``accept-fade`` mode of the harness twice, with one
10 dB fade of 20 µs and one of 200 µs, at an Es/N0 3 dB above the BER 1e-3
point of the RTL. In ``make accept`` that point is the one acceptance 1 has
just measured. ``ACCEPT_ONLY=fade`` first runs the SP-BPSK RTL sweep of
acceptance 1, with the same grid and limits, to measure it and gives no loss
verdict for it. The ``--nominal-db`` option of the script sets the point
instead. A point that the sweep does not bracket is a miss, and the fades
then start 3 dB above theory plus the loss target (10.79 dB). Each run
acquires with the settings of ``test-top-fade`` and places every LLR at the
receive time of its symbol.

* The recovery time is the start of the first 512-symbol bin after the end
  of the fade from which no bin with at least 128 LLRs has a BER of 1e-2 or
  more, a zero LLR counted as half an error. It must be at most 8,256
  symbols (8,192 plus one pilot interval of 64).
* The BER from 8,256 symbols after the fade for 16,384 symbols must be below
  1e-2 over at least 4,096 LLRs.
* No codeword may be misframed (between 20 % and 80 % errors), and frame
  numbers must run on with whole frames.

The RTL runs use DD-LMS equalizer tracking (``EQ`` at its reset value) unless
``ACCEPT_EQ=cma`` is given, which writes ``EQ`` with ``DD_LMS`` clear at start.
The harness reads ``EQ`` back after programming and prints it, and the script
prints the setting and reports a run whose read-back differs from it as a
miss.

Every miss is printed.

Loss budget
~~~~~~~~~~~

``make accept-budget`` (``dv/accept/nsy_budget.py``) charges the
acceptance 1 loss to its causes. It runs the ``budget`` mode of the harness,
which acquires and counts as the ``ber`` mode with the same channel, seed,
grid rule and 100 errors, but runs the unit models beside the block and
takes the decisions of every counted codeword from the model chain (the model
codeword of the same frame, in delivery order). The models take the controls
of nsy_sup and nsy_csr from the block, as in the chain test. With every
stage bit-accurate and the cross-unit feedback of the block (``none``) the
model codewords equal the block's, so that row repeats the RTL figure, and
the harness fails it when a delivered codeword has no model codeword. Each
stage row replaces one stage by its floating-point form through a switch in
its model, which is off by default and leaves the bit-accurate behaviour
untouched. A model chain that departs from the block can settle on another
carrier quadrant, stream order or frame position than the block, so in the
stage rows the nsy_fsy model feeds its own map, quadrant hand-over, pilot
reports and defer zone to the models, one step later than the block does,
and every model codeword is scored with the quadrant per stream and the
stream order that give the fewest errors against the transmitted bits. The
``feedback`` row runs the bit-accurate chain in the same way and is the
reference of the stage rows. A point at which a delivered codeword has no
model codeword of its frame is reported as not measured and listed as a
miss, and the target then fails.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Floating-point form
   * - ``feedback``
     - None, the bit-accurate chain on its own nsy_fsy feedback.
   * - ``ddc``
     - The front mixer of nsy_ddc with the exact cosine and sine of its
       32-bit phase, rounded once, instead of the 1,024-entry table. At
       D = 1 no halfband stage runs.
   * - ``interpolator``
     - The cubic Lagrange interpolation of nsy_tr in floating point at the
       16-bit mu, rounded once, instead of the Farrow structure with its
       rounded products.
   * - ``equalizer``
     - The nsy_eq filter sums from the whole 24-bit tap accumulators,
       rounded once, instead of the truncated 12-bit coefficients.
   * - ``carrier``
     - nsy_cfe and nsy_cpe with exact m-th powers, angles from ``atan2`` and
       derotation by the exact phase, instead of the rounded powers, the
       CORDIC and the 10-bit sine table.
   * - ``llr``
     - No decided rail gives a zero LLR (a zero counts as half an error).
   * - ``late``
     - The bit-accurate chain counted from the 64th frame in SUP_TRACK
       instead of the 16th, the part of the loss that still settles.

Converter and AGC quantization and the resampling to T/2 have no row. The
8-bit converter words and the 10-bit rails are the beat formats between the
units, so a model stage cannot pass a floating-point value across them, and
the converter words are quantized in the channel emulator. The anti-alias
filter ahead of the nsy_tr interpolators stays bit-accurate in every row,
the ``interpolator`` row included. Equalizer misadjustment is measured
through the tracking setting (``ACCEPT_EQ=cma`` against the reset DD-LMS)
and through the ``late`` row.

The budget below comes from one ``make accept-budget`` run on revision
79da5fa with the reset ``EQ`` (DD-LMS tracking) and seed 21. Each figure is
the Es/N0 at BER 10^-3, its loss against theory and its change against the
row it replaces, ``feedback`` for the stage rows and ``none`` for ``late``.
A bracketing point of 100 to 120 errors leaves each crossing uncertain by
about 0.1 dB, which is more than any stage row moves. Every SP-BPSK row
brackets 10^-3 between 7.0 and 7.5 dB. In DP-QPSK the model's own frame
numbers departed from the block's at 10.0 and 10.5 dB in the ``ddc`` row, at
10.0 dB in ``interpolator`` and at 9.5 and 10.0 dB in ``carrier``. Those
points are not measured and the target exits with an error. The ``ddc``
crossing is therefore taken between 9.5 and 11.0 dB, and every other DP-QPSK
row brackets 10^-3 between 10.5 and 11.0 dB.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Row
     - SP-BPSK, Es/N0, loss, change
     - DP-QPSK, Es/N0, loss, change
     - Make target
   * - ``none``
     - 7.23 dB, 0.44 dB
     - 10.96 dB, 1.16 dB
     - ``make accept-budget``
   * - ``feedback``
     - 7.23 dB, 0.44 dB, +0.00 dB
     - 10.96 dB, 1.16 dB, +0.00 dB
     - ``make accept-budget``
   * - ``ddc``
     - 7.23 dB, 0.44 dB, -0.01 dB
     - 10.89 dB, 1.09 dB, -0.07 dB
     - ``make accept-budget``
   * - ``interpolator``
     - 7.23 dB, 0.44 dB, +0.00 dB
     - 10.89 dB, 1.09 dB, -0.07 dB
     - ``make accept-budget``
   * - ``equalizer``
     - 7.21 dB, 0.42 dB, -0.02 dB
     - 10.89 dB, 1.09 dB, -0.07 dB
     - ``make accept-budget``
   * - ``carrier``
     - 7.22 dB, 0.43 dB, -0.01 dB
     - 10.97 dB, 1.17 dB, +0.01 dB
     - ``make accept-budget``
   * - ``llr``
     - 7.27 dB, 0.48 dB, +0.04 dB
     - 10.94 dB, 1.14 dB, -0.03 dB
     - ``make accept-budget``
   * - ``late``
     - 7.09 dB, 0.30 dB, -0.15 dB
     - 10.75 dB, 0.95 dB, -0.22 dB
     - ``make accept-budget``

The ``none`` rows repeat the figures of ``make accept ACCEPT_ONLY=sp-bpsk``
and ``ACCEPT_ONLY=dp-qpsk`` on the same revision. An earlier run with CMA
tracking, before the anti-alias filter of nsy_tr, gave 7.55 dB (0.76 dB) and
11.18 dB (1.38 dB) in the ``none`` row, ``late`` at -0.07 dB and -0.36 dB,
and every stage row within 0.08 dB of ``feedback``.

No quantization stage that the models can replace carries a measurable part
of the loss. The largest part that the budget finds is the loop settling
still going on after the 16th frame in SUP_TRACK (``late``, 0.15 dB in
SP-BPSK and 0.22 dB in DP-QPSK). The counted interval of the DP-QPSK points
starts at clock 9,626 and DD-LMS starts at about clock 11,450 (the ``ber``
lines ``counted_from_cycle`` and ``dd_start_cycle``), so the points up to
11 dB count CMA tracking first and DD-LMS after it. In SP-BPSK the two
clocks are 8,625 and 10,325. From the 80th frame the DP-QPSK point at 11 dB
gives 7.1·10^-4 (114.5 errors in 161,792 bits) with DD-LMS and 6.7·10^-4
(111 in 166,912) with ``EQ.DD_LMS`` clear (``Vnsy_top ber 21 11.0 100
4000000 3000000 80 dp-qpsk`` with ``NSY_CHAIN_EQ`` 0x10070005 and
0x00070005). At that distance from lock the tracking setting makes no
difference that 100 errors can resolve. The rest, about 0.9 dB in DP-QPSK and 0.3 dB in SP-BPSK, lies in
the algorithms that the floating-point forms keep (equalizer misadjustment
at its steps, carrier and timing estimation), in the 8-bit converter words
and 10-bit rails, and in the anti-alias filter and resampling to T/2, none of
which this budget separates. The floating-point chain of acceptance 1, with
an 11-tap equalizer and its own estimators, reaches 0.26 dB in SP-BPSK.

Unit tests and mutants
----------------------

Every unit has a testbench of its own under ``dv/<unit>`` (target
``test-<unit>``), whose expected values come from a reference written from the
unit chapter inside the testbench. Every datapath unit, nsy_csr and nsy_sup
also have a comparison against their C++ models under ``dv/model/tests``
(target ``cmp-<unit>``).

Unit tests and model comparisons run from random initial values on seed 7
(``RANDOM_INIT_ARGS`` in the ``Makefile``), as the top-level tests do, except
``test-tr``. The C++ testbenches of ``dv/top``, ``dv/model/tests`` and of
nsy_ain, nsy_ddc, nsy_pol and nsy_eq read an input of the model before
driving it and fail when the value does not follow ``+verilator+rand+reset``
(zero for 0, not zero for 1 and 2). These testbenches and the SystemVerilog
ones raise ``rst_n`` at power-on and lower it before the first clock edge,
because a reset held low from the start gives no edge to the flops with
asynchronous reset, which then keep their random values up to the first
clock edge. Every target of ``make test`` but ``test-tr`` and ``test-env`` was
also run once on seeds 1, 2 and 3 (``RANDOM_INIT_ARGS`` given to make, and the
seed argument changed on the ``build/top/Vnsy_top`` command lines), with the
same results as on seed 7.

``cmp-sup`` runs nsy_sup alone against its model on the statuses of a plant
that locks each loop a while after every flush, follows ``freq_load`` with
random input gaps, fades on request and counts frames, slips and drops. Its
``dispersion_valid`` is high from 300 clocks after the equalizer flush until
the next one, as nsy_eq holds it, and the dispersion falls to a floor over
3,000 clocks (800 in ``dual_settle``, 500 in the cases with random settings)
once the CMA condition holds, so that ``SUP_FRAME`` waits for the settle
detector. The mode is SP-BPSK, DP-BPSK in ``fades_random_settings``,
DP-QPSK in ``dual_settle`` and ``dual_plateau`` and drawn anew with every
retune in ``random``. Its first fifteen cases cover the full sequence, tick gaps,
the sweep, DP-QPSK with the settle wait of ``SUP_CMA``, a VV condition that
holds only after it, VV dropouts and slips in ``SUP_FRAME``
(``dual_settle``), DP-QPSK with about three blocks of a dispersion above
``cma_thresh`` in ``SUP_CMA`` before the CMA condition holds
(``dual_plateau``), fades with
holdover and relock, fades of zero power with random settings, losses and
step timeouts, retunes and ``acq_en`` low, handover steps, handover with
fades, degenerate reports, reload events and VV flag dropouts in tracking,
statistics snapshots with counts that saturate the live counters, a fade of
1,500 clocks that starts 60 clocks into every visit of ``SUP_SWEEP``, fades
with holdover at ``dec_log2`` 6 (``fades_decimated``), and all of these
together. The fades of the last case last at most 1,000 clocks,
because each fade in ``SUP_SWEEP`` now holds the sweep, and with fades of up
to 2,000 clocks the case reached ``SUP_TRACK`` in none of its 200,000
clocks. ``EQ.DD_LMS`` is toggled at random in two cases,
because nsy_sup must not read it. Every output is compared in every clock
as in the chain bench, and each case must reach the events it names (sweep
steps, handover steps, fades, holdovers, expiries, losses, timeouts,
relocks, snapshots, stamps, reports, ``eq.ortho`` pulses, reload events,
DD starts, DD stops without a flush, settle waits with the frame flag set,
DP settle waits in ``SUP_CMA`` with the CMA flag set, slips in
``SUP_FRAME``, retunes, saturated snapshots, fades that open in
``SUP_SWEEP``, or
``SUP_HOLDOVER`` clocks after a fade in effect with ``cfe.loop_en`` low at
``dec_log2`` below 4 and high from 4 up, in ``fades`` and
``fades_decimated``). ``fades_random_settings`` and ``random`` must re-arm
the fade detector in acquisition, which moved the fades of
``fades_random_settings`` so that it no longer reaches ``SUP_HOLDOVER``
with ``cfe.loop_en`` high, and ``fades_decimated`` reaches it instead. ``loss_and_timeouts`` must reach
flushes with ``fsy.keep`` high and restarts before a numbered frame, which
leave it low, and ``random`` must reach flushes with ``fsy.keep`` high and
low. ``loss_and_timeouts`` and ``handover_fades_gears`` must also open, end
and close unlock windows outside a flush. The ``finish`` clause of unlock
window rule 6 is reached by no case (known issues).

Eight further cases of ``cmp-sup`` drive the sweep check. In ``SUP_TIMING``
to ``SUP_FRAME`` their lag estimates come at 0.05 or 0.1 per clock, and each
block of 16 is drawn at an angle that is a multiple of the range edge of the
mode at the ``step_recip`` of the moment, with magnitudes from 2^12 to
2^31 and a scatter of 0.2 % per estimate. ``cfe.freq`` follows the chain
of the other cases, within ±2^25 of zero, so a block decides as the distance
of its angle from that frequency while the frequency and VV flags are set.
``check_qpsk`` (SP-QPSK) and
``check_bpsk`` (DP-BPSK) draw the multiple from 0.95 to 1.05 and redraw
``step_recip`` at random. ``check_track`` (SP-QPSK, 0.5 to 1.01) reaches
``SUP_TRACK`` with a block open. ``check_mode_edge`` draws from 1.05 to
1.95 times the QPSK edge, between the two edges, while the mode changes
between SP-QPSK and SP-BPSK with a probability of 0.2 per clock and
``step_recip`` is redrawn with 0.1, so that the clocks in which the check
takes them decide. A model that takes the mode or ``step_recip`` one clock
early fails this case. ``check_fades`` (DP-QPSK) adds fades,
``sweep_en`` low for up to 300 clocks and blocks of random estimates in all
four quadrants. The last three cases draw every block outside the range and
place something around its decision, which they time by the block count of
the model, with the frequency and VV flags set from the flush.
``check_state_change`` lets the CMA flag rise at the decision clock and up to
two clocks either side of it, ``check_step_timeout`` holds ``SUP_CMA`` and
writes ``cma_timeout`` so that the step timer expires one clock before, in or
one clock after the decision clock, and ``check_causes`` raises ``retune``
or lowers ``acq_en`` in the same clocks or starts a fade from five clocks
before to one clock after the last estimate at a ``holdover_max`` of 9 and a
``fade_win`` of 1. Each case must reach the outcomes it names among passing
blocks, restarts, failures dropped at a state change, failures merged with a
step timeout, failures under a higher cause, failures ignored outside the
check states, failures in a fade, and blocks cleared by the state,
``sweep_en`` or a fade, which the model counts. The top-level benches print
the blocks, failures and restarts of the check.

The ``estimator_*`` cases of ``cmp-cfe`` run a carrier that the fine angle
follows, in every mode, with slips that drop 8 symbols from the source,
faded beats of noise, holdover, markers with random front steps and a flush
inside a window. Beside the unit comparison, the one-beat and symbol
differential sums of every beat of the model are recomputed in the
testbench from the estimator rules of the nsy_cfe chapter, the one-beat
products must be zero on a beat with a slip and on a beat after an excluded
one, and each case must reach both, windows that take the fine angle and a
flush with beats in the open window.

``cmp-fsy`` also runs three kept restarts in a loss of signal, with 2,400
symbols lost ahead of the unit and tags that count right, 320 symbols ahead
and 320 symbols behind, and two losses with 70 kept restarts each. In the
first every restart loses 160 symbols. In the second
(``keep_restart_catch_up``) every restart loses 320 symbols, 30 beats after
the one before, so the catch-up is still running at every flush, and a drop
of 8 symbols comes about every 50 beats. It checks the frame numbers against
the transmitter over the whole run, the coast beats and the ``renumbered``
flag (set with the drift and, in the long cases, from the bound). In every
kept-restart case the skip between the payload and pilot lanes of one frame
in consecutive output beats of the unit must stay within the 16 symbols
that ``nsy_llr`` fills.

``ain_fsy_valid`` is driven in every case, high in 70 % of the clocks at
random unless a case says otherwise, and the beat of every free step is
compared with the model in the clock after it, with the status. The
``coast_*`` cases run the coast through a kept flush in real time: beats
are made at ``coast_rate / 2^28`` symbols per converter beat and reach the
unit through a pipeline of 40 clocks, and a flush of 200 clocks drops the
beats in it and those made while it lasts. The sideband carries the time of
symbol 0 at that rate. The cases are listed below. Every one must make free
steps in the flush, keep one frame number offset against the transmitter
(from the detection after a flush with ``keep`` low on), stay within the
skip of 16 symbols and leave ``renumbered`` clear.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Stimulus
   * - ``coast_d1_3g6``, ``coast_d1_3g6_random``
     - D = 1, ``coast_rate`` 2^31, ``ain_fsy_valid`` always high and at
       80 %, the pipeline 3 clocks longer and 3 shorter after the flush
       (SP-BPSK, SP-QPSK).
   * - ``coast_d1_2g5``, ``coast_d1_2g5_random``
     - D = 1, ``coast_rate`` 1,491,308,089, always high with a flush of 300
       clocks and at 60 % (SP-BPSK, DP-QPSK).
   * - ``coast_d64``
     - D = 64, ``coast_rate`` 2^25, ``coast_shift`` 6, a flush of 3,000
       clocks, a pipeline of 200 clocks that grows by 64.
   * - ``coast_second_keep``, ``coast_keep_before_step1``
     - A second kept flush 3 beats after the first, in the free coast, and
       one with 7 beats accepted, in the clock after step 0.
   * - ``coast_keep_after_step1``
     - A second kept flush with 8 beats accepted, in the clock after step 1.
   * - ``coast_keep_low``
     - A flush with ``keep`` low 4 beats after the first, in the free coast.

``cmp-fsy-slip-trust`` runs the ``pilot_slip_trust`` case of the ``cmp-fsy``
harness alone: SP-BPSK with pilots every 16 symbols and a drop of 8 symbols
about every 25 beats, none within 128 symbols of a preamble, so that about
half of the drops take a pilot. Beside the unit comparison, at least 10 drops
must take a pilot and every pilot report must carry the transmitted sign.
The ``dp_pair`` cases of ``cmp-fsy`` put both rows on one polarization: a
DP-BPSK pair on Y from cold, a DP-QPSK pair on Y formed after lock with
pilots at spacing 16, a DP-QPSK pair on Y with the Y row one symbol late and
no reload, a DP-BPSK pair on X formed after lock with pilots and the streams
crossed by the channel, and a DP-BPSK pair on X two symbols apart formed
after lock. Where a reload is played, the source gives the Y row the other
polarization 50 beats after the degenerate report rises. Beside the unit
comparison, the model must raise the report exactly once, clear it by the
end where the rows are reloaded, and reach ``FSY_LOCK`` with the transmitted
tags. The pairs with pilots require every model pilot report from the reload
on to carry the transmitted sign on both streams, and the cases that play
the exchange require a map boundary and every framed payload symbol of the
unit on both streams to carry the transmitted signs from the hit after the
reload.
The ``dp_reload_mark`` cases of ``cmp-fsy`` raise ``cpe_fsy_reload`` on one
beat in lock with no pair and no degenerate report, as the detector of
nsy_eq does after a reload that leaves the streams in order, in DP-BPSK with
pilots off and in DP-QPSK with pilots at spacing 16. Beside the unit
comparison, the model must hand over at a step no later than one frame plus
16 beats after the mark, and with pilots it must report no pilot of a beat
from the mark to two beats before that step and only pilots with the
transmitted sign from that step on. The ``dp_reload_mark_hit`` cases add a
second mark on the beat before, two beats after and eight beats after the
step of the hand-over that the first mark causes. The source sets every
erase bit of the 16 beats from each mark, as nsy_cpe erases them. The next
hand-over must come from a later hit within one frame plus 16 beats of the
second mark, and the six unit output beats from the second mark on must
keep every erase bit.
In ``cmp-fsy`` the ``dp_swap_only``, ``dp_swap_lead16`` and ``dp_swap_lead60``
cases play the part of nsy_eq. The source exchanges its streams 48 beats
after each map request that changes the exchange and marks that beat on
``cpe_fsy_exchange``, whatever ``map_lead`` holds. The two lead cases also
require every framed payload symbol of the unit on both streams to carry the
transmitted signs. The ``pilot_realign`` cases must show exactly one
``realign`` mark, and ``pilot_fade_no_shift``, the same fade without a lost
symbol, none. The turn cases turn the source from 16 beats after a fade at
pilot spacing 64, between the second and the third pilot of the alignment
check. ``pilot_half_turn_bpsk`` (a lost symbol and a half turn) and
``pilot_quarter_turn_qpsk`` (a repeated symbol and a quarter turn) must
show one ``realign`` mark, and ``pilot_turn_no_shift_qpsk`` (three quarter
turns and the timing kept) none.

``test-carrier`` runs nsy_cfe and nsy_cpe back to back, ``cmp-front`` chains
nsy_ain to nsy_eq on the channel emulator, and ``test-env`` checks the
emulator. The proofs of ``make formal`` are described below.

``test-tr-gate`` drives the slip gate of nsy_tr alone with random slot counts,
deferral bursts and flushes, and compares every survivor, marker, slip flag
and ``slip_count`` after every beat with the gate pseudocode of the nsy_tr
chapter. It reaches armed beats whose drop point falls exactly on the end of
the beat, which the full-unit testbench does not.

The ``nsy_fsy`` and ``nsy_llr`` testbenches carry a cycle watchdog that
ends the run with a failed check after 400,000 and 250,000 clock cycles.
A normal run takes 115,794 and 59,110 cycles, and ``+watchdog=<cycles>``
changes the limit. Each watchdog was seen to fire on a copy of its
testbench that waits forever after reset: the run printed the watchdog line
and a closing line with one failure, which ``run_mutants.py`` counts as a
kill.

``make mutants`` applies each deliberate test bug of ``dv/mutants/mutants.tsv``
to a copy of the RTL and runs the tests listed for it (see
``dv/mutants/README.rst``). A mutant is killed only by a failed check counted
on the closing line of a test or by a failed assertion or ``$stop`` that the
simulator prints. Other log text, a build error, a crash and a time-out do not
kill. Before any mutant runs, the same rule is applied to each of the tests on
the unmodified RTL, and ``make mutants`` fails if it would score a kill there.
A listed known failure kills only by a failure that its entry in
``dv/known_failing.txt`` does not expect (see Known failures). Mutants proved
equivalent by ``make prove-mutants`` (outside CI) or waived are not run.
Survivors that still need a new test or a proof are listed in
``dv/known_failing.txt`` and ``doc/known_issues.rst``.

Formal proofs
-------------

``make formal`` proves the three properties that the correctness of the
chain rests on, with SymbiYosys and the ``smtbmc yices`` engine. Each proof
is a k-induction, so it holds in every reachable state and not only up to its
depth. A proof passes only when SymbiYosys reports it proved, and a failed or
undecided induction fails the target. The harnesses read the RTL with
``read_slang`` and leave every input of the proved module free apart from the
assumptions in the table. Helper assertions that make a property inductive
are proved together with it.

.. list-table::
   :header-rows: 1
   :widths: 14 24 44 8 10

   * - Property
     - Module and harness
     - Assumptions and checks
     - Depth
     - Target
   * - Repacker loses, duplicates or reorders no symbol
     - ``nsy_tr_repack`` at 4 samples per clock (``LANES`` = 4, 8-bit
       words), ``dv/tr/repack_formal.sv``
     - Every input word carries its sequence number. ``in_count`` is at most
       5 and the fill after a beat at most 12, which the slip gate
       guarantees (bounded proof of 40 clocks in ``make formal-tr``). Every
       output word is the next in sequence, the fill equals the words in
       minus the words out, and ``full`` follows the high-water mark.
     - 8
     - ``formal-repack``
   * - Flywheel advances once per frame length with or without signal
     - ``nsy_fsy_fly`` with ``nsy_fsy_win`` and ``nsy_fsy_pil``,
       ``dv/formal/fsy_fly_formal.sv``
     - Every candidate, detection, fade, slip and symbol input is free, so
       any signal or none is covered. ``frame_len`` is any value from 1,024
       to 262,144 and changes only under flush, as a mode register.
       ``verify_win``, a tunable, is free in every clock. Steps come only
       with beats. The frame length is not reduced. Outside search
       P and the frame number must equal a reference that adds 8 symbols per
       step, 8 more for a slip and the position step Δ, and wraps once at F
       with one new frame number. Every frame start must report the next
       frame number, none may be skipped, and a beat that holds symbol 0
       must raise one at lane F - P.
     - 6
     - ``formal-fsy``
   * - Unwrapped phase moves less than π/M between beats except at a
       flagged slip
     - ``nsy_cpe_unwrap``, ``dv/formal/cpe_unwrap_formal.sv``, one task for
       M = 2 and one for M = 4
     - The angles of all 16 lanes and the fade flag of every beat are free,
       and the angle and phase ages are those of ``nsy_cpe`` (27 and 29
       beats). From the 33rd beat after reset or flush, ``unwrap_last`` of
       each stream must move by less than 2^15/M from the previous beat
       unless ``unwrap_slip`` of that stream is set.
     - 4
     - ``formal-cpe``
   * - Slip gate ahead of the repacker
     - ``nsy_tr_gate`` with ``nsy_tr_repack``, ``dv/tr/gate_formal.sv``
     - Bounded model check, not part of ``make formal``.
     - 40 clocks
     - ``formal-tr``

``make formal`` took 16 s, 60 s and 11 s in three runs on an 8-core machine
shared with synthesis and layout runs (load about 20, 30 and 15). That is short enough
for CI, so ``.ci/run`` runs it after ``make test``.

Each harness was run against faults planted in copies of the RTL, and the
proof failed for every one: a slip threshold of ``> 16384`` in
``nsy_cpe_unwrap``, and in ``nsy_fsy_fly`` a wrap on ``rem_trial < 0``, a
frame start on ``rem_q <= 6``, a start lane one too low and a position
advance of one more symbol in a fade.

The same properties run as concurrent assertions in the bound checkers, in
the unit tests and in every top-level test: ``a_repack_order`` and
``a_repack_fill`` of ``nsy_tr_chk`` (``test-tr``), ``a_frame_count``,
``a_start_once``, ``a_start_at_boundary`` and ``a_start_not_missed`` of
``nsy_fsy_chk`` (``test-fsy``, ``test-cpe-fsy``), and ``a_unwrap_move_0``
and ``a_unwrap_move_1`` of ``nsy_cpe_chk`` (``test-cpe``, ``test-carrier``,
``test-cpe-fsy``). ``test-fsy`` with a start lane one too low fails on
``a_start_at_boundary``.

Coverage
--------

``make cover`` runs ``dv/cover/run_cover.py``, which builds and runs every
target of ``make test-list`` again in ``build/cover``, two at a time. A
wrapper of ``verilator`` in ``dv/cover/bin``, placed first on the path, adds
line, toggle and user coverage to every build, and binds a small module into
the top module whose ``final`` block writes the counts of each model to a
file of its own, because some testbenches build several models in one run.
The writer takes the context of its own model through the DPI scope and
clears the points once written, because a deleted model leaves its points
registered with freed counters behind.
The cover points of a unit are in ``dv/checkers/nsy_<unit>_cov.sv``. The
wrapper adds them to every build that contains the unit's checker, and the
top-level build takes them with the other checkers.

The top-level harness is built once, before any top-level test starts,
because two tests that start together would each build it again. It has line,
branch and user coverage, and its C++ is compiled at ``-O0``: at ``-O1`` the
coverage counters made one generated file take more than 30 minutes, and the
build had not finished after 44. Toggle coverage is taken from the unit
tests and the model comparisons only. ``--top-toggle`` of the script asks for
toggle coverage of the top-level build too, which was not run.

Functions that Verilator evaluates or folds at elaboration are counted as
lines that no simulation can execute. They are listed in ``dv/cover/exclude.txt`` with
their reasons. The script finds each one in the current RTL and writes a
``coverage_off`` line for its range into ``build/cover/exclude.vlt``, which
the wrapper passes ahead of the sources, so the RTL itself is not changed.
The summary leaves the same ranges out of data written before a function was
listed.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Reason
   * - ``cfg_word`` of ``nsy_csr.sv``
     - Called only with the index of an unrolled loop or in a localparam.
   * - ``sts_addr`` of ``nsy_csr.sv``
     - Called only with the index of an unrolled loop.
   * - ``sine_rows`` of ``nsy_sincos.sv``, ``recip_table`` of
       ``nsy_llr_est.sv``
     - Called only for a localparam, so their loops never run in simulation.
   * - ``rail_value`` of ``nsy_llr_calc.sv``
     - Called only with the rail index of an unrolled loop, so each call
       folds to one of its case items.

The two functions hold 97 line points of ``nsy_csr``. In ``test-csr`` 95 of
them were never hit, which left the unit at 157 of 253 points (62.1 %), and
with the exclusion ``test-csr`` covers 155 of 156.

The data are merged with ``verilator_coverage``, which also writes annotated
sources to ``build/cover/annotated``, and ``build/cover/report.txt`` gives per
unit the covered line and branch points and toggle points (a point counts
once, however many instances hit it), the exclusions, the count of every
cover point, the targets that failed or wrote no data, and every uncovered
line or branch. A target without coverage data is listed, does not count and
makes ``make cover`` fail.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 28 22 50

   * - Points
     - Bound into
     - Hit when
   * - ``c_alpha_near_zero``, ``c_alpha_near_one``
     - ``nsy_pol_est``
     - The power of one polarization is below 1/17 of the other's
       (``alpha_new_q`` against ``beta_new_q``).
   * - ``c_nco_two_wraps``
     - ``nsy_ddc``
     - The front NCO phase passes zero at least twice within one beat of 16
       converter samples.
   * - ``c_decimation_change_in_traffic``
     - ``nsy_ddc``
     - The decimation changes with converter beats in the eight clocks
       before.
   * - ``c_doppler_through_zero``
     - ``nsy_cfe``
     - The frequency of the derotator changes sign in the tracking gear with
       a nonzero rate.
   * - ``c_slip_in_fade``
     - ``nsy_fsy_fly``
     - The first preamble hit after a fade hands over a nonzero quadrant.
   * - ``c_state_idle`` to ``c_state_holdover``, ``c_idle_agc`` to
       ``c_holdover_track``, ``c_restart_agc`` to ``c_restart_holdover``,
       ``c_restart_retune`` to ``c_restart_timeout``
     - ``nsy_sup_seq``
     - Every sequencer state, every transition of the sequencer table, a
       restart from every state but ``SUP_IDLE``, and every restart cause.
   * - ``c_fifo_full_drop``, ``c_drop_counted``
     - ``nsy_llr_ring``
     - A codeword is dropped because the FIFO filled before its last beat,
       and the drop count rises.
   * - ``c_read_cfg`` to ``c_write_taps``, ``c_error_unmapped_read`` to
       ``c_error_taps_pending``
     - ``nsy_csr``
     - Every outcome of an APB transfer: a read or write of each register
       class and every cause of ``pslverr``.

CI run
------

``bash .ci/run`` starts ``make lint``, ``make elab`` and ``make formal`` in
the background, each with its log in ``build/ci``, because each of the three
keeps about one processor busy. ``make test`` runs beside them, and
``make mutants`` starts as soon as ``make test`` ends, without waiting for the
three, because the builds of a mutant take the objects of its unit from the
compiler cache that ``make test`` filled. The script prints the log, the wall
time and the processor time of every stage and the hit rate of the compiler
cache over the mutant builds. It fails if any stage fails.

``make test`` is run by ``dv/scripts/run_tests.py``. A build that several
targets share is named in ``SHARED_BUILDS`` as ``build-target=pattern``. Each
shared build starts before any other target, and the targets that match its
pattern start when it is done. When a shared build fails, its targets fail
without running.

.. list-table:: Shared builds
   :header-rows: 1
   :widths: 30 70

   * - Build target
     - Targets
   * - ``top-build``
     - every ``test-top-*`` target
   * - ``cmp-fsy-build``
     - ``cmp-fsy`` and ``cmp-fsy-slip-trust``
   * - ``fsy-build``
     - ``test-fsy`` and ``test-fsy-half-turn``
   * - ``cfe-latency-build``
     - ``test-cfe-latency`` and ``test-cfe-rate-latency``

The other targets start in decreasing order of their processor time in
``dv/scripts/test_times.txt``, so that the long unit builds start first and
the short top-level runs fill the end. A target that the file does not list
starts before those that it lists. Every run prints the wall and processor
time of each target and writes ``build/test_times.txt``, and the committed
file is a copy of that file from a run of every target. ``make mutants``
starts the mutants that took longest first, by their processor time in
``dv/mutants/mutant_times.txt``, a copy of the ``build/mutant_times.txt`` that
every run of ``make mutants`` writes. A mutant that the file does not list is
weighed by the processor time of its tests in ``dv/scripts/test_times.txt``.

A top-level test is added to ``dv/top/unit.mk`` in one line, with its name
and the arguments of the harness::

   $(eval $(call nsy_top_test,fade-pilot,fade-pilot 3))

The C++ of each build is compiled at the lowest level that keeps its run
short. The generated code that runs once (the ``__Slow`` files) is compiled
at ``-O0`` everywhere.

.. list-table:: C++ optimization of the builds
   :header-rows: 1
   :widths: 38 18 44

   * - Builds
     - Level
     - Reason
   * - top-level harness, model comparisons but ``cmp-front``, ``test-eq``,
       ``test-tr``, ``test-tr-gate``
     - ``-O1``
     - runs of up to about 20 s at this level, which ``-O0`` would lengthen
   * - the other Verilator testbenches and ``cmp-front``
     - ``-O0``
     - runs of at most about 20 s even at this level, so the build dominates

Verilator's DFG optimizer is turned off (``UNIT_VFLAGS``, which is
``-fno-dfg``) in the unit testbenches and the unit model comparisons, which
are the builds that ``make mutants`` repeats. The optimizer declares its
temporaries in the root header of the model and numbers them anew when the
logic changes. Every file of the model includes that header, so with the
optimizer on, a one-line mutant missed the compiler cache in nearly every
file. ``cmp-front``, ``cmp-beats`` and the top-level harness keep the
optimizer, because no mutant runs them. The runs below show no clear change
of the compile time either way (``cmp-front`` 190 s with the optimizer and
214 s without it, ``test-llr`` 103 s with it and 96 s to 100 s without it).

The top-level harness is verilated in ``JOBS`` parts so that its compilation
spreads over the processors.

The stage times below were taken on the 8 cores while layout and synthesis
runs and other test builds ran beside them (load average 15 to 39), so the
wall times mean little. The processor time of every target and every mutant
was taken from each run, and the wall time on 8 idle cores was computed from
it by sharing the processors among the running jobs in the start order of
``make test`` and ``make mutants``. The computation lets the top-level build
use 8 processors after 40 s of verilation, the model comparisons, the shared
builds and ``test-tr`` 2 to 4 after 10 s, and every other job one processor.
Processor times grow when the machine is loaded (the top-level build took
316 s in one run and 391 s in another), so the computed figures lean high.

.. list-table:: Stage times
   :header-rows: 1
   :widths: 22 26 26 26

   * - Stage
     - Before, processor time
     - After, processor time (``bash .ci/run`` on 9f1d909)
     - After, computed for 8 idle cores
   * - ``make lint``, ``make elab``, ``make formal``
     - 53 s and 185 s, each target run alone
     - 45 s, 166 s and 16 s (295 s, 538 s and 98 s of wall time)
     - hidden behind ``make test``
   * - ``make test``, 86 targets
     - 2,469 s at ``JOBS=2`` on bd12ecd, of which the top-level build
       351 s. ``cmp-front``, ``test-tr``, ``test-llr``, ``test-sup``,
       ``cmp-cfe`` and ``cmp-ain`` were measured again in a run of their own,
       because a stopped earlier run had filled the cache for the first three
       and the other three had picked up the changed flags
     - 2,313 s, of which the top-level build 316 s
     - 318 s with the three stages above beside it
   * - ``make mutants``, 36 mutants
     - M03 alone 88 s, 4 of its 33 compiles hit the cache. The whole table
       took 323 s of wall time at 8 jobs in the last release run
     - 1,203 s in the test builds and runs, 664 of 918 compiles hit
     - 168 s after ``make test``
   * - ``bash .ci/run``
     - 12 min 23 s measured in the last release run
     - exit 0 in 17 min 24 s of wall time, 28 s of it the Python setup,
       3,841 processor seconds in all
     - 486 s and the setup, about 8.6 minutes

An earlier run of the new structure, before the model comparisons outside
the mutant table got their optimizer back and before the mutants were ordered
by their own times, took 21 min 37 s on the loaded machine with 2,687 s of
processor time in ``make test`` and 1,427 s in ``make mutants``, which computes
to 607 s and the setup. No run was made on 8 idle cores.

Known failures
~~~~~~~~~~~~~~

``run_tests.py`` scores each target from its log. An unlisted target passes
when make exits with status 0 and its closing line (``<n> passed, <m>
failed``) counts no failed check and at least one passed check. A target
listed in ``dv/known_failing.txt`` may fail only in the way its entry
states. An entry starts in the first column with the target and the reason
it is a known issue, as ``doc/known_issues.rst`` gives it. Each line indented
below it is a FAIL line that the target is expected to print, copied from a
log with the figures of the run written as ``*``, which stands for any
text::

   test-top-fade-shift a fade that moves the timing by one symbol ...
     FAIL: fade 1: from the decisions due after it: BER * (* errors, * zero LLRs in *), bound 1e-02
     FAIL: fade 2: from the decisions due after it: BER * (* errors, * zero LLRs in *), bound 1e-02

A listed target is reported as ``KNOWN`` when all of these hold:

- its log holds its closing line and make reports the failure exit of the
  testbench (``Error 1``),
- every line of the log that starts with ``FAIL`` matches a line of its
  entry,
- the closing line counts no more failed checks than the log has FAIL
  lines, so that no check failed without a line,
- the simulator printed no failed assertion and no ``$stop`` other than the
  one that follows the testbench's own ``$fatal``.

Any other failure of a listed target fails ``make test``, and so do a crash,
a log without a closing line and the wall-clock limit of 1,200 s. A listed
target that passes is reported as ``PASS`` with a note, so that its entry can
be removed. A target entry without an expected line, an indented line that
does not start with ``FAIL`` and a target listed twice stop the run with an
error. Surviving mutants are listed as ``mutant-<id>`` with a reason and no
FAIL lines.

Results
-------

The first table gives the figures of this release. ``make lint``, ``make
elab``, ``make test`` and ``make formal`` come from ``bash .ci/run`` on
revision 190f34a in a clean clone with an empty home folder, the scoring
of the known failures from runs on revision 9e97994, whose RTL and
testbenches are those of 1033085, ``make mutants`` and ``make
prove-mutants`` from runs on revision d7aa857, which holds the registered
flush, the reload mark of ``nsy_cpe`` and ``nsy_fsy`` and the ``nsy_ain``,
``nsy_llr``, ``nsy_sup`` and ``nsy_csr`` changes made after 1033085, and
the acceptance figures from ``make accept`` with one part at a time. The
acceptance rows give the figures of revision bd12ecd, whose RTL differs from
that of the release only in ``nsy_fsy`` (the pilot alignment check in two
parts and the flywheel registers of dac6eba), and name the revision of every
earlier figure that they keep. ``ACCEPT_ONLY=fade`` and ``ACCEPT_ONLY=dp-qpsk``
were run again on 5a9eb00, which holds both ``nsy_fsy`` changes, with the
same figures. Rows that name revision 79da5fa were run on its RTL. The fade
part run alone and the DD start clocks of the ``ber`` mode come from
acceptance script and harness changes made after that revision, which leave
the RTL unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make lint``, ``make elab``
     - Pass, with every RTL file as ``verible-verilog-format`` writes it
       (220 s and 406 s beside ``make test``).
   * - ``make test``
     - 89 targets. 85 pass and 4 fail, each listed as a known issue, with no
       unlisted failure: ``test-top-fade-shift``, ``test-top-fade-shift-qpsk``,
       ``test-top-fade-doppler-steep`` and ``test-top-range-dec64``.
       ``test-fsy-half-turn`` passes. 538 s at 8 jobs. The whole target
       was not run again after the known failures got their expected FAIL
       lines. On revision 9e97994 the four listed targets, run alone through
       ``dv/scripts/run_tests.py``, are reported ``KNOWN``, each failing
       only checks of its entry: ``test-top-fade-doppler-steep`` 2 of 29,
       ``test-top-range-dec64`` 2 of 19, ``test-top-fade-shift`` 2 of 38
       and ``test-top-fade-shift-qpsk`` 3 of 38. The 22 unit tests and model
       comparisons that the mutant table names pass there (685 processor
       seconds at 2 jobs).
   * - ``make formal``
     - Passes. Repacker at k-induction depth 8, flywheel at depth 6, unwrap
       for M = 2 and M = 4 at depth 4, 65 s beside ``make test``.
   * - ``make mutants``
     - 53 rows. On revision d7aa857, 39 run and 39 killed, 331 s at 3 jobs
       without logs of ``make test``, so the 22 tests of the table first ran
       on the unmodified RTL, where none scored a kill. 31 kills are failed
       checks on a closing line (7 of them with a failed assertion as well)
       and 8 failed assertions of a bound checker alone. M22 left the table
       with its line, and M08 follows its line to the registered flush. M04,
       M17, M19, M25, M26, M31, M33, M43, M45, M51, M53, M56 and M57 are
       proved equivalent and not run, and M54 is waived (see
       ``dv/mutants/README.rst``). Of the ten rows drawn with reset lines in
       the pool, M48, M49, M50, M52 and M55 are killed, M51, M53, M56 and
       M57 are proved equivalent and M54 is waived. M39 selects
       the drift sum less F where the upward fold of the flywheel selects
       the sum plus F, its meaning before the flywheel registers of dac6eba,
       and M38 moved with the alignment check.
   * - ``make prove-mutants``
     - All 13 proofs of ``dv/mutants/equivalent.txt`` pass. M25, M31, M33,
       M45, M51 and M56 were run on revision d7aa857 (620 s, the longest M33
       with 206 s, M45 with 156 s and M56 with 132 s). The other seven were
       run on 29d5d01 and 9c4ac14, whose modules and guarantee proofs for
       them are those of d7aa857 (M26 the longest with 182 s). M25 needed a new
       environment, because the prefix of ``nsy_cpe`` now sees the first
       flush in the second clock after reset (see ``dv/mutants/README.rst``).
   * - ``bash .ci/run``
     - Exit 0 in 13 min 23 s on 8 cores, with a layout run at raised
       priority, three unit syntheses and a netlist simulation beside it.
       Revision 71c1504, without the netlist bench changes of ``test-csr``,
       passed in 15 min 42 s under a heavier load. The ten-minute aim rests
       on the computation of the CI section.
   * - ``make accept ACCEPT_ONLY=sp-bpsk``
     - On revision bd12ecd with the reset ``EQ`` (DD-LMS tracking), the
       RTL BER is 1.62·10^-3 at 6.5 dB, 1.01·10^-3 at 7.0 dB and
       5.30·10^-4 at 7.5 dB, over 116, 113 and 110.5 errors. Es/N0 at
       10^-3 is 7.01 dB, a loss of 0.22 dB against the 1.0 dB target: met.
       These points are those of the SP-BPSK sweep that ``make accept
       ACCEPT_ONLY=fade`` runs first with the grid and limits of this part.
       Before the start taps of nsy_eq, on revision 79da5fa, the RTL gave
       7.23 dB (0.44 dB), at 1.30·10^-3 (7.0 dB, 111 errors) and
       7.40·10^-4 (7.5 dB, 118 errors).
   * - ``make accept ACCEPT_ONLY=sp-bpsk ACCEPT_EQ=cma``
     - On revision bd12ecd, with ``EQ`` 0x00070005 written and read back,
       the RTL BER is 1.66·10^-3 at 6.5 dB and 9.90·10^-4 at 7.0 dB, over
       115 and 111.5 errors. Es/N0 at 10^-3 is 6.99 dB, a loss of 0.20 dB
       against the 1.0 dB target: met. The floating-point chain gives
       1.91·10^-3, 1.06·10^-3 and 5.73·10^-4 at 6.5, 7.0 and 7.5 dB over
       354,240 bits each, 7.05 dB at 10^-3 and a loss of 0.26 dB. Exit 0
       in 99 s.
   * - ``make accept ACCEPT_ONLY=dp-qpsk``
     - On revision bd12ecd the RTL BER is 1.77·10^-3 at 10 dB and
       9.86·10^-4 at 10.5 dB, over 112.5 and 106.5 errors. Es/N0 at 10^-3
       is 10.49 dB, a loss of 0.69 dB against the 1.5 dB target: met, exit
       0 in 12 s. Before the start taps of nsy_eq, on revision 79da5fa, the
       RTL gave 2.83·10^-3 at 10 dB, 1.53·10^-3 at 10.5 dB and
       9.68·10^-4 at 11 dB, 10.96 dB at 10^-3 and a loss of 1.16 dB.
   * - ``make accept ACCEPT_ONLY=fade``
     - On revision bd12ecd with the BER 10^-3 point measured in the same
       run (7.01 dB), 10 dB fades from Es/N0 10.01 dB. 20 µs: recovered
       after 512 symbols, BER 0 over 12,288 LLRs from 8,256 symbols after the
       fade. 200 µs: 512 symbols, BER 8.1·10^-5 over 12,289 LLRs. No
       misframed codeword and no numbering error: met, exit 0 in 76 s. On
       revision 79da5fa, from 10.23 dB, the fades gave the same recovery
       and BER figures.
   * - ``make accept-budget``
     - On revision 79da5fa, the table under Loss budget. Every row is
       bracketed, and the target exits with an error because five DP-QPSK
       points of the ``ddc``, ``interpolator`` and ``carrier`` rows have no
       model codeword for some delivered codewords (known issues).
   * - ``make accept ACCEPT_ONLY=acquire``
     - On revision bd12ecd acceptance 3 meets the limit in 36 of 36 corner
       runs (10,618 to 34,464 symbols, the acceptance 3 table below). The
       2 x 300 kHz run of ``test-top-range-acquire`` that follows meets the
       limit at the seven points from 3.6 GBaud to 200 MBaud and misses
       60 MBaud and 28.125 MBaud as the known issues state, so the target
       exits with an error (625 s).
   * - ``make accept``, every part
     - On revision 79da5fa acceptances 1 and 2 give the figures of that
       revision in the rows above (5 passed, no miss), and acceptance 3
       meets the limit in 36 of 36 corner runs (10,618 to 35,472 symbols).
       The 2 x 300 kHz run of ``test-top-range-acquire`` that follows misses
       60 MBaud and 28.125 MBaud as the known issues state, so the target
       exits with an error. Not run with every part at once on bd12ecd.
   * - ``make test-top-fade-slow``, ``make test-top-fade-long``
     - ``test-top-fade-slow`` passes 24 checks on bd12ecd.
       ``test-top-fade-long`` passes 29 checks on 5a9eb00.
   * - ``make test-csr-netlist``
     - On the netlist of ``make synth DESIGN=nsy_csr`` (19,860 cells),
       the Verilator run passes 90,281 checks on each of seeds 1 to 3. The
       Icarus run of the bench before its tap request records were moved
       into the clock-counting process passed 90,318 checks and failed 28,
       every one a check of the clock in which a tap window ``write``,
       ``snap`` or ``load`` request came, because Icarus ran the recording
       process after the clock count had moved on (41 minutes). With the
       records moved, a local Icarus run with the capture cases taken out
       passes 6,685 checks, the tap window cases among them. On 7f340ba,
       whose nsy_csr RTL is that of bd12ecd, the whole target passes with
       the netlist of bd12ecd: 90,281 checks on each Verilator seed and
       90,346 in Icarus from X with none failed (2,363 s in all).
   * - Not run on this revision
     - ``make accept`` with every part at once, ``make accept-budget``,
       ``make cover`` as a whole (the unit tests and model comparisons were
       run with coverage on 9e1d651, see Coverage), and the range tests outside CI other than
       ``test-top-range-acquire`` (on bd12ecd). ``make synth`` and ``make
       pnr`` are given with their revisions in the implementation chapter.

The rows below were recorded while the changes of this release were made,
each on the revision it names, and are kept for their figures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make test``
     - 69 targets. 60 pass and 9 fail, each listed as a known issue, with no
       unlisted failure.
   * - Unit tests and model comparisons
     - Every unit test and every model comparison passes, among them
       ``cmp-tr`` (47 checks, with the gear steps and, on the revision with
       the anti-alias filter, the filter), ``test-tr`` (13 cases, among them
       the filter case) and ``cmp-llr`` (84) and ``test-llr`` (52 checks,
       with the flush inside a leftover) on that revision, ``cmp-cfe`` (40, with the
       one-beat differential and the window length taken per window),
       ``cmp-cpe`` (79, with the per-lane stream state and the window length
       taken per beat), ``cmp-eq`` (217, with the exchange mark),
       ``cmp-fsy`` (161), ``cmp-csr`` (31, with the symbol capture tap and the
       hold at a reserved tap), ``cmp-front`` (12), ``test-sup`` (35,145,
       with the handover and the DD-LMS start), ``test-csr`` (89,073) and
       ``test-tr-gate`` (9,333,237).
   * - Top-level tests in CI
     - Run one by one from the top binary with the anti-alias filter of
       ``nsy_tr`` and the leftover rule of ``nsy_llr``. Pass, with every unit
       model comparison: ``test-top-reset``, ``test-top-chain`` (no wrong
       decision in 67,072 in SUP_TRACK), the fade tests ``test-top-fade``,
       ``-fade-pilot`` and ``test-top-slip-in-fade``, the phase jumps
       ``test-top-jump-bpsk-pi``, ``-jump-qpsk-pi`` and
       ``-jump-qpsk-half-pi``, ``test-top-dp-bpsk``, ``test-top-dp-swap``,
       ``test-top-dp-offset``, ``test-top-sweep-alias``,
       ``test-top-alpha-x`` and ``-alpha-y``, ``test-top-doppler``,
       ``test-top-noisy-pilot``, ``test-top-pilots-off``, ``-16`` and
       ``-4096``, ``test-top-registers``, ``test-top-tunables``,
       ``test-top-stall``, ``test-top-taps``, ``test-top-capture``,
       ``test-top-capture-symbols``, the stamp tests ``test-top-stamp-d1``,
       ``-stamp-d64-narrow``, ``test-top-range-stamps-d1`` and ``-d64``, and
       the slip-gate tests ``test-top-range-slip-fast`` and ``-slip-slow``.
       Fail, listed as known issues: ``test-top-chain`` (one decision error
       in 67,105), ``test-top-sweep-alias``, ``test-top-dp-swap`` and
       ``-dp-offset`` (QPSK errors shortly after lock),
       ``test-top-fade-doppler-steep``, ``test-top-range-wrap`` (5 of 2,293),
       ``test-top-range-retune`` (1 of 12,086), ``test-top-range-dec64`` and
       ``test-top-stamp-d64`` (laser phase noise at 28.125 MBaud).
   * - nsy_sup model and the new checks, each target run alone with
       ``make <target>`` after the ``.ci/run`` figures above, which do not
       include ``cmp-sup`` and ``cmp-fsy-slip-trust``
     - ``cmp-sup`` passes its 11 cases, every output of nsy_sup equal to
       the model in every clock (60,000 to 200,000 clocks per case). The
       handover holds ended 253 to 257 ticks after confirmation with tick
       gaps and at 256 ticks without. ``cmp-cfe`` passes 52 checks with
       the four ``estimator_*`` cases (75 to 97 beats with a slip and 670
       to 800 after an excluded beat with zero one-beat products, 235 to
       251 windows on the fine angle). ``cmp-fsy`` passes 161 checks.
       ``cmp-fsy-slip-trust`` passes 11 checks, with 124 drops, 69 of
       them over a pilot, and all 513 pilot reports carrying the
       transmitted sign. ``test-sup`` passes 35,139 checks.
       The nsy_sup comparison of the chain bench passes in every test run
       on it: ``test-top-chain`` (40,064 clocks, through the reset in
       traffic), ``test-top-fade``, ``-fade-pilot``, ``-slip-in-fade``,
       ``-nco-handover`` (113 loads in SUP_TRACK), ``-doppler``,
       ``-tunables``, ``-stall``, ``-taps``, ``-dp-qpsk``, ``-dp-bpsk``,
       ``-dp-bpsk-mixed``, the three phase jumps, ``-alpha-x``, ``-alpha-y``,
       the three pilot tests, ``-noisy-pilot``, ``-capture``,
       ``-capture-symbols``, ``-stamp-d1``, ``-stamp-d64-narrow`` and
       ``-stamp-d64`` (273,078 clocks, through its loss of lock). These
       pass, except ``test-top-chain``, ``-sweep-alias``, ``-dp-swap``,
       ``-dp-offset``, ``-fade-doppler`` and ``-stamp-d64``, which fail
       only on their listed known issues with the figures stated there.
       ``test-top-taps`` finds the tracking snapshot equal to the nsy_eq
       model's in all 28 entries. ``test-top-range-slip-fast`` names 4
       drops by their nsy_fsy beat, 3 with every delivered dropped symbol
       erased and one whose symbols were all on positions without LLRs.
       ``test-top-range-slip-slow`` and ``test-top-range-stamps-d1`` pass.
       With the relock count of the model broken in a copy,
       ``test-top-fade`` failed on ``sts.relock_count`` at clock 14,732.
       ``-stamp-d64-narrow``, ``test-top-range-stamps-d1`` and ``-d64``,
       ``test-top-range-wrap`` (none of 2,296), ``test-top-range-retune``
       (none of 13,304, with the retune inside a leftover) and the slip-gate
       tests ``test-top-range-slip-fast`` and ``-slip-slow``. Fail, listed
       as known issues: ``test-top-dp-qpsk`` (QPSK errors shortly after
       lock), ``test-top-dp-bpsk-mixed`` and ``test-top-nco-handover``
       (acquisition of the test's seed), ``test-top-fade-doppler``,
       ``test-top-range-dec64`` and ``test-top-stamp-d64`` (laser phase
       noise at 28.125 MBaud). The whole ``make test`` was not run on this
       revision.
   * - Top-level tests outside CI
     - With the anti-alias filter ``test-top-range-dec2``, ``-dec4``,
       ``-dec16-narrow``, ``-dec32-narrow`` and ``-dec64-narrow`` pass (no
       wrong decision in SUP_TRACK), and the acceptance 3 run of ``make
       accept ACCEPT_ONLY=acquire`` meets every point.
       ``test-top-range-dec8`` has 19 wrong decisions of 2,560 in SUP_TRACK
       with and without the filter (the latter from a build of the previous
       revision). The other
       decimation tests, ``test-top-range-doppler``,
       ``test-top-range-acquire``, ``test-top-fade-slow`` and
       ``test-top-fade-long`` fail as the known issues state.
   * - ``make mutants``
     - 32 rows. In the last run of the whole table (28 rows) the 22 that run
       were killed, and M04, M17, M19, M25, M26 and M31 are proved
       equivalent (``make prove-mutants``), so they are not run. None is
       waived. The table took 202 s at 8 jobs with the compiler cache that
       ``make test`` filled. The four rows drawn since for ``nsy_ain`` and
       ``nsy_pol`` were run alone with ``python3 dv/mutants/run_mutants.py
       --build build/mutants --jobs 1 M32 M33 M34 M35`` (569 s): M32, M34
       and M35 are killed by ``test-ain`` and ``test-pol``. M33 survived
       ``test-ain`` and ``cmp-ain``. Its loop also writes a 17th sample of a
       16-sample array, a write that SystemVerilog ignores, and it is proved
       equivalent by the ``miter`` method at depth 1 (786 s, of which 174 s
       in SymbiYosys, with all 234 flops of ``nsy_ain`` merged). The
       ``equiv`` method did not finish within its 1,800 s limit.
   * - ``make mutants``, compiler cache
     - Single mutants, one job each, on a machine shared with synthesis runs
       (load about 19), with the cache filled first by the unit test as in
       ``.ci/run``. M20 (``nsy_sup``) took 11 s after ``make test-sup``
       (14 of its 15 compiles hit) and 59 s without the cache. M13
       (``nsy_llr``) took 129 s after ``make test-llr`` (28 of 47 compiles
       hit) and 287 s without the cache. A cache filled by another mutant
       helps less, because that mutant changes the root header too: M20
       took 48 s after M01 (3 of 15 hits) against 130 s without the cache in
       an earlier, more loaded run. Every mutant was killed in every run.
   * - ``prove-mutants`` (outside CI)
     - M33 was proved alone (``python3 dv/mutants/prove_equivalent.py
       M33``), see above. The other proofs passed on the previous revision,
       with every mutant of ``dv/mutants/equivalent.txt`` of that revision
       proved on a machine shared with synthesis runs: M04 (``equiv``, 132 s), M17 (48 s), M19 (6 s), M25
       (60 s with its two guarantee proofs), M26 (219 s) and M31 (9 s), the
       last five with the ``miter`` method. The same proofs fail for M02 in
       ``nsy_tr_gate`` and M10 in ``nsy_llr``, which tests kill, for M25
       without its assumptions and for M19 with only two clocks assumed after
       a clear. A guarantee of five clocks without a sweep after SUP_IDLE is
       not proved in ``nsy_sup``.
   * - ``make formal``
     - Passes. The repacker is proved at depth 8, the flywheel at depth 6 and
       the unwrap for M = 2 and M = 4 at depth 4, in 11 s to 60 s on the
       build machine.
   * - Checker changes of this revision
     - The flywheel assertions of ``nsy_fsy_chk``, the cover-point modules of
       ``dv/checkers`` and the watchdogs were run in ``make test-fsy`` and in
       the ``make cover`` builds of the unit tests above, and in
       ``make test-top-range-slip-fast``, ``test-top-fade-pilot``,
       ``test-top-slip-in-fade``, ``test-top-registers`` and
       ``test-top-stall``, which pass, and in ``test-top-chain`` and
       ``test-top-range-retune``, which fail only on the one decision error
       of their known issues, with no assertion. The other top-level tests
       were not run again with them.
   * - ``make cover`` (outside CI)
     - Every target of ``make test`` ran with coverage and wrote data, in
       four parts of ``dv/cover/run_cover.py`` merged with
       ``--summary-only`` (see the coverage table below). The top-level
       build with line coverage at ``-O0`` took 228 s on four jobs of the
       build machine. The unit part took 42 minutes and the top-level part
       about 50, side by side on up to twelve jobs. The five
       top-level tests of the known issues failed as in ``make test``, every
       other target passed. Toggle coverage of the top-level build was not
       tried again.
   * - ``make accept`` (full, all parts)
     - Acceptance 1: SP-BPSK meets the loss target with CMA equalizer
       tracking in the RTL and in the floating-point chain (table below).
       DP-QPSK gave 1.89 dB before the equalizer settle wait of
       ``SUP_FRAME`` (missed); see ``make accept ACCEPT_ONLY=dp-qpsk`` below
       for the figure with it. Acceptance 2, 10 dB fades
       from Es/N0 10.70 dB (3 dB above the RTL's BER 10^-3 point measured in
       the same run): the 20 µs fade recovers after 512 symbols with a BER of
       8.1·10^-5 and the 200 µs fade after 512 symbols with 1.6·10^-4, both
       from 8,256 symbols after the fade, no misframed codeword and no
       numbering error: met. Acceptance 3: table below.
   * - ``make accept ACCEPT_ONLY=dp-qpsk``
     - With the equalizer settle wait of ``SUP_FRAME`` and CMA equalizer
       tracking, the RTL BER is 3.97·10^-3 at 10 dB, 2.49·10^-3 at 10.5 dB,
       1.28·10^-3 at 11 dB and 6.44·10^-4 at 11.5 dB, each over at least 110
       errors. Es/N0 at 10^-3 is 11.18 dB, a loss of 1.38 dB against the
       1.5 dB target: met. With ``ACCEPT_EQ=dd`` it is 2.14·10^-3 at 10 dB,
       1.77·10^-3 at 10.5 dB and 8.29·10^-4 at 11 dB, 10.88 dB at 10^-3, a
       loss of 1.08 dB: met.
   * - ``make accept ACCEPT_ONLY=sp-bpsk``
     - With the equalizer settle wait, the RTL BER is 1.86·10^-3 at 7.0 dB,
       1.09·10^-3 at 7.5 dB and 4.89·10^-4 at 8.0 dB, 7.55 dB at 10^-3, a
       loss of 0.76 dB against the 1.0 dB target: met. The floating-point
       chain gives 7.05 dB, 0.26 dB, as in the table below, which holds the
       RTL figure of the full run before the settle wait. With the settle
       wait, ``make accept ACCEPT_ONLY=acquire`` gave the acceptance 3 table
       below unchanged (the same first good frames and the same two misses),
       and acceptance 2, run as ``dv/accept/nsy_accept.py --only fade
       --nominal-db 7.55`` from 10.55 dB, recovered after 512 symbols from
       both fades with BER 0 (20 µs) and 8.1·10^-5 (200 µs), no misframed
       codeword and no numbering error: met. ``make accept`` with every part
       has not been run with the settle wait.
   * - ``make ACCEPT_ONLY=sp-bpsk ACCEPT_EQ=dd accept``
     - Run on the revision before ``dd_wait``, when DD-LMS was not the
       reset: the RTL BER is 1.59·10^-3 at 7.0 dB and 8.47·10^-4 at 7.5 dB.
       Es/N0 at 10^-3 is 7.37 dB, a loss of 0.58 dB against the 1.0 dB
       target: met.
   * - Equalizer tracking change, targets run alone
     - With the reset ``EQ`` (DD-LMS tracking, ``dd_wait``, the reload
       report and mark), each run with ``make <target>``: ``test-eq`` (23
       cases, with ``dd_wait``), ``cmp-eq`` (217 checks, with reload events
       and marks compared), ``test-sup`` (35,187), ``test-cpe`` (113),
       ``cmp-cpe`` (91, with the ``reload_random`` cases), ``test-csr``
       (79,591), ``test-fsy`` (77), ``cmp-fsy`` (161), ``test-cfe`` (117),
       ``cmp-cfe`` (40), ``test-carrier`` (4), ``cmp-front`` (12),
       ``make lint`` and ``make elab`` pass, and
       ``cmp-csr`` fails its capture case (30 passed, 1 failed, known
       issues). Of the 46 top-level tests in CI, 36 pass with every unit
       model comparison, among them ``test-top-dp-degenerate`` and
       ``-dp-degenerate-pilots-off`` (28 checks each) and the four
       ``test-top-dd-*`` tests, whose DD starts came at cycles 10,304
       (SP-BPSK), 11,264 (SP-QPSK), 12,032 (DP-BPSK) and 15,168 (DP-QPSK),
       with BER 0, 7.0·10^-5 (two zero LLRs), 0 and 4.6·10^-4 over the eight
       frames after. The DP tests ran on the final RTL, the others on the
       RTL before the last ``nsy_fsy`` change, which acts only after a
       degenerate report in DP modes.
       ``test-top-chain`` and ``test-top-chain-cma`` (one decision error
       each), ``test-top-sweep-alias``, ``-dp-swap``, ``-dp-offset``,
       ``-fade-doppler``, ``-range-wrap``, ``-range-retune``,
       ``-range-dec64`` and ``-stamp-d64`` fail with the figures of their
       known issues. Only ``test-top-chain``, the two degenerate tests and
       the ``test-top-dd-*`` tests reach the DD start (known issues).
   * - ``make ACCEPT_ONLY=sp-bpsk accept``, reset ``EQ``
     - RTL (``EQ`` read back as 0x10070005) BER 1.91·10^-3 at 7.0 dB,
       1.17·10^-3 at 7.5 dB and 5.25·10^-4 at 8.0 dB, each over at least
       111 errors. Es/N0 at 10^-3 is 7.60 dB, a loss of 0.81 dB against the
       1.0 dB target: met. Floating-point chain 7.05 dB, 0.26 dB.
   * - ``make ACCEPT_ONLY=dp-qpsk accept``, reset ``EQ``
     - RTL BER 5.15·10^-3 at 10 dB, 3.10·10^-3 at 10.5 dB, 1.90·10^-3 at
       11 dB, 1.38·10^-3 at 11.5 dB and 6.37·10^-4 at 12 dB, each over at
       least 111 errors. Es/N0 at 10^-3 is 11.71 dB, a loss of 1.91 dB
       against the 1.5 dB target: missed. The points below 12 dB end before
       the DD start (known issues).
   * - nsy_sup model with ``eq.dd_wait``, the reload statistic and the
       exact clocks of the chapter, each target run alone with
       ``make <target>``
     - ``cmp-sup`` passes its 11 cases with every output compared exactly
       but the running counters and the report and stamp copies. The case
       with tick gaps, fades and VV flag dropouts makes 21 handover steps, 6
       DD starts and 5 DD stops without a flush. ``test-top-chain`` (40,064
       clocks, 0 errors in 67,177 and 66,530 decisions),
       ``test-top-fade``, ``test-top-dp-degenerate`` and
       ``test-top-dd-sp-bpsk`` pass with every unit model comparison.
       ``test-top-nco-handover`` fails only on its third frame (known
       issues), with the nsy_sup comparison passing over 68,534 clocks and
       106 loads in SUP_TRACK. Without the model update ``test-top-chain``
       and ``test-top-nco-handover`` fail at clock 10 on ``eq.flush``,
       because the model read the status and control structs in their
       earlier layout. After the merge of the equalizer settle wait,
       ``cmp-sup`` passes its 11 cases with the settle detector compared
       through ``state`` and ``ev_lock`` (every case with the reset
       settings waits in ``SUP_FRAME`` with the frame flag set), and the
       same five top-level tests give the same verdicts.
       ``test-top-chain`` reaches SUP_TRACK after the wait and decides
       without error (55,552 decisions in SUP_TRACK of the first
       acquisition), and the short frame of ``test-top-nco-handover`` is now
       delivered in SUP_FRAME.
   * - nsy_sup model with fade detection from ``SUP_SWEEP``, no sweep
       estimate in a fade and ``cfe.loop_en`` held through fades from
       ``dec_log2`` 4 up, each target run alone with ``make <target>``
     - ``cmp-sup`` passes its 12 cases. ``fade_sweep`` stays 1,859 clocks in
       ``SUP_SWEEP``, against 296 in the ``sweep`` case without fades,
       ``random`` sees 28 fades open in ``SUP_SWEEP``, and
       ``fades_random_settings`` holds ``SUP_HOLDOVER`` for 4,306 clocks
       with ``cfe.loop_en`` high after a fade in effect. ``test-top-sweep-dropout`` (9,206 clocks
       compared), ``test-top-fade``, ``-fade-pilot`` (41,466 each),
       ``test-top-slip-in-fade`` (12,342), ``test-top-chain`` (40,064, no
       wrong decision in 67,177 and 66,530), ``test-top-doppler`` (15,030)
       and ``test-top-fade-slow`` (417,144 clocks at D = 64) pass with every
       unit model comparison. With the model before the update,
       ``test-top-sweep-dropout`` fails at clock 670 on ``sup_dp_fade`` and
       ``test-top-fade-slow`` at clock 292,461 on ``cfe.loop_en``.
   * - Unlock window in converter-beat tags, each target run alone with
       ``make <target>``
     - ``test-llr`` (52 checks), ``cmp-llr`` (84, with random windows whose
       edges come up to 12 beats late), ``test-sup`` (29,139, with the
       exact VV edges, the reopen, the trailing onset after a flush and a
       run across a fade) and ``make lint`` pass.
       ``test-top-unlock-align`` passes 29 checks: the first window runs
       from -9.8 to +262.5 symbols of the 256-symbol burst, its zero LLRs
       from +2.3 symbols of its onset to +2.0 symbols of its end, and the
       ``nsy_cpe`` output beat lags the newest tick by 89 to 93 ticks. After
       the burst the VV magnitude stays near its threshold (555 against 512
       at the end of the run), and the flag clears 14 more times over the
       next 3,000 symbols. Each of those windows is followed in the same
       way. The cause was not traced.
       ``test-top-unlock-dwell`` passes 28 checks at the reset dwells: the
       window runs from -9.8 to +640.2 symbols of the 640-symbol burst and
       its zero LLRs start 314.2 symbols after its onset, where the chapter
       gives 286 to 314. Its end is not observed, because the burst ends in
       the payload past the frame's last whole codeword, which gives no
       LLRs. ``test-top-chain`` (40,064 clocks compared, no wrong decision in
       67,177 and 66,530), ``test-top-fade`` and ``-fade-pilot`` (41,466
       each), ``test-top-reset``, ``test-top-slip-in-fade``,
       ``test-top-jump-bpsk-pi`` and ``test-top-registers`` pass, and
       ``make elab`` passes.
   * - Range bench with the nsy_sup model, each target run alone with
       ``make <target>``
     - ``test-top-range-retune`` (33,035 clocks compared), ``-range-wrap``
       (7,322), ``-range-slip-fast`` (94,700), ``-range-slip-slow``
       (93,676), ``-range-stamps-d1`` (5,273) and ``-range-stamps-d64``
       (337,125) pass with the nsy_sup model driving the unit models and
       every nsy_sup output equal to it in every clock.
       ``test-top-range-dec64`` fails only its listed decision count, with
       the nsy_sup comparison passing over 598,312 clocks. A copy of the
       model that stamps every frame with the number of lane 0 fails
       ``test-top-range-stamps-d1`` at clock 2,452 and
       ``test-top-range-retune`` at clock 1,563 on ``stamp_frame``.
   * - nsy_sup model with the kept frame count, each target run alone on
       the revision with the matching nsy_sup, nsy_fsy and nsy_llr design
     - ``cmp-sup`` passes its 12 cases, with 245 flushes that keep the
       frame count and 48 restarts before a numbered frame. Copies of the
       model without the ``fnum`` condition or without the clear by
       ``retune`` fail three and two cases on ``ain.flush``.
       ``test-top-chain``, ``test-top-fade`` and the six range tests above
       pass, and ``test-top-range-dec64`` gives the same verdict. On the
       revision with both the kept frame count and the re-arm, a copy of
       ``test-top-holdover-expiry`` with the unit model comparison switched
       on passes 24 of 24 checks, the nsy_sup model compared over 27,964
       clocks through the expiry and the restart that keeps the count, and
       ``cmp-sup`` passes its 13 cases.
   * - nsy_sup model with the unlock window, each target run alone on the
       revision with the matching nsy_sup and nsy_llr design
     - ``cmp-sup`` passes its 12 cases with ``llr.unlock`` compared in
       every clock. A copy of the model with a VV base age of 19 ticks
       fails 11 of them. ``test-top-chain``, ``test-top-fade``,
       ``-fade-pilot``, ``test-top-unlock-align`` (12,472 clocks) and the
       six range tests above pass with the window of the model driving the
       nsy_llr model, and ``test-top-range-dec64`` gives the same verdict.
       On the revision with both the unlock window and the re-arm,
       ``cmp-sup`` passes its 13 cases, and ``test-top-chain``,
       ``-fade``, ``-noisy-pilot``, ``-unlock-align``, ``-sweep-dropout``
       and ``-range-retune`` pass.
   * - nsy_sup model with the re-arm of the fade detector, each target run
       alone on the revision with the matching nsy_sup design
     - ``cmp-sup`` passes its 13 cases, with 4 re-arms in
       ``fades_random_settings`` and 2 in ``random``. On the revision
       without the re-arm the same model fails both cases on
       ``sup_dp_fade``. ``test-top-noisy-pilot``, whose fade in
       ``SUP_SWEEP`` is re-armed at clock 2,952, passes with every unit
       model comparison. ``test-top-chain``, ``test-top-fade``,
       ``test-top-sweep-dropout`` and the six range tests above pass, and
       ``test-top-range-dec64`` gives the same verdict.
   * - Not run for these rows
     - ``make test`` as a whole, the range tests outside CI
       (``make range-long``), and the kept frame count together with the
       unlock window, so ``cmp-sup`` has not compared the model with all
       three changes at once.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Receiver
     - Es/N0 at BER 1e-3
     - Loss
     - Against the 1.0 dB target
   * - RTL
     - 7.70 dB
     - 0.91 dB
     - met
   * - Floating-point chain
     - 7.05 dB
     - 0.26 dB
     - met

Acceptance 3 from ``make accept ACCEPT_ONLY=acquire`` (``range-acquire 21 0 8
corners``, seed 21 plus the point index, SP-BPSK, Es/N0 12 dB, frame 1,024
symbols, limit 67,584 symbols from the release of reset), with the figures of
the first good frame in symbols for each sign pair of clock and carrier
offset, on revision bd12ecd. Every one of the 36 runs meets the limit (72
checks passed, no miss, 270 s). Nine runs differ from the revision with the
re-arm of the fade detector in acquisition and from 79da5fa, each by about
one frame. At 3.6 GBaud and -50 ppm the first good frame came after 34,464
symbols at both carrier signs (35,472 at +Rs/5 and 33,440 at -Rs/5 before),
and at 2.5 GBaud, -50 ppm and -Rs/5 after 14,883 (13,856). At 1.2 GBaud
it came after 12,768 at +50 ppm at both carrier signs (13,792) and 13,797 at
-50 ppm and -Rs/5 (12,779), at 720 MBaud after 12,765 at +50 ppm and +Rs/5
and at -50 ppm and -Rs/5 (13,790), and at 200 MBaud after 12,748 at +50 ppm
and +Rs/5 (13,769). On the revision with the re-arm, the two 3.6 GBaud runs
at -50 ppm opened a false fade in ``SUP_SWEEP`` and were re-armed after the
sweep timeout, and without the re-arm no good frame arrived within 101,632
symbols at +Rs/5 and the first took 63,152 symbols at -Rs/5. The acquisition
states of these runs were not traced again on bd12ecd.

.. list-table::
   :header-rows: 1
   :widths: 16 6 16 15 15 15 15

   * - Symbol rate
     - D
     - Linewidth per laser (Hz)
     - +50 ppm, +Rs/5
     - -50 ppm, +Rs/5
     - +50 ppm, -Rs/5
     - -50 ppm, -Rs/5
   * - 3.6 GBaud
     - 1
     - 432,000
     - 18,048
     - 34,464
     - 17,064
     - 34,464
   * - 2.5 GBaud
     - 1
     - 300,000
     - 14,883
     - 14,883
     - 14,883
     - 14,883
   * - 1.8 GBaud
     - 1
     - 216,000
     - 12,780
     - 12,780
     - 12,780
     - 12,780
   * - 1.2 GBaud
     - 2
     - 144,000
     - 12,768
     - 12,779
     - 12,768
     - 13,797
   * - 720 MBaud
     - 4
     - 86,400
     - 12,765
     - 12,765
     - 13,790
     - 12,765
   * - 257.14 MBaud
     - 8
     - 30,857
     - 11,670
     - 11,675
     - 10,647
     - 10,647
   * - 200 MBaud
     - 16
     - 24,000
     - 12,748
     - 12,748
     - 12,748
     - 12,748
   * - 60 MBaud
     - 32
     - 7,200
     - 10,631
     - 10,631
     - 10,631
     - 10,631
   * - 28.125 MBaud
     - 64
     - 3,375
     - 10,618
     - 10,618
     - 10,618
     - 10,618

The same points at 2 x 300 kHz, the run of ``test-top-range-acquire``
(``range-acquire 21 0 8``), which ``make accept ACCEPT_ONLY=acquire`` runs
after the acceptance, are listed as limits at the low rates. The figures are
those of revision bd12ecd, where 257.14 MBaud took 11,675 symbols (15,772 on
the revision with the re-arm and on 79da5fa) and every other point gave the
figure of those revisions:

.. list-table::
   :header-rows: 1
   :widths: 16 8 12 14 20 30

   * - Symbol rate
     - D
     - Clock offset
     - Carrier offset
     - First good frame
     - Against the limit
   * - 3.6 GBaud
     - 1
     - +50 ppm
     - +Rs/5
     - 18,048 symbols
     - met
   * - 2.5 GBaud
     - 1
     - -50 ppm
     - +Rs/5
     - 14,883 symbols
     - met
   * - 1.8 GBaud
     - 1
     - +50 ppm
     - -Rs/5
     - 12,780 symbols
     - met
   * - 1.2 GBaud
     - 2
     - -50 ppm
     - -Rs/5
     - 13,797 symbols
     - met
   * - 720 MBaud
     - 4
     - +50 ppm
     - +Rs/5
     - 12,765 symbols
     - met
   * - 257.14 MBaud
     - 8
     - -50 ppm
     - +Rs/5
     - 11,675 symbols
     - met
   * - 200 MBaud
     - 16
     - +50 ppm
     - -Rs/5
     - 16,840 symbols
     - met
   * - 60 MBaud
     - 32
     - -50 ppm
     - -Rs/5
     - none
     - missed, no good frame within 101,380 symbols
   * - 28.125 MBaud
     - 64
     - +50 ppm
     - +Rs/5
     - none
     - missed, no good frame within 101,378 symbols

The two misses are the laser phase noise of 2 x 300 kHz at these rates
(Δν·Ts of 10^-2 and 2.1·10^-2), which the known issues list. Because of
them ``make accept ACCEPT_ONLY=acquire`` exits with an error although every
acceptance 3 run meets the limit. On revision bd12ecd the target took 625 s
beside layout runs, 270 s for the corner run and 353 s for the 2 x 300 kHz
run (16 checks passed, the two misses failed). Earlier runs took 605 s and
1,800 s for the two parts with the re-arm of the fade detector, and 173 s and
274 s in ``make accept`` on revision 79da5fa.

The re-arm of the fade detector and the frame length in nsy_llr were run
target by target, not through ``bash .ci/run``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Result
   * - ``make lint``, ``make elab``
     - Pass.
   * - ``make test-sup``
     - Passes, with the re-arm case and the CMA fade case at a timeout of
       300 ticks.
   * - ``make cmp-sup``
     - Fails in ``fades_random_settings`` and ``random``, where the RTL
       re-arms and the nsy_sup model does not yet (known issues). The other
       10 cases pass.
   * - ``make test-llr``, ``make cmp-llr``
     - Pass (62 and 84 checks). With the flush rule of the previous release
       in a copy of ``nsy_llr_ring``, both first-frame cases of
       ``test-llr`` fail.
   * - ``make test-csr``, ``make cmp-csr``
     - Pass, with ``llr.frame_len`` driven from ``FRAME_LEN``.
   * - ``make test-top-range-retune``
     - Passes 54 checks. After the sixth retune the last codeword before
       the flush is index 2 of 3 whole codewords. With the previous flush
       rule in a copy it is index 3, and the nsy_llr model comparison fails.
   * - Every other top-level target
     - Pass, except the listed ``test-top-chain-cma``,
       ``-fade-doppler-steep``, ``-dp-bpsk-mixed``, ``-nco-handover`` and
       ``-range-dec64``, and ``test-top-noisy-pilot``, whose own checks pass
       and whose model comparisons fail from the re-arm at clock 2,952.

The leftover retune cases were run target by target:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Result
   * - ``make test-llr``
     - Passes 77 checks. With the configuration changed in the first
       flush clock instead of the second, in a copy of the testbench, the
       two first-frame cases fail 8 checks (the leftover is closed with
       erasures and delivered) and the case after a normal frame end
       passes.
   * - ``make test-top-range-retune-len``
     - Passes 89 checks in 38,830 clocks. The seven flushes find 49 to 105
       leftover LLRs placed, each counted in ``discard_count``.
   * - ``make test-top-range-retune``
     - Passes 55 checks.
   * - ``make test-top-range-wrap``, ``-range-stamps-d1``,
       ``-range-slip-fast``
     - Pass (19, 28 and 26 checks), run after the range testbench took
       pilots and the flush records.

Coverage of every target of ``make test``, from ``dv/cover/run_cover.py``
(points covered of the points in the unit's RTL files, line and branch points
together, with the exclusions of ``dv/cover/exclude.txt``). Toggle coverage
is that of the unit tests and model comparisons, because the top-level build
has line coverage only. The figures were taken on the RTL of a376333, which
holds the kept frame count, the unlock window, the pilot-report gate, the
fade re-arm, the frame length in nsy_llr and the smaller anti-alias filter.
The script ran in parts, each with ``nice -n 10``: the 32 unit tests and
model comparisons at two jobs, the top-level build with
``test-top-reset`` at two jobs (the build took 394 s), and the other 52
top-level tests at three jobs. The ten targets that build several models in
one run (``test-eq``, ``test-tr``, ``cmp-cfe``, ``cmp-cpe``, ``cmp-csr``,
``cmp-front``, ``cmp-fsy``, ``cmp-llr``, ``cmp-sup`` and ``cmp-tr``) were run
again on 3f115d7, which changes only the coverage writer, and their first data
were dropped. The data of the parts were merged with ``--summary-only``.
``make cover`` runs the same script over every target at once.

Every target wrote coverage data except ``test-env``, which builds no RTL.
``test-top-chain-cma``, ``test-top-fade-doppler-steep`` and
``test-top-range-dec64`` failed as listed in ``dv/known_failing.txt`` and
wrote their data, and every other target passed.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Line and branch
     - Toggle
     - Line target of 90 %
   * - ``nsy_ain``
     - 157 of 162, 96.9 %
     - 96.3 %
     - met
   * - ``nsy_ddc``
     - 225 of 238, 94.5 %
     - 97.8 %
     - met
   * - ``nsy_pol``
     - 245 of 249, 98.4 %
     - 92.4 %
     - met
   * - ``nsy_tr``
     - 359 of 373, 96.2 %
     - 93.5 %
     - met
   * - ``nsy_eq``
     - 434 of 440, 98.6 %
     - 99.5 %
     - met
   * - ``nsy_cfe``
     - 243 of 244, 99.6 %
     - 97.1 %
     - met
   * - ``nsy_cpe``
     - 310 of 315, 98.4 %
     - 99.0 %
     - met
   * - ``nsy_fsy``
     - 568 of 573, 99.1 %
     - 85.5 %
     - met
   * - ``nsy_llr``
     - 374 of 388, 96.4 %
     - 84.8 %
     - met
   * - ``nsy_sup``
     - 425 of 429, 99.1 %
     - 73.1 %
     - met
   * - ``nsy_csr``
     - 156 of 156, 100.0 %
     - 87.2 %
     - met
   * - shared modules (``nsy_cordic``, ``nsy_mpower``, ``nsy_rot`` and others)
     - 98 of 102, 96.1 %
     - 95.7 %
     - met

Until 3f115d7 the writer saved the coverage of the thread's context and kept
the points of a model after the model was deleted. In a run that builds
several models one after the other, every file after the first then read
freed counters. One case item of the ``nsy_sup_seq`` state case counted 425
in the first file of ``cmp-sup`` and 3,211,539,272 in the second, and the
``default`` item counted 748,324 in all, although a coverage run of
``cmp-sup`` on a copy of the RTL with a ``$display`` in that item printed
nothing. With such data ``nsy_sup`` showed 429 of 429 points and 99.8 %
toggle. The figures of earlier revisions used data written this way, so they
are not comparable with these. The writer now takes the context of its own
model through the DPI scope and clears the points once they are written.

Every unit is at or above 90 %. The uncovered points of that run fall into
the groups below (file and line, all in ``rtl/``). The table and this list
were taken before the script counted the arms that return from a function.

.. list-table:: Uncovered points
   :header-rows: 1
   :widths: 40 60

   * - Points
     - Reason
   * - An ``if`` whose arm returns from a function: ``nsy_cfe_loop.sv``
       108, ``nsy_cpe.sv`` 180, 182, 184, 186 (``sector``),
       ``nsy_tr_loop.sv`` 70, 79, 80, 87, 90, ``nsy_llr_calc.sv`` 97, 103,
       104, ``nsy_llr_ring.sv`` 113, 116, 119, ``nsy_mpower.sv`` 44, 45,
       ``nsy_rot.sv`` 29, 30, ``nsy_eq_disp.sv`` 37, ``nsy_eq_sep.sv`` 83,
       84, ``nsy_eq_taps.sv`` 55, 56, ``nsy_eq_win.sv`` 26
     - Reached, but not counted by Verilator 5.052 (see below). The script
       now counts every one of them except the three QPSK arms of ``sector``
       (182, 184, 186), of which the data show only that at least one was
       taken.
   * - Pairs of clamp arms that return from a function: ``nsy_ain.sv``
       63 and 65, 72 and 74, ``nsy_ddc_gear.sv`` 102 and 104, 117 and 119,
       ``nsy_pol_comb.sv`` 48 and 50
     - Reached, but not counted by Verilator 5.052 (see below). The data
       give the clamped calls of each pair together (56, 245,791, 394,365,
       25,923 and 190,490) and not of each arm, so the script leaves both
       arms of every pair uncovered.
   * - Saturation at the largest or smallest code: ``nsy_ain_agc.sv`` 160,
       ``nsy_ddc_hb.sv`` 57, 59, ``nsy_ddc_mix.sv`` 57, 59,
       ``nsy_pol_lag.sv`` 58, 60, ``nsy_fsy_rep.sv`` 32, 33,
       ``nsy_llr_est.sv`` 272, 288, 290, ``nsy_cpe.sv`` 454,
       ``nsy_tr_loop.sv`` 178, 180, 187, 189, 232, 261
     - The clamp branch of a saturating result, a loop integrator or a
       level. The tests keep these signals inside their range.
   * - The lag and the coasted count of the frame count at their ceiling:
       ``nsy_fsy_fly.sv`` 599, 673
     - ``Λ`` saturates at 2^20 - 1 and ``C`` at 2^32 - 1. The lag after a
       flush is about 2,650 symbols at 3.6 GBaud and D = 1, and ``C`` needs
       2^29 coast steps to saturate.
   * - A shift or step of zero or above its range: ``nsy_llr_calc.sv`` 98,
       99, ``nsy_ddc_gear.sv`` 125, ``nsy_sup_freq.sv`` 102
     - A zero LLR scaling shift was reached 2,016 times, every time with a
       nonzero, positive product. No test programs a decimation above 64.
   * - The level limiter of the decimation gear at its floor:
       ``nsy_ddc_gear.sv`` 350, 355
     - Not reachable from the ports of ``nsy_ddc``. Line 350 is the attack
       step of one, which applies only below L = 64, and reset, flush and
       the clamp of line 355 never set L below 64. Line 355 needs
       B_L > T_L while L = 64, with the samples of the beat scaled with
       L = 64 or 65. At D = 64 one output sample has a magnitude of at most
       8,209, from the L1 norm 1.416 of the six halfband stages and a mixer
       output of at most 5,792, and two samples of a stream 64 converter
       samples apart at most 13,793 together (L1 norm 2.379). That bounds
       B_L at L = 65 to 1.60·10^6 against T_L = 2^21 (``make
       ddc-level-bound``). Every other decimation scales its output by
       half as much or less.
   * - The level limiter exactly on target and in its decay step of one:
       ``nsy_ddc_gear.sv`` 358 (``else``), 359
     - Reached by no test on a376333. The ``level on target`` case of
       ``test-ddc`` covers both from 0ea1e27 (see below).
   * - The most negative code: ``nsy_fsy_out.sv`` 97
     - The symbols never reach the one code whose negation overflows.
   * - Fewer than two or more than 17 outputs in a window of
       ``nsy_tr``: ``nsy_tr_ted.sv`` 70 (both arms), ``nsy_tr_pos.sv`` 48
     - Not reachable in the input range of 2 to 4 samples per symbol, in
       which a window of 16 samples has 7 to 17 outputs.
   * - A frame leftover dropped at its close: ``nsy_llr_ring.sv`` 422, 423
       (both arms)
     - Needs a frame to close with a partial codeword that has no slot
       while the FIFO is full. The full-FIFO cases of ``test-llr`` never
       close a frame at that point.
   * - The unlock window of ``nsy_sup_lock``: ``nsy_sup_lock.sv`` 336, 382
     - Line 336 needs two lock flags to fall in one clock with the later
       flag in flag order tagged before the first. Line 382 needs an ended
       window to stay active for more than a quarter of the tag range after
       its finish. No test does either.
   * - ``default`` of the state case: ``nsy_sup_seq.sv`` 196
     - Unreachable, since the state register is only loaded with the nine
       states and every one has its own item.

Verilator 5.052 never counts the taken arm of an ``if`` whose arm returns
from a function. A 20-line module in which every such arm was taken, built
outside the repository with the same Verilator, counted each of them zero.
The count can still be recovered from the data, as the count of the
function's first line (or of the ``else`` arm of the ``if`` before it) less
the count of the ``else`` arm of the point itself. The table above was taken
without this correction. The counts recovered by hand from its merged data
are below.

From 9e1d651 the script makes the correction itself
(``dv/cover/return_arms.py``). It parses every function of the RTL and takes
the calls that reach the first statement from the block point on the
function line, or from the arms of a first ``if`` that does not return. A
returning arm that opens with a return holding one conditional takes the
count of that conditional, which Verilator counts. Any other returning arm is
counted as the calls that reach its ``if`` less the counts of the other arms
of that ``if``, and a later statement is reached by what the statements
before it let through, also inside an arm. The report lists every such arm
with its count and the calls that reached it. Where two arms of one ``if``
chain are left to that difference, the data give only their sum, and both
arms stay uncovered, or are counted as misses where the sum is zero. ``make
cover-return-arms`` builds a module of four functions with nine returning
arms whose calls are known (``dv/cover/nsy_cover_arms.sv``) and checks the
seven single counts and the one sum against them (10 checks, pass).

.. list-table:: Arms that return from a function
   :header-rows: 1
   :widths: 40 30 30

   * - Point
     - Taken
     - Reached
   * - ``nsy_cfe_loop.sv`` 108 (zero shift)
     - 2,748,376
     - 12,874,005
   * - ``nsy_tr_loop.sv`` 70, 79, 80
     - 312, 71, 64
     - 5,876,456, 5,876,456, 5,876,385
   * - ``nsy_tr_loop.sv`` 87, 90 (``toward``)
     - 3,082,101, 19,155
     - 5,876,255, 2,794,154
   * - ``nsy_cpe.sv`` 182, 184, 186 (``sector`` in QPSK)
     - 41,808 together
     - 639,662
   * - ``nsy_llr_calc.sv`` 97, 103, 104
     - 2,016, 3,480,174, 3,435,366
     - 21,035,156, 21,033,140, 17,552,966
   * - ``nsy_llr_ring.sv`` 113, 116, 119 (``bic_add``)
     - 85,907, 16,868, 1,510,978
     - 12,846,094, 12,760,187, 12,743,319
   * - ``nsy_mpower.sv`` 44, 45
     - 61,484, 74,574
     - 17,393,952, 17,332,468
   * - ``nsy_rot.sv`` 29, 30
     - 25,027, 25,103
     - 62,326,752, 62,301,725
   * - ``nsy_eq_disp.sv`` 37, ``nsy_eq_sep.sv`` 83, 84
     - 6,947, 324, 363
     - 1,153,399, 236,450, 236,126
   * - ``nsy_eq_taps.sv`` 55, 56, ``nsy_eq_win.sv`` 26
     - 144,172, 113,666, 1
     - 22,513,820, 22,369,648, 18,343

``nsy_cpe.sv`` 180 is the BPSK arm, taken 5,190,482 times. The data do not
tell which of the three QPSK sectors were returned. The counts include
evaluations of combinational logic during reset and between beats, so a
small count (the single hit of ``nsy_eq_win.sv`` 26, for instance) does not
show that a test drives the case on purpose. The same recovery gives zero for
``nsy_fsy_rep.sv`` 32 and 33, ``nsy_llr_calc.sv`` 98 and the pairs of
``nsy_ddc_hb.sv``, ``nsy_ddc_mix.sv`` and ``nsy_pol_lag.sv``, which are
listed with their own reasons above.

Every cover point of the table above was hit. ``c_slip_in_fade`` was hit in
``test-cpe-fsy`` and ``test-top-fade-doppler-steep`` only on a376333 (see
below for ``test-top-slip-in-fade-clean``),
``c_decimation_change_in_traffic`` in ``test-ddc``, ``cmp-ddc`` and
``test-top-range-retune``, ``c_restart_sweep`` in ``cmp-sup``,
``test-top-holdover-expiry`` and ``test-top-taps``, ``c_restart_frame`` in
``cmp-sup``, ``test-top-range-retune`` and ``test-top-range-retune-len``, and
``c_restart_timing`` and ``c_restart_cma`` in ``cmp-sup`` only.

Coverage with the returning arms counted
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On 9e1d651, whose RTL is that of bd12ecd, the 33 targets of ``make
test-list`` outside the top level were run again with coverage as one part
of ``python3 dv/cover/run_cover.py --out build/cover --jobs 2`` with their
names, and ``test-top-slip-in-fade`` as a second part into the same folder,
both under ``choom -n 900``. The data were merged with ``--summary-only``.
Every target wrote data except ``test-env``, which builds no RTL.
``test-fsy-half-turn`` failed as listed in ``dv/known_failing.txt``, and
every other target passed. The other top-level tests were not run, so these
figures cover less stimulus than the table above and are not compared with
it. The first column is the same data summarized by the script of bd12ecd.

.. list-table:: Coverage of the unit tests, model comparisons and ``test-top-slip-in-fade`` on 9e1d651
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Line and branch, returning arms not counted
     - Line and branch, returning arms counted
   * - ``nsy_ain``
     - 157 of 162, 96.9 %
     - 157 of 162, 96.9 %
   * - ``nsy_ddc``
     - 227 of 238, 95.4 %
     - 227 of 238, 95.4 %
   * - ``nsy_pol``
     - 245 of 249, 98.4 %
     - 245 of 249, 98.4 %
   * - ``nsy_tr``
     - 359 of 373, 96.2 %
     - 364 of 373, 97.6 %
   * - ``nsy_eq``
     - 434 of 440, 98.6 %
     - 440 of 440, 100.0 %
   * - ``nsy_cfe``
     - 243 of 244, 99.6 %
     - 244 of 244, 100.0 %
   * - ``nsy_cpe``
     - 310 of 315, 98.4 %
     - 311 of 315, 98.7 %
   * - ``nsy_fsy``
     - 568 of 573, 99.1 %
     - 568 of 573, 99.1 %
   * - ``nsy_llr``
     - 373 of 388, 96.1 %
     - 379 of 388, 97.7 %
   * - ``nsy_sup``
     - 435 of 438, 99.3 %
     - 435 of 438, 99.3 %
   * - ``nsy_csr``
     - 156 of 156, 100.0 %
     - 156 of 156, 100.0 %
   * - shared modules
     - 98 of 102, 96.1 %
     - 102 of 102, 100.0 %

The report lists 45 returning arms. The script counts 32 of them alone, 23
as taken, with the same points as the hand count of a376333 above, and 9 as
never taken (``nsy_ddc_hb.sv`` 57 and 59, ``nsy_ddc_mix.sv`` 57 and 59,
``nsy_fsy_rep.sv`` 32 and 33, ``nsy_llr_calc.sv`` 98, ``nsy_pol_lag.sv`` 58
and 60). The other 13 are given as sums only (known issues). ``nsy_cpe.sv``
180 is counted from the conditional of its return (183,596 calls), and the
three QPSK arms after it were taken 41,586 times together.

``test-ddc`` alone covers 227 of the 238 points of ``nsy_ddc`` (95.4 %),
against 225 (94.5 %) on bd12ecd, which missed ``nsy_ddc_gear.sv`` 358 and
359. Its ``level on target`` case made 22 updates on T_L and 5 decay steps
of one, with L down to 258. ``c_slip_in_fade`` was hit once in
the clean form of ``test-top-slip-in-fade`` (25 checks, pass), which was
then the test's only form. ``test-top-slip-in-fade`` runs the 4 µs loss at
2 x 300 kHz again, and the clean form is the target
``test-top-slip-in-fade-clean``.

Pilot report gate, exchange mark and window gains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The targets below were run on the revision that gates the pilot reports by
the alignment check, ends the ``nsy_fsy`` map correction on the exchange mark
and adds the window offset to the ``nsy_cfe`` gains. ``make test`` as a whole,
``make mutants`` as a whole and ``make cover`` were not run on it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make test-cfe``, ``test-cfe-latency``, ``test-cfe-rate-latency``,
       ``cmp-cfe``
     - 124, 24, 202 and 52 checks pass. With the reset gains the frequency is
       within 10^-4 of the offset from the settle beat of the chapter at
       every window length of the gear table (largest error 1.3·10^-6 at
       W = 128), and a change to a longer window on a ramp stays within its
       bound (6.9·10^-5 after the change, 4.4·10^-5 before). The loop
       latency is 23 beats at W = 8, 32 and 64.
   * - ``make test-fsy``, ``cmp-fsy``, ``cmp-fsy-slip-trust``,
       ``formal-fsy``
     - 131, 200 and 11 checks pass, and the flywheel proof passes. In the
       shift cases one report of the check is sent, 8 are withheld, one
       ``realign`` is shown and exactly 9 beats are erased. Without a shift
       every report of the check is sent and no beat is erased. A copy of
       ``nsy_fsy_fly`` without the extra shift for a step over a pilot
       position fails the step-over case of ``test-fsy``, and a copy that
       shifts for the pilot of lane 7 on a step back fails the step-back
       case.
   * - ``make test-cpe``, ``cmp-cpe``, ``test-cpe-fsy``
     - Pass.
   * - ``make test-top-dp-swap-lead``
     - 22 checks pass with ``FSY.MAP_LEAD`` at 40, BER 3.5·10^-4 over six
       frames in tracking against a bound of 10^-3.
   * - ``make test-top-fade-pilot``, ``test-top-fade``, ``test-top-dp-swap``,
       ``test-top-chain``
     - 29, 29, 21 and 26 checks pass. In ``test-top-fade-pilot`` the BER
       from the decisions due after each fade is 8.5·10^-4 and 7.4·10^-4,
       with 38 and 33 zero LLRs.

Fades that shift the symbol timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The targets below were run on the revision that adds the delay steps of the
channel emulator and the two ``test-top-fade-shift`` targets, which leaves the
RTL unchanged. ``make test`` as a whole was not run on it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make test-env``
     - 30 checks pass, among them a step of the path delay by +1 and -1
       symbol against the sent symbols (largest matched-filter error
       1.3·10^-3) and the receive times of the symbols across the steps.
   * - ``make test-top-fade-shift``
     - Fails 2 of 38 checks (known issue). After both fades one ``realign``
       report and one position step (-1, then +1) are seen 577 to 583
       symbols after the fade end, against a bound of 646, and no LLR from
       the settle point is wrong. The BER from the decisions due is
       1.21·10^-2 and 1.27·10^-2 against 10^-2.
   * - ``make test-top-fade-shift-qpsk``
     - Fails 3 of 38 checks (known issue), the two BER windows from the
       decisions due (1.77·10^-2 and 1.12·10^-2) and one run of zero LLRs
       outside the recovery spans. The realignments are as in SP-BPSK.
   * - ``make test-top-fade-pilot``, ``test-top-fade``,
       ``test-top-slip-in-fade``, ``test-top-jump-bpsk-pi``
     - 29, 29, 24 and 24 checks pass.
