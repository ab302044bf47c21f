nsy_sup
=======

nsy_sup steers the receive chain. It runs the acquisition sequence from a
flush, watches one lock detector per loop, flushes and reacquires on a step
timeout, a loss of lock or a retune, detects fades from the DDC-output power
and reports them as windows of converter-beat tags, reports the spans in
which a loop was unlocked to nsy_llr in the same form, holds the loops over a
fade for a programmable maximum time, steps the front NCO in a coarse
frequency sweep and hands carrier drift back to it under lock, converts the carrier residual of nsy_cfe for laser retuning,
stamps each frame start with the system time, and keeps the statistics
counters.

nsy_sup is control logic and runs on every clock. Its lock detectors, step
timers and holdover timer count DDC-output beats (ticks), its fade detector
counts power samples, and everything else is stated in clocks. Every output
except the time log is a register.

Ports
-----

=======================  =====  =================  ===============================================
Port                     Dir    Type               Meaning
=======================  =====  =================  ===============================================
``clk``                  in     logic              450 MHz clock
``rst_n``                in     logic              asynchronous reset, active low
``time_in``              in     logic [63:0]       system time, sampled every clock
``csr_sup_cfg``          in     ``nsy_cfg_t``      the whole register set
``ain_sup_sts``          in     ``ain_sts_t``      AGC lock, converter-rate power
``ddc_sup_sts``          in     ``ddc_sts_t``      DDC-output beat strobe, index, tag and power
``pol_sup_sts``          in     ``pol_sts_t``      lag-one autocorrelation for the sweep
``tr_sup_sts``           in     ``tr_sts_t``       NCO step and TED power
``eq_sup_sts``           in     ``eq_sts_t``       CMA dispersion, Y row reload event
``cfe_sup_sts``          in     ``cfe_sts_t``      residual frequency and its variance
``cpe_sup_sts``          in     ``cpe_sts_t``      Viterbi-Viterbi magnitude
``fsy_sup_sts``          in     ``fsy_sts_t``      lock, state, frame start and its position
``llr_sup_sts``          in     ``llr_sts_t``      dropped codewords and erasures for the statistics
``sup_dp_fade``          out    ``fade_t``         fade window, broadcast to every unit
``sup_ain_ctl`` ...      out    ``*_ctl_t``        one control struct per datapath unit
``sup_llr_ctl``                                    also carries the unlock window for nsy_llr
``sup_csr_sts``          out    ``sup_sts_t``      state, lock flags, statistics, events
``freq_report_valid``    out    logic              ``freq_report`` holds a new value
``freq_report``          out    logic [31:0]       residual carrier offset, cycles per converter
                                                   sample x 2^32, signed
``stamp_valid``          out    logic              one clock per frame start
``stamp_frame``          out    logic [31:0]       frame number of the stamped frame
``stamp_time``           out    logic [63:0]       logged ``time_in`` of the frame's first beat
``stamp_frac``           out    logic [15:0]       mu of the frame's first symbol
=======================  =====  =================  ===============================================

Configuration fields
--------------------

nsy_sup reads ``csr_sup_cfg.sup`` (``sup_cfg_t``), ``csr_sup_cfg.mode``,
``csr_sup_cfg.retune``, ``csr_sup_cfg.stats_snapshot``,
``csr_sup_cfg.nco_freq``, ``csr_sup_cfg.ddc.dec_log2`` and
``csr_sup_cfg.tr.step_recip``. The
``sup_cfg_t`` fields other than ``acq_en`` are registered at the unit input,
so a write to a threshold, timeout, dwell, sweep, fade, holdover or hand-over
field applies one clock after it reaches the port. ``acq_en`` and the other
fields are used as they stand in the clock that uses them. Register addresses
and reset values are in the register map. Timeouts and the holdover maximum
count ticks. A timeout or holdover maximum of zero disables it.

=====================  =====  ==================================================
Field                  Width  Meaning
=====================  =====  ==================================================
``acq_en``             1      acquisition enabled, otherwise held in flush
``sweep_en``           1      run the sweep step, otherwise skip it
``loss_mask``          6      lock flags whose loss in TRACK restarts acquisition
``lock_dwell``         8      ticks a condition must hold to set a lock flag
``unlock_dwell``       8      ticks a condition must fail to clear a lock flag
``agc_timeout``        20     AGC step timeout
``sweep_timeout``      20     sweep step timeout
``timing_timeout``     20     timing step timeout
``cma_timeout``        20     CMA step timeout
``carrier_timeout``    20     carrier step timeout
``frame_timeout``      20     frame search step timeout
``timing_thresh``      16     timing lock when ``ted_power`` is at most this
``cma_thresh``         16     CMA lock when ``dispersion`` is at most this
``freq_thresh``        16     frequency lock when ``variance`` is at most this
``vv_thresh``          16     VV lock when ``vv_mag`` is at least this
``sweep_step``         32     front NCO step of the sweep, cycles per converter
                              sample x 2^32
``sweep_span``         32     largest sweep offset magnitude, same unit
``sweep_tol``          16     in-range limit, tangent of the lag angle x 2^16
``sweep_settle``       4      lag estimates discarded after a step
``fade_thresh``        16     onset level as a fraction of the reference x 2^16
``fade_hyst``          16     end level above the onset level, same unit
``fade_win``           4      detection window in power samples (0 acts as 1)
``fade_ref_shift``     5      reference time constant, 2^shift samples
``holdover_max``       24     ticks of fade after which lock is lost
``hand_thresh``        32     handover threshold on the magnitude of the nsy_cfe
                              frequency, cycles per symbol x 2^32, unsigned
                              (0 disables the handover, a value below 2^24
                              acts as 2^24)
``hand_step``          24     handover step of the front NCO, cycles per
                              converter sample x 2^32, unsigned
=====================  =====  ==================================================

Lock flags are numbered as in ``sup_sts_t.locks`` and ``loss_mask``: bit 0 AGC,
bit 1 timing, bit 2 CMA, bit 3 frequency, bit 4 VV, bit 5 frame.

Sequencer
---------

The sequencer has the states of ``sup_state_e``. It leaves reset in
``SUP_IDLE``, which asserts flush for exactly 256 clocks, and then enters
``SUP_AGC``. Each acquisition state waits for its lock condition, and the
loops of later steps run concurrently wherever they do not depend on an
earlier lock. One transition is taken per clock.

==================  ===============================================  ==================
State               Leaves when                                      Next state
==================  ===============================================  ==================
``SUP_IDLE``        256 clocks have passed and ``acq_en`` is set     ``SUP_AGC``
``SUP_AGC``         AGC flag set                                     ``SUP_SWEEP`` if
                                                                     ``sweep_en``, else
                                                                     ``SUP_TIMING``
``SUP_SWEEP``       an in-range sweep evaluation                     ``SUP_TIMING``
``SUP_TIMING``      timing flag set                                  ``SUP_CMA``
``SUP_CMA``         CMA flag set, in DP modes also equalizer         ``SUP_CARRIER``
                    settled
``SUP_CARRIER``     frequency and VV flags both set                  ``SUP_FRAME``
``SUP_FRAME``       frame flag set, equalizer and carrier loop       ``SUP_TRACK``
                    settled
``SUP_TRACK``       fade in effect                                   ``SUP_HOLDOVER``
``SUP_HOLDOVER``    fade no longer in effect                         ``SUP_TRACK``
==================  ===============================================  ==================

A restart sends the sequencer to ``SUP_IDLE`` from any state, which flushes
every datapath unit and begins the sequence again. Restart causes, in priority
order:

1. ``retune`` high (a one-clock pulse from nsy_csr, which applies the new mode
   registers four clocks later, in the third clock of the flush).
2. ``acq_en`` low. The sequencer stays in ``SUP_IDLE`` with flush asserted
   until ``acq_en`` is set, and then flushes for 256 more clocks.
3. Holdover expiry, in any state but ``SUP_IDLE``.
4. Loss of lock, in ``SUP_TRACK`` while no fade is in effect: a lock flag
   selected by ``loss_mask`` is clear. A fade in effect moves ``SUP_TRACK`` to
   ``SUP_HOLDOVER`` instead.
5. Step timeout, in ``SUP_AGC`` to ``SUP_FRAME``, or a failed sweep check in
   ``SUP_TIMING`` to ``SUP_FRAME`` (`Sweep check`_).

A state change to the next acquisition state takes precedence over a timeout
of the same clock. Causes 3 and 4 count in ``loss_count`` and raise
``ev_loss``, cause 3 also raises ``ev_expire``, and cause 5 counts in
``timeout_count`` and raises ``ev_timeout``. A retune clears nothing but the
sequencer, the sweep offset, the fade window and the lock flags. A restart of
causes 3 to 5 clears the same except the handover part of the sweep offset
(`Handover under lock`_), and it keeps the frame count (`Frame count
through a restart`_). Registers and statistics are untouched by a
restart.

Frame count through a restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A keep register is set in the clock in which a restart of causes 3 to 5 is
decided while ``fsy.fnum`` is not 0xFFFF_FFFF, that is once nsy_fsy has
numbered a frame since a flush that did not keep its count. It is cleared in
reset and in every clock in which ``retune`` is high or ``acq_en`` is low.
Clearing wins, and a restart before the first frame leaves the register as
it is. ``fsy.keep`` is the keep register one
clock later, like the flush outputs, so it is high through the flush of
every restart that nsy_sup makes on its own and low through the flush that
follows reset, a retune or ``acq_en`` low. nsy_fsy then keeps its frame
count through the flush (nsy_fsy chapter, Numbered count).
``fsy.coast_rate`` is ``tr.step_nominal >> min(dec_log2, 6)`` and
``fsy.coast_shift`` is ``min(dec_log2, 6)``. Both are registered from the
configuration while the sequencer is in ``SUP_IDLE``, which every restart
and retune passes through after the mode registers change. They therefore
change only in clocks in which the flush outputs are high. nsy_fsy registers
them at its input (nsy_fsy chapter).

While ``fsy.keep`` is high ``ain.flush`` and ``llr.flush`` stay low, also in
``SUP_IDLE`` and in ``SUP_AGC`` to ``SUP_CARRIER``. nsy_ain therefore goes on
counting its converter beats, by which nsy_fsy coasts through the flush
in real time and measures the time across it, and its AGC reacquires from the gain it holds. nsy_llr then goes on placing the coast
beats of nsy_fsy, which carry their frame numbers and are erased, so the
frames of the outage and of the reacquisition leave as erased codewords with
their own numbers. The unlock window stays open until the timing, CMA,
frequency and VV flags are set, so these codewords are erasures.

Step timer
~~~~~~~~~~

Each of ``SUP_AGC`` to ``SUP_FRAME`` has a step timer, set to zero on entry.
A tick in clock c is counted in clock c + 3 for the state then held by the
state register, provided the state register did not hold ``SUP_IDLE`` in any
of clocks c to c + 2 and the lock flags are not frozen in clock c + 3 (see
the lock detectors). A counted tick makes the timer t + 1, and if the state's
timeout is nonzero and t + 1 is at least the timeout, the sequencer restarts
in that clock. A fade and the guard after it pause the timer, and a fade
that lasts the timeout re-arms the fade detector instead (`Fade
detection`_). The timer saturates at 2^20 - 1.

Controls per state
~~~~~~~~~~~~~~~~~~

Every flush output (``sup_*_ctl.flush``) except that of nsy_llr is high
exactly while the state register holds ``SUP_IDLE``, one clock later, except
that ``ain.flush`` stays low while ``fsy.keep`` is high. A unit
clears its state on every clock in which its flush is high, whether or not a
beat is valid, because the units upstream of it are flushed too and deliver no
beats. ``llr.flush`` is also high in ``SUP_AGC`` to ``SUP_CARRIER``, so no
codeword leaves the block before carrier lock, except while ``fsy.keep`` is
high, when it stays low in every state and the codewords before carrier lock
are erasures.

``llr.unlock`` is the unlock window (`Unlock window`_). It is open while any
of the lock flags timing, CMA, frequency and VV (bits 1 to 4) is clear, in
every state, and in reset. The AGC flag is left out because the units behind
nsy_ain normalize the level, so a gain held at a limit does not make the
symbols unusable. The window is registered from the flags in the same clock
as ``sup_csr_sts.locks``, and its edges are the converter-beat tags of the
symbols that the flags describe. nsy_llr delivers every symbol whose tag falls
inside the window as an erasure. The frame delivered in ``SUP_FRAME`` (the
first, tentative frame) therefore carries LLRs only where those loops are
locked, and a flag that drops in any later state erases the symbols from the
one whose status first failed until the loop locks again.

Codewords delivered in ``SUP_FRAME`` can still carry decision errors when the
flags are set before the loops have settled, for example when the VV
condition holds for ``lock_dwell`` ticks while the carrier frequency sweeps
through its final value.

=================  ======  ======  ======  ======  ======  =======  ========  ========
Control            IDLE    AGC     SWEEP   TIMING  CMA     CARRIER  FRAME     TRACK
=================  ======  ======  ======  ======  ======  =======  ========  ========
``tr.track``       0       0       0       0       1       1        1         1
``eq.cma_en``      0       0       0       1       1       1        0         0
``eq.dd_en``       0       0       0       0       0       0        1         1
``eq.dd_wait``     1       1       1       1       1       1        not DD    not DD
``cfe.loop_en``    0       0       0       0       1       1        1         1
``cfe.track``      0       0       0       0       0       0        settle    settle
``llr.flush``      1       1       1       1       1       1        0         0
``llr.unlock``     open    flags   flags   flags   flags   flags    flags     flags
=================  ======  ======  ======  ======  ======  =======  ========  ========

In the ``llr.unlock`` row, "flags" means open while any of lock flags 1 to 4
is clear. In the ``cfe.track`` row, "settle" means high once the carrier loop has
run for its settle time, and in the ``eq.dd_wait`` row "DD" means the DD
start condition of `Gear shifting`_. ``SUP_HOLDOVER`` drives the
``SUP_TRACK`` values and in addition sets ``ain.hold``, ``pol.freeze``,
``tr.holdover``, ``eq.freeze``, ``cfe.holdover`` and ``fsy.hold``, which are
low in every other state. Units mark and hold on faded beats by the tag test,
so these levels only add the holdover behaviour that needs the sequencer's
view, and they release when the sequencer leaves ``SUP_HOLDOVER``.

With ``dec_log2`` of 4 or more (D = 16 to 64), ``cfe.loop_en`` follows the
state alone and stays high through a fade. nsy_cfe then adds its held rate h
once per faded window once h is complete and holds F before that (nsy_cfe
chapter, Holdover), so a Doppler ramp measured in the tracking gear is
followed through the fade. h is complete only after 65,536 symbols per
stream of clean windows in the tracking gear. With ``dec_log2`` below 4,
``cfe.loop_en`` is low in every clock that follows a clock with a fade in
effect, so nsy_cfe holds F. There the largest Doppler rate of the nsy_cfe
chapter moves the carrier less over a fade than the noise of h walks F. For
DP-QPSK at 9.8 dB and 2.5 GBaud a fade of 570 µs, inside the reset
``holdover_max``, spans 5,566 windows, and h with a standard deviation of
about 7.8·10^-7 cycles per symbol walks F by 4.3·10^-3 cycles per symbol,
against 4.6·10^-5 for 200 MHz/s held. ``dec_log2`` is taken in the clock in
which ``cfe.loop_en`` is registered.

``eq.ortho`` reinitializes a degenerate DP equalizer. It is high for exactly
256 clocks, from the clock after a clock in which ``fsy.degenerate`` is high
and was low in the clock before (or the state register held ``SUP_IDLE`` in the
clock before). The 256-clock count is cleared in every clock in which the
state register holds ``SUP_IDLE``, so ``eq.ortho`` is low from the clock
after, like the flush outputs, and a pulse cut short there does not resume.
A new rise within the pulse starts the 256 clocks again. The length
covers at least one nsy_eq beat at every decimation, and a repeated reload
within it is harmless.

Gear shifting
~~~~~~~~~~~~~

Each adaptive loop has an acquisition and a tracking setting, both held in
registers, and nsy_sup selects between them, so no register write is needed
between acquisition and tracking. A loop changes to its tracking setting when
its lock detector sets its flag in the acquisition step that waits for it, and
returns to the acquisition setting only through a flush, that is on
reacquisition (a restart) or a retune. ``SUP_HOLDOVER`` keeps the tracking
settings. A flag that clears in ``SUP_TRACK`` does not change a gear, and if the
flag is selected by ``loss_mask`` the restart that follows returns the gear.

=========  ======================  ========================  ===================================
Loop       Acquisition setting     Tracking setting          Changes to tracking
=========  ======================  ========================  ===================================
nsy_tr     ``kp_acq``, ``ki_acq``  ``kp_trk``, ``ki_trk``    timing flag set in ``SUP_TIMING``,
           (``tr.track`` low)      (``tr.track`` high)       with the entry to ``SUP_CMA``
nsy_eq     ``cma_step``,           ``dd_step``,              frequency and VV flags both set in
           ``cma_decim``           ``dd_decim``              ``SUP_CARRIER``, with the entry to
           (``eq.cma_en`` high)    (``eq.dd_en`` high)       ``SUP_FRAME``. DD-LMS within the
                                                             tracking setting: DD start
                                                             condition below
nsy_cfe    ``kf_acq``, ``kr_acq``  ``kf_trk``, ``kr_trk``    frequency and VV flags both set in
           (``cfe.track`` low)     (``cfe.track`` high)      ``SUP_CARRIER`` and the settle time
                                                             reached, from ``SUP_FRAME`` on
=========  ======================  ========================  ===================================

If the tick that completes the lock condition is in clock c, the state
register takes the next step in clock c + 4 and the gear control changes in
clock c + 5, the same clock in which ``sup_csr_sts.state`` shows the new state.
``eq.cma_en`` falls and ``eq.dd_en`` rises in the same clock. On a restart the
gear controls return to the acquisition values in the first clock of the
flush. nsy_tr samples ``track`` with each accepted beat and uses it for the
loop update of the next beat, and nsy_eq applies ``cma_en`` and ``dd_en`` to
the update of window j, sampled with beat j + 1, as their chapters state.

The carrier loop changes gear only after a settle time. A settle counter
counts the ticks with ``cfe.loop_en`` high on which the lock flags are not
frozen, so the ticks of a fade and of the guard after it are not counted,
since none of their windows is clean. A tick in clock c is counted in clock
c + 3 when ``cfe.loop_en`` is high and the lock flags are not frozen in that
clock, provided the state register did not hold ``SUP_IDLE`` in any of clocks
c to c + 3. The counter is cleared while the state
register holds ``SUP_IDLE``, that is by every flush. ``cfe.track`` rises in
``SUP_FRAME``, ``SUP_TRACK`` or ``SUP_HOLDOVER`` once the counter has
reached 8,191 ticks, which is 8,191 beats at 2 samples per symbol and 4,095
beats at 4, and then stays high until the flush. The earliest rise is two
clocks after the clock in which the 8,191st tick is counted.

The VV flag that completes carrier lock can be set while the loop is still
pulling in, and at that point its rate term holds part of the pull-in
transient. With the tracking gains that rate term decays 8 times more slowly
and the frequency error it leaves is 4 times larger. In
``test-top-dp-bpsk`` a gear change at the entry to ``SUP_FRAME`` without the
settle time lost carrier lock after a sweep step. The acquisition gains
settle a step of Rs/16 in about 2,230 beats (nsy_cfe chapter), and the
counter lets that transient end first at every sampling ratio. When the
counter has already expired at carrier lock, the gear changes with the entry
to ``SUP_FRAME``, in the same clock as ``eq.dd_en``.

The equalizer runs its tracking setting from the entry to ``SUP_FRAME``,
which is CMA tracking while ``eq.dd_wait`` is high and DD-LMS when it is low
and ``EQ.DD_LMS`` is set (the nsy_eq chapter). The DD update and the carrier
loops follow the same row output, and a DD start at carrier lock, while the
taps were still converging and nsy_cfe still ran its acquisition gains, lost
tracking in the SP-BPSK acceptance chain. The DD start therefore waits for
the carrier tracking gear and a settle time of its own. The carrier settle
counter counts from the entry to ``SUP_CMA`` and can expire before carrier
lock, so it alone does not keep the DD start away from carrier lock. A DD
settle counter counts the same ticks as the carrier settle counter (loop
enabled, flags not frozen) while the state register holds ``SUP_FRAME``,
``SUP_TRACK`` or ``SUP_HOLDOVER`` in the counting clock c + 3, is cleared
in every other state and expires at 8,191 ticks.

``eq.dd_wait`` is a register. It is low in clock k + 1 when in clock k the
state register holds ``SUP_FRAME``, ``SUP_TRACK`` or ``SUP_HOLDOVER``, the
``cfe.track`` value of clock k + 1 is high, the DD settle counter has expired
and the VV lock flag is set. This is the DD start condition, and
``eq.dd_wait`` is high in every other clock. The VV flag is part of it
because a VV flag that clears in ``SUP_TRACK`` restarts nothing with the
reset ``loss_mask``, and DD-LMS would keep updating on wrong decisions. The
equalizer then returns to CMA tracking until the flag is set again. The
equalizer gear itself (``eq.cma_en`` low, ``eq.dd_en`` high) does not depend
on ``EQ.DD_LMS`` and falls only with a flush. nsy_sup does not read
``EQ.DD_LMS``, which nsy_eq applies itself, so writing the bit during
tracking changes the setting of the next window, and a DD start after a
write begins with a settle in nsy_eq.

CMA runs concurrently with timing and the carrier loop starts with CMA
convergence (``cfe.loop_en``).

Settle detector
~~~~~~~~~~~~~~~

The CMA flag is set at a dispersion well above the noise floor, so the
equalizer can still be converging when frame lock is reached. In QPSK the
first frames of ``SUP_TRACK`` then carried several times the steady error
rate (``test-top-sweep-alias``, ``test-top-dp-swap``, ``test-top-dp-offset``),
and the DP-QPSK acceptance counted that transient as implementation loss.
The lock flags of the carrier loop can also be set while the loop still
pulls in. A settle detector therefore tells the sequencer when the
dispersion has levelled off and when the carrier loop has held its lock for
a while. ``SUP_FRAME`` waits for both, so ``SUP_TRACK`` comes only after the
equalizer and the carrier loop have settled, in every format. The frames
delivered in the meantime leave nsy_llr as in the rest of ``SUP_FRAME``.

The DP modes (``mode`` ``MODE_DP_BPSK`` or ``MODE_DP_QPSK``) also wait in
``SUP_CMA``. Their start taps separate the two polarizations only when the
channel happens to align them, and a row that carries the mix a X + b Y of
two unit-modulus QPSK streams (a^2 + b^2 = 1) has a dispersion of
8,192 a^2 b^2 without noise, at most 2,048, the reset ``cma_thresh``. The CMA
flag therefore does not show that the rows have separated. With the entry
to ``SUP_FRAME`` the equalizer changes to its tracking step, a quarter of
the acquisition step at the reset ``EQ``, and a mixed DP equalizer can hold
its dispersion there for thousands of clocks, a plateau that the block test
below takes for settled. ``SUP_CMA`` keeps the acquisition step until the
dispersion has levelled off. In SP modes the start taps already match the
pulse, and the CMA flag alone ends ``SUP_CMA``. After the wait of ``SUP_CMA``
the carrier and frame flags are usually set already, so ``SUP_TRACK`` can
follow ``SUP_FRAME`` within a few clocks. The first codewords after the
nsy_llr flush, whose LLRs are 0 until nsy_llr has completed its first noise
block (nsy_llr chapter), then leave in ``SUP_TRACK``.

The detector sums ``eq_sup_sts.dispersion`` over blocks of 1,024 ticks. A
tick in clock c is counted in clock c + 3 under the conditions of the step
timer, when the state register holds one of ``SUP_TIMING`` to
``SUP_HOLDOVER`` in clock c + 3 and ``eq_sup_sts.dispersion_valid`` is high
in clock c + 3, and it adds the ``dispersion`` of clock c + 3 to the block
sum. With the last tick of a block, the equalizer settled flag becomes true
when the CMA lock flag of that clock is set and the completed block sum B
plus B >> 4 is at least the sum of the block before it, that is when the
dispersion fell by less than about a sixteenth over the block, and false
otherwise. In every other clock in which the CMA lock flag is clear, the
settled flag becomes false. The completed sum is kept for the next
comparison. The flag is therefore false until two blocks have been counted
after the entry to ``SUP_TIMING``, and it holds the outcome of the newest
comparison made while the CMA flag is set. A DP dispersion that sits on a
plateau above ``cma_thresh`` near the equal-power mix passes the block test
before the rows separate, and the CMA flag sets in the fall that follows.
Only a comparison that includes the fall can then end ``SUP_CMA``. The
sums, unlike the flag, are kept when the CMA flag clears. The block
counter, both sums and the flag are cleared while the
state register holds ``SUP_IDLE``, ``SUP_AGC`` or ``SUP_SWEEP``. The
equalizer does not adapt in those states (``eq.cma_en`` and ``eq.dd_en``
low), so a flat dispersion there says nothing about convergence.

The carrier settled flag is set by a run counter of 11 bits. A tick of
clock c is taken in clock c + 3 under the conditions of the step timer, in
any state. The counter is cleared in every clock in which the state register
holds ``SUP_IDLE``, ``SUP_AGC`` or ``SUP_SWEEP``, or in which a tick is taken
while the frequency or the VV lock flag of that clock is clear. Otherwise
each tick taken adds one, up to 1,024, and the flag is set while the counter
holds 1,024. Ticks on which the flags are frozen neither count nor clear the
run. The carrier loop counts as settled in a clock in which the carrier
settled flag and the frequency and VV lock flags are set. A loop whose VV
condition fails for ``unlock_dwell`` ticks therefore starts the run again,
and ``SUP_TRACK`` does not begin while it does. Slips flagged by nsy_cpe do
not clear the run, because they come with the laser phase noise on a locked
loop as well. At 2 x 300 kHz and 28.125 MBaud (``test-top-stamp-d64``)
nsy_cpe flagged slips in ``SUP_FRAME`` so often that a run cleared by them
never passed 440 ticks.

A block of 1,024 ticks holds about 700 dispersion samples at 2.88 samples
per symbol. By estimate the sample of one lane has a relative spread of
about 1.4 at the QPSK acceptance SNR, so two block sums differ by about 8 %
from noise alone, and a fall of 20 % per block passes for settled in about
one comparison in twenty. The block is a compromise between that spread and
the wait, which is at least two blocks from the entry to ``SUP_TIMING`` and,
at D = 64, about 64 clocks per tick. Blocks of 2,048 ticks kept
``test-top-stamp-d64-narrow`` from ``SUP_TRACK`` within its 400,000 clocks,
and a comparison against no fall at all held SP-BPSK in ``SUP_FRAME`` for
over 18,000 clocks in ``test-top-chain`` while CMA tracking still lowered the
dispersion by a few percent per block. The acquisition step of a DP
equalizer brings the dispersion down within about two blocks, and the test
then needs the block after the fall and the one after that. In the ten DP
top-level tests (``test-top-dp-*``, ``test-top-dd-dp-*``) ``SUP_CMA`` ended
with the second to the fifth block after the entry to ``SUP_TIMING``, in
seven of them with the fourth. The wait is counted by the step
timers of ``SUP_CMA`` and ``SUP_FRAME``, so ``cma_timeout`` and
``frame_timeout`` must leave room for it. A return from ``SUP_HOLDOVER``
does not wait.

The block test suits the acquisition step. The SP modes reach ``SUP_FRAME``
before the wait and adapt at the tracking step from there, where a QPSK
equalizer that is still converging can lose less than a sixteenth of its
dispersion per block, so the wait can end before it has settled (known
issues).

Control timing
~~~~~~~~~~~~~~

A tick is a clock with ``ddc_sup_sts.beat_valid`` high. The detectors and the
sequencer form a fixed pipeline, so a decision is always seen at the same
distance from the tick that caused it.

==========================================  ================================
Event in clock c                            First clock with the result
==========================================  ================================
tick, status fields sampled                 c
lock flag updated by that tick              c + 3
sequencer state updated by that tick        c + 4
ctl outputs, ``sup_csr_sts.state`` updated  c + 5
``retune`` high                             state c + 1, flush c + 2
``acq_en`` low                              state c + 1, flush c + 2
sweep lag estimate (``lag_valid``)          evaluated in c + 5, when in
                                            range ``SUP_TIMING`` in the state
                                            register at c + 6, a step in
                                            ``sweep_offset`` at c + 7 and in
                                            ``freq``, ``freq_load`` and
                                            ``front_step`` at c + 8
last lag estimate of a sweep check block    taken in c + 1, restart decided
                                            in c + 13 when out of range,
                                            ``SUP_IDLE`` in the state register
                                            at c + 14
``cfe.freq`` sampled for a handover         ``freq``, ``freq_load`` and
                                            ``front_step`` at c + 3
new residual taken                          ``freq_report_valid`` at c + 6
``fsy_sup_sts.frame_start`` rises           ``stamp_valid`` at c + 4
==========================================  ================================

Each unit applies a control from the first of its own beats accepted at or
after the clock in which the control changes, as its own chapter states.

Lock detectors
--------------

Each detector turns a condition, evaluated once per tick from the status
fields sampled in the tick clock, into a lock flag with separate dwell times
for setting and clearing. Where a status has a valid qualifier, nsy_sup keeps
the value from the last clock in which the qualifier was high, and the
condition is false until the qualifier has been seen once since the last
flush. The held value and the record of the qualifier are cleared in every
clock in which the state register holds ``SUP_IDLE``, so only a qualifier
high in a later clock, up to the tick clock, counts.

=========  ==================================================================
Flag       Condition
=========  ==================================================================
AGC        ``ain.agc_locked``
timing     ``tr.ted_power <= timing_thresh``
CMA        held ``eq.dispersion <= cma_thresh`` (qualifier ``dispersion_valid``)
frequency  held ``cfe.variance <= freq_thresh`` (qualifier ``freq_valid``)
VV         ``cpe.vv_mag >= vv_thresh``
frame      ``fsy.locked``
=========  ==================================================================

The flag f and its counter n (8 bits) update on each tick from the condition
x: if x equals f, n becomes 0. Otherwise, with d = ``lock_dwell`` when f is
clear and d = ``unlock_dwell`` when f is set, f becomes x and n becomes 0 if
n + 1 >= d, and n becomes n + 1 if not. A dwell of 0 or 1 therefore follows
the condition on the next tick. A tick in clock c leaves every flag and counter
unchanged if the flags are frozen in clock c + 2. They are frozen while a fade
is in effect and for a guard of 256 ticks after it, counted on the ticks that
would update the flags, because beats of the fade still reach the detectors
after the end decision. The guard covers the latency from the DDC output to
the VV status of nsy_cpe at 4 samples per symbol (about 120 ticks), so the
status of faded beats never sets or clears a flag. The guard is cleared in
every clock in which the state register holds ``SUP_IDLE``. Flags and counters are held clear while the
state register holds ``SUP_IDLE``, and a tick in clock c updates them (in
clock c + 2) only if the state register holds another state in clocks c, c + 1
and c + 2. Thresholds are sampled one clock after the tick.

The reset thresholds follow the status scales of the units. ``vv_thresh`` is
512, half of the VV magnitude of a clean window at the reset ``win_len`` of 32
symbols and the nsy_eq output modulus of 256 (1,024). ``freq_thresh`` is
0xFFFF, so the frequency flag follows ``freq_valid`` alone, because the
``variance`` of nsy_cfe at low SNR overlaps its values at high SNR and gives
no useful lock test at a fixed threshold. Carrier lock then rests on the VV
flag.

Unlock window
~~~~~~~~~~~~~

The unlock window tells nsy_llr which symbols were taken while a loop was
unlocked. It has the form of a fade window (``fade_t``: ``active``,
``onset``, ``ended``, ``finish``) and the tag test of the interface chapter,
and it travels to nsy_llr as ``sup_llr_ctl.unlock``. It is open while
``active`` is set and ``ended`` is clear.

A status sampled on a tick describes symbols that left nsy_ddc some ticks
earlier. This age is fixed by the pipelines between nsy_ddc and the status,
which the unit chapters give in ticks before nsy_tr and in symbol beats after
it. One symbol beat spans S/2 ticks at S DDC-output samples per symbol. The
ages of the four flags that open the window are:

=========  =================================================  ===============
Flag       Status and the beat it describes                   Age A (ticks)
=========  =================================================  ===============
timing     ``ted_power``, window w, at nsy_tr input beat       22
           w + 19
CMA        ``dispersion``, nsy_eq input beat j, updated with   22 + 9 S/2
           beat j + 9
frequency  ``variance``, nsy_cfe window closed at beat c,      22 + 20 S/2
           updated 14 beats later
VV         ``vv_mag``, symbol 0 of the nsy_cpe output beat     22 + 49 S/2
=========  =================================================  ===============

The tables give 19 ticks from the DDC-output beat to the nsy_eq input. The
base of 22 ticks for CMA, frequency and VV adds the registers between the
units, which the tables leave out. It was measured as the lag of the
nsy_cpe output beat behind the newest tick in ``test-top-unlock-align``,
89 to 93 ticks (mean 92.3) at S = 2.88, where the tables give 89.6. The
timing age was not measured.

nsy_sup forms A from ``tr.step_recip`` (S x 2^16) as
a + ((b x ``step_recip`` + 2^16) >> 17) for the table entry a + b S/2. One
tick spans 2^n converter beats, n = min(``dec_log2``, 6), so a tick whose
DDC-output beat (``ddc_sup_sts.beat_tag``) has tag t0 describes the symbols
of tag t0 - A x 2^n (modulo 2^16).

Each of the four flags keeps an edge tag. A flag changes on the last tick of
a run of ``unlock_dwell`` ticks (clearing) or ``lock_dwell`` ticks (setting)
whose condition differs from the flag, as in the lock detectors above. The
edge tag is then t0 - A x 2^n, with t0 the tag of the first tick of that
run, so a dwell of 0 or 1 takes the tag of the changing tick itself. The
dwell therefore delays the decision but not the edge. A tick on which the
flags are frozen changes neither a flag nor a dwell count, but its tag
becomes the first tag of the run, so a run that spans a fade or its guard
takes its edge from the last frozen tick and no edge is older than the
fade. The edge tag is registered with its flag, and edge tags are cleared
with the flags.

The window is updated in every clock k from the flags and edge tags of clock
k and shown from clock k + 1. A flag *falls* in clock k when it is clear in
clock k and was set in clock k - 1, and *rises* when the reverse holds. An
edge tag e comes before a tag x when (x - e) modulo 2^16 is in [1, 2^15].
t is the tag of the newest tick whose flag update is complete. The onset is
kept inside the tag range as for fades: o(k) is t - 16,384 while the window
has not ended since rule 1 last applied, and also when t is 24,576 to 32,767
tags after ``onset``. Otherwise o(k) is ``onset``. The first of these rules
that applies is taken:

1. If the state register held ``SUP_IDLE`` in clock k - 1, the window becomes
   open with ``onset`` and ``finish`` at t - 16,384. Until the window ends,
   rule 2 keeps the onset 16,384 tags behind the newest tick, which covers
   every beat in flight whether or not the tags restart with the flush. No
   tick completes its flag update while the state register holds
   ``SUP_IDLE``, so t stands still in the flush and the onset trails by up
   to 256 more ticks until the first ticks after it are counted.
2. If any of the four flags is clear and the window is open, ``onset``
   becomes the earliest edge tag of the falling flags if that comes before
   ``onset``, and o(k) otherwise. ``finish`` becomes the latest of its value
   and the edge tags of the rising flags, or the new ``onset`` if that is
   later, so ``finish`` never comes before ``onset``.
3. If any of the four flags is clear and the window is not open, ``active``
   is set and ``ended`` cleared. If ``active`` was clear, ``onset`` and
   ``finish`` both become the earliest edge tag of the falling flags. If the
   window was still held after an end, ``onset`` becomes the earlier of its
   value and that edge tag, as in rule 2, and ``finish`` becomes the new
   ``onset``.
4. If none of the four flags is clear and the window is open, ``ended`` is
   set and ``finish`` becomes the latest of its value and the edge tags of
   the rising flags.
5. If the window is held after an end and t is H = 2^(8 + min(n, 6)) to
   2^15 - 1 tags after ``finish``, the window is closed (``active`` and
   ``ended`` cleared). H is the hold of the fade window.
6. If the window is held after an end, ``onset`` becomes o(k), and
   ``finish`` becomes o(k) if it would otherwise come before it.

The age A x 2^n and H are registered from ``step_recip`` and ``dec_log2``
of the clock before the one that uses them. A window that stays open for
long keeps its onset within the tag range by rule 2, since rules 2 and 3
move the onset only to edges that are at most a few hundred ticks old.

The window is open in exactly the clocks in which a flag of bits 1 to 4 was
clear in the clock before, and in reset, so its open state is the erase level
of earlier releases and changes at the same time. Only its edges are new.

Fades and the unlock window are independent, and nsy_llr erases a symbol
inside either. The flags are frozen during a fade and its guard, so a window
that is open when a fade starts stays open through it with its onset, and no
window opens or ends on faded status. The guard also hides the status of the
first symbols after the fade. A loop that does not relock after a fade is
seen only from the first tick after the guard, so its window opens at that
tick less the age, about 256 - A ticks after the end decision (163 ticks or
about 900 symbols for VV at S = 2.88). The symbols between the fade's ``finish``
and that edge keep their LLRs.

The edges land on the symbols that the flags describe only if the window
reaches nsy_llr before them. A symbol of the DDC-output beat of tick c
reaches the nsy_llr input about 22 + 57 S/2 ticks after tick c. The margin
M of a flag is that latency less its age: 57 S/2 (timing), 24 S (CMA),
37 S/2 (frequency) and 4 S (VV) ticks. The change of a flag is decided d - 1
ticks after the edge tick (d the dwell) and reaches nsy_llr 5 clocks later.
When (d - 1) ticks plus 5 clocks exceed M, the symbols of the excess still
pass with the old decision, that is with LLRs after an onset and as erasures
after an end. At D = 1 a tick can come in every clock, and the misses at the
reset dwells (``unlock_dwell`` 64 at the onset, ``lock_dwell`` 16 at the end)
are, in ticks:

=========  ==============  ==============  ==============
Flag       S = 2           S = 2.88        S = 4
=========  ==============  ==============  ==============
timing     11 and 0        0 and 0         0 and 0
CMA        20 and 0        0 and 0         0 and 0
frequency  31 and 0        15 and 0        0 and 0
VV         60 and 12       57 and 9        52 and 4
=========  ==============  ==============  ==============

With the two ticks of lag variation below as slack, the VV window is
aligned at both edges with both dwells at most 4 from S = 2.5 and at most 2
at S = 2.

Where it is aligned, the window erases whole symbol beats, tested by the tag
of symbol 0, and its edges are placed to one tick. The ages are fixed, while
the lag of a beat behind the newest tick varies with the gaps of the
converter input by up to two ticks either way. An edge therefore lies
within 8 + 48/S symbols (at most 32) of the first symbol whose status failed
or passed. The ages count pipeline stages only. ``ted_power``, the
dispersion and the variance are smoothed, which delays their response to a
change of the symbols by their own time constants, and that delay is not
taken off. The frequency age is counted from the close of the nsy_cfe
window, so its edges can lag by up to one window length in addition. The VV
magnitude is a window centred on its symbol and has no such delay.

Acquisition budget
------------------

The first good frame must arrive within two frame periods plus 65,536
symbols of the end of the flush. The symbols before frame search are allotted
as follows.

=================================================  =======
Step                                               Symbols
=================================================  =======
AGC                                                4,096
sweep                                              16,384
timing and CMA, concurrent                         16,384
carrier (frequency and VV lock)                    16,384
pipeline latency, DDC output to nsy_fsy            2,048
lock dwell, six detectors at the reset dwell       2,048
total                                              57,344
=================================================  =======

The remaining 8,192 symbols are margin. Frame search then finds a preamble
within one frame period and delivers that frame at once. The settle wait of
``SUP_FRAME`` follows the first delivered frame and is not part of this
budget. In the DP modes the settle wait of ``SUP_CMA`` comes before frame
search and lasts about four blocks of 1,024 ticks from the entry to
``SUP_TIMING``, 32,768 symbols at S = 2, with the carrier loop running
meanwhile. That is the timing and CMA allotment and the carrier allotment
together when the carrier step then ends within its lock dwell. A CMA flag
that sets late in the wait, after a plateau above ``cma_thresh``, can cost
one more block (8,192 symbols at S = 2), because only a comparison made
while the flag is set counts, and that block takes the margin. With
``EQ.DD_LMS`` set, frames are delivered in the CMA tracking setting until
the DD start, which comes at least 8,191 ticks after carrier lock (65,528
symbols at S = 2) and is not part of this budget.

Timeouts count ticks, and one tick is 16 DDC-output samples, which is 16/S
symbols at S samples per symbol. The reset values of the timeouts other than
``cma_timeout`` are the allotment at S = 2 (8 symbols per tick), and
``cma_timeout`` leaves room for eight blocks of the settle wait of the DP
modes. At S = 4 software doubles them to keep the same allotment in symbols.

=====================  ===========  ==========================================
Timeout                Reset value  Symbols at S = 2
=====================  ===========  ==========================================
``agc_timeout``        512          4,096
``sweep_timeout``      2,048        16,384
``timing_timeout``     2,048        16,384, shared with CMA
``cma_timeout``        8,192        65,536 after timing lock, settle wait
                                    of the DP modes included
``carrier_timeout``    2,048        16,384
``frame_timeout``      65,536       524,288, two frames of the largest length
=====================  ===========  ==========================================

Front NCO and sweep
-------------------

``sup_ddc_ctl.freq`` is always ``nco_freq + sweep_offset`` modulo 2^32, one
clock after those values. ``freq_load`` is high in the first clock after flush
falls, and it stays high in each following clock as long as ``ddc_sup_sts.freq``
in the clock before differed from ``freq`` in that clock, because nsy_ddc takes a load only
with an accepted input beat and the converter input may have gaps. Unlike the
loads of a step, those of this first run can come in consecutive clocks. Repeating
the same frequency at the start of acquisition is harmless, since nsy_cfe was
just flushed and ``front_step`` is zero. A sweep step raises ``freq_load`` in
the clock in which the step appears on ``freq``, and the load is repeated
until the front NCO has taken it exactly once, as for a handover step
(`Handover under lock`_), so that nsy_cfe compensates it once. ``sup_cfe_ctl.front_step``
holds the signed change of ``freq`` made by the latest sweep or handover step
and is zero after a flush. In the first clock with ``cfe.flush`` high it still
shows the latest step, also a step made in the clock in which the restart is
decided, and it is zero from the second clock of the flush until the next
step.

``sweep_offset`` is the sum of a sweep part, which the sweep steps move and
the ``sweep_span`` clamp applies to, and a handover part, which only the
handover steps move. A flush clears the sweep part. The handover part is
cleared in every clock in which ``retune`` is high or ``acq_en`` is low, and
kept otherwise, so a restart by a loss of lock, a holdover expiry or a step
timeout reacquires around the frequency that the handover had reached.

The sweep runs only in ``SUP_SWEEP``. It evaluates each lag-one
autocorrelation estimate of nsy_pol, ``L = lag_re + j lag_im``, taken in a clock
with ``lag_valid`` high. The estimate is in range when::

  lag_re > 0  and  |lag_im| * 2^16 <= lag_re * sweep_tol

with both products exact (the magnitude of ``lag_im`` as a 32-bit unsigned
value). A settle counter is loaded with ``sweep_settle`` in every clock in
which the state register does not hold ``SUP_SWEEP``. An estimate of a
``lag_valid`` clock c is evaluated in clock c + 5 if the state register
holds ``SUP_SWEEP`` then. Each evaluation does one of the following:

1. If the settle counter is nonzero, it is decremented and the estimate is
   discarded. An estimate whose decision falls in the clock after a step
   decision is discarded without counting, so that every step starts from the
   offset left by the previous one.
2. Else, if the estimate is in range, the sequencer enters ``SUP_TIMING``.
3. Else the offset steps to o' = o + ``sweep_step`` if ``lag_im >= 0`` or to
   o' = o - ``sweep_step`` if not, clamped to [-``sweep_span``,
   +``sweep_span``] as signed 32-bit values. ``front_step`` becomes o' - o, the
   settle counter is loaded with ``sweep_settle``, or with 1 if
   ``sweep_settle`` is 0, and ``freq_load`` is pulsed.

An estimate whose decision falls in a clock in which a fade is in effect is
discarded, and in every such clock in ``SUP_SWEEP`` the settle counter is
loaded with ``sweep_settle``, or with 1 if ``sweep_settle`` is 0. No step is
made and the sweep does not end in a fade, and at least one estimate after
it is discarded. nsy_pol discards every lag window with a faded beat,
because the lag-one correlation of filtered noise alone has an angle near
zero and would pass the in-range test, so during a dropout no estimate
arrives. Windows that close before the onset decision reaches nsy_pol are
not masked, so a dropout that starts in the sweep can still end it on the
window that closes within the N + 4 power samples before the decision.

At least one estimate is discarded after every step, because the lag window
that follows a step has been summed mostly before the new frequency reached
nsy_pol. A ``sweep_settle`` of 0 only removes the wait at the entry to
``SUP_SWEEP``.

``sweep_tol`` is taken two clocks after the ``lag_valid`` clock, and
``sweep_step``, ``sweep_span`` and the offset o in the clock of the
evaluation.

nsy_ddc mixes by exp(-j 2 pi freq n / 2^32) and nsy_pol forms L as the sum
of z[n] conj(z[n-1]), so a positive residual gives a positive ``lag_im`` and is
removed by raising ``freq``. A sweep that does not converge is ended by
``sweep_timeout``. The sweep is a coarse step search of acquisition only.
Outside ``SUP_SWEEP`` the front NCO moves only by the handover steps below.

The lag-one angle is taken between DDC-output samples, which are closer than
a symbol, and the pulse shape makes its expected value independent of the
data. The sweep therefore finds the offset without the Rs/4 ambiguity of the
QPSK fourth-power estimator, up to half the DDC-output sample rate. Each
sweep step is still removed from F in nsy_cfe, but while ``cfe.track`` is low
nsy_cfe reduces F to the estimator range (±Rs/8 for QPSK), and the loop
measures the offset modulo Rs/4. F therefore settles at the residual left by
the sweep, and the alias is resolved, provided the sweep ends with that
residual inside ±Rs/8. In ``test-top-sweep-alias`` (SP-QPSK at 2.5 GBaud,
carrier at Rs/5) the sweep ended with 162.5 MHz (0.065 Rs) left, outside
the nominal in-range window of 112.5 MHz at 2.88 samples per symbol. Noise
that the halfband filters correlate between neighbouring samples pulls the
lag angle towards zero and is the likely cause, but this has not been
measured.

The in-range window spans 2 atan(``sweep_tol`` / 2^16) of lag angle, and one
step moves the lag angle by 2 pi ``sweep_step`` 2^n / 2^32 at decimation 2^n.
The step must be smaller than the window, or the sweep can jump across it.
The reset values (a step of Rs/32 and a window of about Rs/32 either side at
D = 1 and 2 samples per symbol) meet this.

Sweep check
~~~~~~~~~~~

A sweep that runs on noise after a restart in a complete loss ends on an
estimate that tells nothing about the signal. When the signal returns, its
residual can lie outside the range of the carrier loop, ±Rs/8 in the QPSK
modes and ±Rs/4 in the BPSK modes (nsy_cfe chapter), and the loop then
locks on an alias, a quarter of the symbol rate off in QPSK and half of it
in BPSK, with its flags set. The lag-one angle has no such ambiguity. The
sweep check therefore measures the residual again after the sweep with an
average of 16 lag estimates, and restarts the acquisition when it disagrees
with the frequency of the locked carrier loop by half the alias spacing or
more.

The check is *active* in a clock in which the state register holds
``SUP_TIMING``, ``SUP_CMA``, ``SUP_CARRIER`` or ``SUP_FRAME``, ``sweep_en``
is set and no fade is in effect. It keeps a block count k (4 bits) and the
signed block sums Br and Bi (36 bits, exact), all three cleared in every
clock in which the check is not active. The estimate of a ``lag_valid``
clock c is taken in clock c + 1 if the check is active in clock c + 1.
Taking an estimate adds ``lag_re`` and ``lag_im`` of clock c to Br and Bi
and adds one to k. When k was 15 before the estimate, the estimate completes
a block: the block is B = Br + j Bi including this estimate, and k, Br and
Bi become zero in the same clock. Estimates that are not taken are lost, so
a block holds 16 estimates taken without a clock of inactivity between them.

The block angle a is the angle of B by the normalization and the vectoring
CORDIC of the nsy_cfe chapter with 18-bit angles and I = 14 iterations,
read as a signed value in [-2^17, 2^17) with 2^18 for one turn, that is one
cycle per DDC-output sample. With ``step_recip`` (S x 2^16), ``cfe.freq``
(F, signed, cycles per symbol x 2^32) and the frequency and VV lock flags
all taken in clock c + 11, the distance to the loop is::

  r = (a * (step_recip >> 3)) mod 2^31         2^-31 cycles per symbol
  d = (2 r - F) mod 2^32, read as signed        2^-32 cycles per symbol

The block fails when both lock flags were set in clock c + 11 and
|d| >= 2^29 in ``MODE_SP_QPSK`` and ``MODE_DP_QPSK`` or |d| >= 2^30 in
``MODE_SP_BPSK`` and ``MODE_DP_BPSK``, with ``mode`` taken in clock c + 12.
A block completed while either flag is clear decides nothing. A failing
block whose last estimate has its ``lag_valid`` in clock c fails the check
in clock c + 13, whatever happens to the block sums meanwhile. If the state
register holds ``SUP_TIMING`` to ``SUP_FRAME`` in clock c + 13, the
sequencer restarts in that clock as a step timeout (cause 5):
``timeout_count`` counts, ``ev_timeout`` and ``ev_reacq`` are raised, the
frame count and the handover part of the sweep offset are kept, and a step
timeout of the same clock makes the same single restart. Causes 1 to 4
take precedence, and a state change to the next acquisition state in clock
c + 13 takes precedence too, in which case the failure is dropped and the
next block decides. A failure in any other state is ignored. A fade that
begins between the last estimate and clock c + 13 does not cancel the
failure, since the block was summed before it.

nsy_ddc mixes by exp(-j 2 pi freq n / 2^32) and the derotator of nsy_cfe
rotates by -F, so both a positive lag angle and a positive F mean a carrier
above the front NCO, and a correct lock gives d near 0. The check does not
run with ``sweep_en`` clear, because the restart would place the front NCO
at the same frequency again. A fade clears the block, so no block mixes the
two sides of a fade, and nsy_pol drops the lag windows with faded beats.
In a complete loss the lock flags stay clear, so blocks of noise decide
nothing.

In DP-QPSK at an Es/N0 of 12 dB and 2.88 samples per symbol the lag angle
of one window scatters with a standard deviation of about 0.045 rad (0.02
Rs), and a block of 16 with about 0.011 rad (0.005 Rs), mostly from the
data rather than the noise. A correct lock therefore lies about 25 standard
deviations of a block inside the limit, and a lock on an alias as far
outside it, at any Doppler rate that the loop tracks, because F and the lag
angle follow the carrier together. The frequency that F reports is the
mean over a window of nsy_cfe and the block spans up to 4,096 symbols, so
at the largest Doppler rate of the nsy_cfe chapter the two differ by about
10^-3 cycles per symbol, far below the limit.

A block spans 16 lag windows of N nsy_pol output beats of 16 samples each,
that is 8,192 DDC-output samples at the reset N of 32, or 2,048 to 4,096
symbols at 4 to 2 samples per symbol. After the carrier flags set on an
alias, the first block that completes with them set fails, at most two
blocks and the pipeline of nsy_pol later, 16,384 / S symbols. The flush
takes another 4,096 / S symbols at D = 1 and fewer at higher decimation.
Against the 8,192 symbols of margin in the acquisition budget below, the
two fit from S = 2.5 up, and at S = 2 they exceed the margin by up to
2,048 symbols. A larger ``acc_log2`` lengthens the blocks in proportion.
A lock that the loop resolves never waits for the check, because the check
holds no step back.

Handover under lock
~~~~~~~~~~~~~~~~~~~

In tracking nsy_cfe no longer reduces F to the estimator range, so a Doppler
ramp would carry the residual towards the edge of that range (±Rs/8 for QPSK,
±Rs/4 for BPSK) and past it. nsy_sup therefore moves the front NCO in small
steps towards the carrier while the carrier loop is locked. Each step is
marked by nsy_ddc, and nsy_cfe removes it from F on the marked beat, so the
derotator frequency seen by the symbols does not change and the loop sees
only the residual shrink by the step. The front NCO then carries the drift
and F stays within the threshold.

The handover samples F = ``cfe.freq`` (signed, cycles per symbol x 2^32) in
each clock c in which all of the following hold:

- the state register holds ``SUP_TRACK``,
- ``cfe.track`` is high,
- the lock flags are not frozen, so no fade is in effect and the guard after
  a fade has ended,
- ``cfe.freq_valid`` is high,
- no handover step is in flight.

The sample is a candidate when ``hand_thresh`` is nonzero, the step s below
is nonzero and |F| > max(``hand_thresh``, 2^24), with |F| as a 32-bit
unsigned value. A candidate becomes a step in clock c + 1 if the state
register still holds
``SUP_TRACK`` and the flags are still not frozen. Otherwise it is dropped.
The step size is::

  s = min(hand_step, 2^(22 - n))        n = min(dec_log2, 6)

taken in clock c. The limit 2^(22 - n) is Rs/256 at the lowest symbol rate
of the decimation band (4 samples per symbol at the nsy_tr input, Rs =
f_conv / 2^(n+2)), so no value of ``hand_step`` can move the front NCO by
more than Rs/256 at any symbol rate that the decimation allows. At the top
of the band (2 samples per symbol) the limit is Rs/512. The reset value of
``hand_step`` is 2^22, the limit at D = 1. A step is therefore at most 2^24
(Rs/256) at the symbol rate, and the floor of 2^24 on the threshold keeps a
step from carrying F across zero, which would make the front NCO step back
and forth with no Doppler at all.

A step raises the handover part of the sweep offset by s when F is positive
and lowers it by s when F is negative, modulo 2^32.
``front_step`` becomes +s or -s, and ``freq`` and ``front_step`` appear on the
ctl outputs in clock c + 3 together with one ``freq_load``. The sign follows
the sweep, because a positive residual is removed by raising ``freq``.

A handover step must be applied by nsy_ddc exactly once, or nsy_cfe would
remove it twice or not at all. ``freq_load`` of a handover step is therefore
repeated every other clock until ``ddc_sup_sts.freq`` equals ``freq``, never
in two consecutive clocks, since a load taken with an accepted input beat is
seen in ``ddc_sup_sts.freq`` in the next clock. The step is confirmed in the
first clock after a load in which ``ddc_sup_sts.freq`` equals ``freq``. Sweep
steps are loaded by the same rule, because a lost load of the last sweep step
would leave the front NCO one step short of ``freq``, and the first handover
load would then apply that step without compensation.

A step is in flight from the candidate clock until 256 ticks after its
confirmation, and no sample is taken meanwhile. The hold counts the ticks
counted after the confirmation clock, a tick of clock t in clock t + 3 as for
the step timer, whether or not the flags are frozen. ``hand_busy`` falls, and
a sample can be taken, in the clock after the clock in which the 256th of
them is counted. With a tick in every clock that is 257 clocks after the
confirmation clock. ``front_step`` keeps its
value for that time, because nsy_cfe samples it with the marked beat. The
hold covers the latency from the DDC output to nsy_cfe (under the 120 ticks
estimated to the VV status of nsy_cpe at 4 samples per symbol) and the next
report of F, which then includes the step. Ticks count while a fade is in
effect, but no sample is taken until the guard after the fade has ended, so
no step is made in a fade. ``sup_csr_sts.hand_busy`` is high while a step is
in flight, from the clock after the candidate clock.

A restart wins over a step. No load is made while the state register holds
``SUP_IDLE``, so a step promoted in the clock in which a restart is decided
never reaches ``freq_load``, and the flush ends a step in flight and clears
``front_step``. A step promoted before the state register holds
``SUP_IDLE`` stays in the handover part, and the load after the flush
applies it with nsy_cfe flushed, unless a retune or ``acq_en`` low cleared
the part.

The handover follows a ramp of up to one step per in-flight time, which is
s S / 4096 cycles per symbol squared with s in cycles per symbol and S
samples per symbol at the nsy_tr input, about 1.9e-6 at S = 2.88 and D = 1
with the reset step. On a steeper ramp F moves beyond the threshold at the
difference of the two rates. ``hand_thresh`` must be well inside the estimator range
of the mode, so that F never reaches the range edge between steps. The reset
value, 2^27 (Rs/32), is a quarter of the QPSK range and an eighth of the
BPSK range.

A marked beat leaves a phase step of up to 2 pi s 7 (s in cycles per symbol),
because nsy_cfe removes the step for the whole beat while it reached the
symbols of the beat at different samples. A marker that nsy_tr moves onto
the beat after a slip drop adds the 8 dropped symbols, up to 2 pi s 15. Slips
occur only at 2 samples per symbol, where s is at most 2^-9, so the step is
below 0.19 rad, well inside the range of the nsy_cpe unwrap.

The handover and an outer loop that retunes the laser from ``freq_report``
act on the same error. Where the laser is retuned continuously,
``hand_thresh`` must be 0, which takes effect at the next frame boundary like
every tunable, or the laser loop must act on ``sweep_offset`` plus
``freq_report`` instead.

Frequency report
----------------

A new residual is taken in each clock in which ``cfe.freq_valid`` is high and
either ``cfe.freq`` differs from its value in the previous clock or
``freq_valid`` was low in the previous clock. nsy_sup then takes
F = ``cfe.freq`` (signed 32-bit, cycles per symbol x 2^32), S = ``tr.step``
(unsigned 32-bit, symbols per DDC-output sample x 2^32) and
n = min(``ddc.dec_log2``, 6) from that clock and reports::

  freq_report = (F * S + 2^(31+n)) >>> (32 + n)

with the 64-bit product exact and the result taken to 32 bits, which cannot
overflow because S < 2^32. This is the residual in cycles per converter sample
x 2^32 with round-half-up. ``freq_report_valid`` is high for one clock 6
clocks after the clock in which the residual was taken, and ``freq_report``
holds its value until the next report. ``sup_csr_sts.freq_report`` carries
the same value.

``sup_csr_sts.freq_held`` tells software that ``freq_report`` does not hold a
measured value. It is set in reset and in the clock after every clock in
which the lock flags are frozen (a fade in effect or the 256-tick guard after
it) or the state register holds ``SUP_IDLE``. It is cleared in the clock of a
``freq_report_valid`` whose residual was taken in a clock with the flags not
frozen and the state register outside ``SUP_IDLE``, unless it is set in that
clock, and it keeps its value otherwise. Setting wins, so a report taken
before a fade that arrives once the fade is in effect leaves the bit set.
Below D = 16 nsy_cfe holds F through a fade, so a held value is the
frequency of the last clean window. From D = 16 up, F follows the held rate
once it is complete, so the reports taken in the fade and the guard are
extrapolated values, and each of them leaves ``freq_held`` set. Windows with
faded beats can still change F after the end
decision, and the guard covers the latency of those beats to nsy_cfe. After
a restart the report keeps the residual of the previous lock, which no longer
adds up with the sweep offset, until the loop reports again.

Under lock the carrier offset from ``nco_freq`` is the sweep offset plus
``freq_report``. The two are taken at different points of the chain, so from
a handover load until the marked beat has reached nsy_cfe and been reported,
their sum is off by the step in flight. The sum holds whenever
``hand_busy`` is low.

Fade detection
--------------

The detector works on the power of each DDC-output beat
(``ddc_sup_sts.beat_power``, 24-bit unsigned, with ``beat_tag``), because at
low symbol rates the converter-rate power is dominated by out-of-band noise
and cannot see a fade. It is enabled in ``SUP_SWEEP`` to ``SUP_HOLDOVER``
and cleared in the other states, so AGC settling never looks like a fade.

The detector is a pipeline of four power samples. Sample k is captured with
the reference R (32-bit unsigned, 8 fractional bits) as it stands in the clock
of its arrival, and it is decided in the clock in which sample k+4 arrives. R
is therefore the reference after the decision of sample k-5, and zero for the
samples captured before the first decision. The samples are numbered from 0
at the first DDC-output beat after the detector is enabled. With
p = ``beat_power``, r = R >> 8 (24 bits), th = ``fade_thresh`` and
hy = ``fade_hyst``::

  low  = p * 2^16 <  r * th
  high = p * 2^16 >= r * (th + hy)      (th + hy as a 17-bit sum)

For sample k, th is taken in the clock in which sample k+1 arrives and
th + hy is the sum registered from the values of the clock before, so a
change of either field reaches the end level one clock after it reaches the
onset level.

The decision of sample k, with its tag t and N = max(``fade_win``, 1), with
``fade_win`` and ``fade_ref_shift`` taken in the clock of the decision:

1. If R has not been initialized since the detector was enabled, R becomes
   p * 2^8 and no other step is taken.
2. If no fade is open (``active`` clear or ``ended`` set), a run of consecutive
   low samples is counted. The tag of its first sample is kept. When the run
   reaches N, the fade opens: ``active`` is set, ``ended`` is cleared,
   ``onset`` becomes the kept tag, ``ev_fade_on`` is raised and ``fade_count``
   increments. A fade that opens while an ended window is still held keeps the
   earlier ``onset``, so the window is reopened rather than replaced.
3. If a fade is open, a run of consecutive high samples is counted in the same
   way, and when it reaches N, ``ended`` is set, ``finish`` becomes the kept
   tag and ``ev_fade_off`` is raised.
4. A sample that does not continue a run resets the run to zero.
5. R is updated only when no fade is open after this decision and the sample
   is not low::

     R' = R - (R >> s) + ((p * 2^8) >> s)        s = fade_ref_shift

   Both shifts truncate (a deviation from the rounding rule, which keeps the
   update to one add and one subtract per clock).
6. In a decision that neither opens nor ends a fade, the window is kept
   inside the tag range. While ``active`` is set, whether or not ``ended``
   is, and (t - ``onset``) mod 2^16 is
   in [24,576, 32,768), ``onset`` becomes t - 16,384. This is the rule of the
   interface chapter with t, the tag of the decided DDC-output beat, standing
   for the newest converter tag. t lags the newest tag at nsy_ain by the
   nsy_ddc latency and four DDC-output beats, under 1,000 converter beats at
   D = 64, so the newest beat stays within 32,768 of ``onset`` and every beat
   in flight stays after it. When ``ended`` is set and
   (t - ``finish``) mod 2^16 is in [H, 2^15), the window is closed
   (``active`` and ``ended`` cleared), since no beat of the fade is still in
   flight. H is 2^(8 + n) tags with n = min(``dec_log2``, 6), which is 256
   DDC-output beats at every decimation, with ``dec_log2`` taken in the clock
   of the decision. A
   symbol beat spans at most two DDC-output beats, so H covers 128 symbol
   beats of latency between nsy_ddc and the last unit that tests the tags
   (nsy_fsy).

The beat power spans the whole DDC output band and both polarizations, so
noise sets a floor under the ratio that a fade can reach. In SP modes with
noise n relative to the signal power in that band, a fade of depth a (as a
power ratio) gives p/r = (a + n)/(1 + n). At Es/N0 11 dB a 10 dB fade reads
about 0.38 at D = 1 (2.88 samples per symbol) and about 0.45 at D = 64 (4
samples per symbol at the DDC output). The reset levels are therefore an
onset of 0.5625 (``fade_thresh`` 0x9000) and an end of 0.6875
(``fade_hyst`` 0x2000), which leaves the 10 dB fade below the onset at both
ends of the rate range and the unfaded signal, with its beat-to-beat spread,
well above it. At a lower Es/N0 the floor rises. The mean ratio of a 10 dB
fade at D = 1 reaches the onset level at Es/N0 7.4 dB, and the run of N low
samples becomes unreliable before that.

The noise share n grows with the samples per symbol at the DDC output, which
lie between 2 and 4 in every decimation band, so the levels are set per band
position rather than per D. The power samples spread by about 17 % of their
mean in a 10 dB fade and by 11 % (D = 64) to 14 % (D = 1) unfaded, as
measured in ``test-top-fade-slow`` and ``test-top-fade``. At 4 samples per
symbol the faded ratio of 0.46 lies only 1.3 standard deviations below the
reset onset, about one faded sample in ten tests high, and a run of 8 low
samples came 6 µs (44 power samples) after the fade began. Software
therefore writes ``SUP_FADE`` from the table below after
``COMMAND.RETUNE`` with a new symbol rate, so that the new levels apply at
once, without frame lock, and never to a link still locked at the old rate. The higher levels keep the faded ratio 2.9 standard deviations below
the onset and the unfaded power 2.8 above it, and they are kept off the lower
sample rates, where the reset levels are further from the faded ratio and a
short dip of the power after a fade, seen at 2.88 samples per symbol, would
come closer to the onset.

===========================  ====================  ==========================
DDC-output samples/symbol    10 dB fade at 11 dB   ``SUP_FADE``
===========================  ====================  ==========================
2 to 3                       0.32 to 0.39          0x20009000 (reset), onset
                                                   0.5625, end 0.6875
above 3 to 4                 0.39 to 0.46          0x2000B000, onset 0.6875,
                                                   end 0.8125
===========================  ====================  ==========================

The second row is run at 4 samples per symbol only (``test-top-fade-slow``).

A fade is in effect in every clock in which ``sup_dp_fade`` of that clock has
``active`` set and ``ended`` clear, and ``sup_csr_sts.fade`` shows it in the
same clock. ``sup_dp_fade`` changes in the clock after the decision.
The window reaches the units with the decision latency of N + 4 power samples
plus one clock, and every unit marks the faded beats from the tags, so beats
that passed before the decision are still marked downstream. Beats between an
earlier ``finish`` and a reopening decision can be seen unfaded by upstream
units and faded by downstream units. Because the ended window is held for H
tags only, this can happen only for a second fade that starts within H of
the first one's ``finish``, which is 0.57 µs at D = 1 and doubles with each
step of D up to 36 µs at D = 64. Such a second fade also keeps ``active``
high, so nsy_pol, which restores its state on a rise of ``active``, keeps the
updates it made on its first N + 4 power samples. nsy_ain restores on the
rise of a fade in effect and reloads the state it took for the onset of the
window (nsy_ain chapter).

Holdover
~~~~~~~~

The holdover timer counts ticks while a fade is in effect. A tick in clock c
is counted in clock c + 3 if a fade is in effect then and the state register
holds a state other than ``SUP_IDLE``. The timer is cleared in any clock in
which no fade is in effect and saturates at 2^24 - 1. If ``holdover_max`` is
nonzero and a counted tick makes the timer t + 1 with t + 1 at least
``holdover_max``, lock is declared lost and the sequence restarts in that
clock. Lowering ``holdover_max`` below the timer during a fade therefore
restarts on the next counted tick. In ``SUP_TRACK`` a fade moves the
sequencer to ``SUP_HOLDOVER``, and the end of the fade returns it to
``SUP_TRACK`` and counts in ``relock_count``.

Outcomes of a fade
~~~~~~~~~~~~~~~~~~

A fade in ``SUP_TRACK`` that ends within ``holdover_max`` ticks is ridden
through. The units hold their loops on the faded beats, the flywheel of nsy_fsy
keeps counting, the frames of the fade are delivered as erasures with their
own numbers, and the frame numbering is continuous. The lock flags keep their
values for the whole fade and the guard after it.

A fade longer than ``holdover_max`` restarts the sequence in the clock in which
the holdover timer reaches the limit. ``ev_loss``, ``ev_expire`` and
``ev_reacq`` are raised, ``loss_count`` counts, and the fade window is cleared.
The restart keeps the frame count, so nsy_llr is not flushed and nsy_fsy
counts frame periods on through the flush and the reacquisition. The frames
of the outage leave nsy_llr as erased codewords with their own numbers, and
the first frame after reacquisition carries the number of frame periods that
elapsed. The count drifts at the symbol clock error while the signal is
absent. The nsy_fsy chapter states the drift bound and the ``renumbered``
flag that reports a detection beyond it, so software checks
``FSY_STATUS.RENUMBERED`` after the ``REACQ`` interrupt.

A complete loss of signal is a fade like a 10 dB drop. The onset test holds for
any power below the onset level, zero included, and the reference is not
updated while the fade is open. If the loss outlasts ``holdover_max``, the
sequence restarts. The fade detector is disabled in ``SUP_AGC``, so the
acquisition that follows sees no fade there. It is enabled again from
``SUP_SWEEP`` (``SUP_TIMING`` without the sweep) with a new reference, taken
from the first decided power sample, which is noise while the loss lasts, so
a sweep on that noise can end on a filtered-noise estimate. Each step that
cannot lock ends by its timeout, which restarts the sequence and
counts in ``timeout_count``, until the signal returns. A step whose timeout is
zero waits for the signal instead. When the signal returns in ``SUP_TIMING``
to ``SUP_FRAME`` after a sweep on noise and the carrier loop locks on an
alias, the sweep check restarts the acquisition (`Sweep check`_).

A fade that is still in effect in ``SUP_SWEEP`` to ``SUP_FRAME`` when the
holdover timer has reached the nonzero timeout of the state re-arms the
detector. In every clock in which the state register holds one of these
states, a fade is in effect, the state's timeout t is nonzero and the
holdover timer register, before the count of that clock, is at least t, the
detector is disabled as in ``SUP_AGC``. This clears the window and the
reference, so the fade ends without ``ev_fade_off``, the guard of the lock
flags follows as after any fade, and the next decided power sample gives a
new reference. A ``holdover_max`` below t restarts the sequence first.

The re-arm bounds the time an acquisition step waits in a fade that does
not end, because the step timer is paused in a fade. The AGC flag is set at
the first attack of nsy_ain, while its acquisition gear still ripples the
gain by about a quarter for another 255 updates, and a run of power samples
in a ripple trough can fall below the onset level. nsy_ain restores its gain
average for such a fade, not the trough gain (nsy_ain chapter, Fade
restore), so the power returns above the end level and the fade ends by
itself. A genuine loss of signal that outlasts t is re-armed, and the new
reference is then taken from noise, as after a restart in a complete loss.

A fade that starts during acquisition is handled by step:

- In ``SUP_IDLE`` and ``SUP_AGC`` no fade is detected. The step waits for its
  lock condition and ends by its timeout if the fade lasts.
- In ``SUP_SWEEP`` the window opens as in tracking and every unit marks the
  faded beats. The sweep takes no estimate and makes no step while the fade
  is in effect (`Front NCO and sweep`_), the step timer pauses and the
  holdover timer counts, so a fade past ``sweep_timeout`` re-arms the
  detector and one past a lower ``holdover_max`` restarts the sequence as
  below.
- In ``SUP_TIMING`` to ``SUP_FRAME`` the window opens as in tracking and every
  unit marks the faded beats. The frozen lock flags cannot complete a step and
  the step timer pauses, so the sequencer stays in its state, except that a
  step whose lock flags were all set before the freeze still advances, as
  when a tick completes the timing flag three clocks before the fade takes
  effect and the CMA flag is already set. The
  holdover levels stay low, since they belong to ``SUP_HOLDOVER`` only. The
  holdover timer counts. If it reaches the timeout of the state the detector
  is re-armed, and if it reaches a lower ``holdover_max`` the sequence
  restarts, counted as a loss and an expiry although lock was not reached.

If the converter words stop (no ``adc_valid``), no DDC-output beat arrives.
The detector, the lock flags and every timer then stand still, and the
sequencer resumes where it stood when the words return.

Frame stamps
------------

A time log of 256 entries of 64 bits (``nsy_ram_1r1w``) is written in the
clock after each tick, at address ``beat_didx``, with the ``time_in`` of the
tick clock.

nsy_fsy holds ``frame_start`` high for one of its beats, which can be several
clocks, so nsy_sup takes a frame start in the clock in which ``frame_start``
rises (the frame start clock). Frame starts are at least 128 beats apart, so
two never merge. nsy_fsy reports a frame start with the sideband of the beat that holds the
frame's first symbol (``start_didx``, ``start_sidx``, ``start_mu``) and the lane
L of that symbol (``start_lane``). The sideband describes lane 0, so nsy_sup
moves it by L symbols, using ``tr.step_recip`` (DDC-output samples per symbol
x 2^16) as the symbol spacing::

  pos   = start_sidx * 2^16 + start_mu + L * step_recip      (22 bits, exact)
  didx  = (start_didx + (pos >> 20)) mod 256
  sidx  = (pos >> 16) mod 16
  mu    = pos mod 2^16

The nominal spacing is used, so the error is L times the relative clock
offset of a symbol (below 0.003 samples at 100 ppm). The start fields and
``step_recip`` are taken in the frame start clock. A frame start that rises in
the first two clocks of a retune flush (nsy_fsy registers its flush, so it
can report one in the second) is stamped like any other, with the old
``step_recip``, because the new mode fields reach nsy_sup in the third. The log is read at didx
two clocks after the frame start clock, and the stamp outputs are loaded
in the clock after that::

  stamp_time  = log[didx]
  stamp_frac  = mu
  stamp_frame = fsy.fnum + (L != 0 and not detected)

``fsy.fnum`` is the frame number of lane 0 of the beat tagged in the step that
raised the frame start. Outside a detection that beat holds symbol 0, and its
lane 0 belongs to the previous frame unless the frame starts there, so one is
added for any other lane. A frame start is *detected* when ``fsy.state`` in
the clock before the frame start clock is ``FSY_SEARCH``, because nsy_fsy
raises a frame start from search only at a detection. The tagged beat then
lies seven or eight beats after the one holding symbol 0 and already carries
the detected frame, so nothing is added. Note that ``fsy.state`` is taken
before the step, since the detection itself moves it to ``FSY_VERIFY``.

``stamp_valid`` is high for one clock, 4 clocks after the frame start clock,
and ``ev_stamp`` with it. The stamp outputs hold until the next stamp.
``sup_csr_sts`` carries the last stamp and its sidx. The entry must be written
before it is read and not overwritten, which the chain guarantees because a
frame start comes at least two clocks after the DDC-output beat of its first
symbol and fewer than 256 ticks after it. Stamps are made in every state. The
log is not reset.

Statistics and events
---------------------

The running counters below are 32-bit, wrap, and are cleared only by reset.

==================  ============================================================
Counter             Counts
==================  ============================================================
``fade_count``      fade openings
``relock_count``    entries to ``SUP_TRACK`` other than the first after a reset
                    or retune
``loss_count``      restarts by loss of lock or holdover expiry
``timeout_count``   restarts by a step timeout or a failed sweep check
==================  ============================================================

The statistics are a second set of ten 32-bit counters, read as one
consistent snapshot. Each has a live counter that saturates at 2^32 - 1 and a
snapshot register.

=======================  ==================================================  ===========================
Statistic                Counts                                              Source
=======================  ==================================================  ===========================
``stat_frames``          frame starts reported by nsy_fsy, delivered or not  ``fsy.frame_start`` rise
``stat_erased_frames``   frames delivered wholly as erasures                 ``llr.erased_frame_count``
``stat_erased_symbols``  payload symbols delivered as erasures               ``llr.erased_symbol_count``
``stat_cw_drops``        codewords dropped at the output FIFO                ``llr.drop_count``
``stat_cycle_slips``     beats flagged as a phase slip by nsy_cpe            ``cpe.slip_count``
``stat_fades``           fade openings                                       ``ev_fade_on``
``stat_reacqs``          restarts by loss of lock, holdover expiry, a step   ``ev_reacq``
                         timeout or a failed sweep check
``stat_timeouts``        restarts by a step timeout or a failed sweep check  ``ev_timeout``
``stat_gate_drops``      beats flagged by the slip gate of nsy_tr            ``tr.slip``
``stat_reloads``         Y row reloads of nsy_eq, by its degenerate          ``eq.reload``
                         detector or by ``eq.ortho``
=======================  ==================================================  ===========================

A frame adds one in its frame start clock. ``tr.slip``, ``eq.reload``,
``ev_fade_on``, ``ev_reacq`` and ``ev_timeout`` are high for one clock per event and add one
for each clock in which they are high. A running count adds its increase from
one clock to the next. The counts of nsy_llr are taken modulo 2^32 and must
count from reset and never be cleared by a flush. ``cpe.slip_count`` is taken
modulo 2^16, and its previous value is taken as zero after every clock in
which ``cpe.flush`` is high, because nsy_cpe clears it with the flush. An event of clock c is added to the live counter at the
end of clock c + 1, and a sum past 2^32 - 1 leaves the counter at 2^32 - 1.

``stats_snapshot`` is high for one clock, the completing clock of a write of
``COMMAND.SNAPSHOT``. At the end of that clock every live counter, with the
addition of that clock included, is copied to its snapshot register and the
live counter restarts from zero. A snapshot therefore holds the events of the
clocks from the clock of the previous snapshot to the clock before this one, every event is counted in exactly one snapshot, and all ten values come
from the same clock. The snapshot registers appear in ``sup_csr_sts.stat_*``
from the clock after the snapshot and hold until the next one. Reset clears the
live counters and the snapshots. A flush, a retune and a restart leave them
alone.

=====================  =====  ======================================================
``sup_sts_t`` field    Width  Meaning
=====================  =====  ======================================================
``state``              4      sequencer state, as on the ctl outputs
``locks``              6      lock flags, one clock after the detectors
``fade``               1      a fade is in effect
``sweep_offset``       32     sweep and handover offset added to ``nco_freq``
``freq_report``        32     last ``freq_report``
``freq_held``          1      ``freq_report`` is not a measured value
``hand_busy``          1      a handover step is in flight
``fade_count`` ...     32     running counters above
``stat_*``             32     statistics snapshot
``stamp_frame``        32     last stamp
``stamp_time``         64     last stamp
``stamp_sidx``         4      sample index of the last stamped symbol
``stamp_frac``         16     mu of the last stamped symbol
``ev_*``               1      one-clock events
=====================  =====  ======================================================

The ``ev_*`` fields of ``sup_sts_t`` are one-clock pulses for the interrupt
status of nsy_csr. ``ev_lock``, ``ev_loss``, ``ev_expire`` and ``ev_timeout``
are high in the first clock in which the state register holds the new state,
one clock before ``sup_csr_sts.state`` shows it. ``ev_fade_on`` and
``ev_fade_off`` are high in the clock after ``sup_dp_fade`` changes, and
``ev_stamp`` with ``stamp_valid``: ``ev_lock`` on entry to ``SUP_TRACK`` from ``SUP_FRAME``,
``ev_loss``, ``ev_expire`` and ``ev_timeout`` on the restarts above,
``ev_fade_on`` and ``ev_fade_off`` on the fade decisions and ``ev_stamp`` with
``stamp_valid``. ``ev_reacq`` is high with ``ev_loss`` or ``ev_timeout``, on
every restart that nsy_sup makes on its own. ``ev_reload`` is high in the
clock after a clock in which ``eq_sup_sts.reload`` is high, once for each run
of Y row reloads that nsy_eq reports (the nsy_eq chapter), in every state.

Reset
-----

Reset clears every control register: state ``SUP_IDLE`` with the flush counter
at 256, all flush outputs high, the unlock window open with ``onset`` and
``finish`` 0, the other ctl fields low, ``sup_dp_fade`` zero, edge tags, lock
flags, timers, counters, both parts of the sweep offset and stamp outputs
zero, and ``freq_held`` set. The state register
holds ``SUP_IDLE`` in the first 256 clocks after reset ends, so the flush
outputs stay high for the first 257 clocks (the reset value, then the 256
clocks that follow the state register) and ``SUP_AGC`` appears on the ctl
outputs in clock 257, counting the first clock after reset as clock 0. The
time log keeps its content.

Verification
------------

The testbench in ``dv/sup`` drives the status structs directly and checks the
outputs against expectations computed in the testbench from this chapter.

=================================  =============================================
Case                               Checks
=================================  =============================================
reset and first flush              flush outputs high for exactly 257 clocks
                                   after reset, then ``SUP_AGC`` and
                                   ``freq_load`` with ``freq = nco_freq`` until
                                   the NCO reports it, also with random input
                                   gaps after a retune
dwell                              the AGC flag moves the state exactly 5 clocks
                                   after the ``lock_dwell``-th tick that sees
                                   the lock
sweep                              settle estimates discarded, steps in the
                                   direction of ``lag_im``, ``freq_load`` 8 clocks
                                   after the estimate, clamp at the span,
                                   ``front_step``, one estimate discarded
                                   after a step at a settle count of 0,
                                   exit when in range
fade in the sweep                  a fade opens in ``SUP_SWEEP``, and no
                                   step and no exit follow estimates taken
                                   in it, one in-range estimate after it is
                                   discarded at a settle count of 0
sweep check                        in ``SUP_CMA`` after a sweep at
                                   S = 2.88, blocks of 16 estimates at
                                   distances of 5 % inside and outside half
                                   the alias spacing from the reported
                                   ``cfe.freq`` in SP-QPSK and in SP-BPSK:
                                   no restart inside, and outside a restart
                                   decided exactly 13 clocks after the 16th
                                   estimate, counted in ``timeout_count``
                                   with ``ev_timeout``; a loop locked on the
                                   residual beyond Rs/8 makes no restart,
                                   one locked a quarter (QPSK) or half
                                   (BPSK) of Rs off restarts; a block with
                                   the carrier flags clear, 15 outside
                                   estimates, a fade before the 16th and a
                                   block with ``sweep_en`` clear make no
                                   restart
full sequence                      each step entered in order as the driven
                                   status meets its condition, controls per
                                   state, carrier waiting for both flags,
                                   ``ev_lock``, all lock flags
unlock window                      in ``SUP_TRACK`` with dwells of 3 and 4,
                                   the onset and finish of a VV window
                                   exactly at the tags of the first failing
                                   and first passing ticks less the VV age,
                                   the window closed after the hold, then a
                                   timing window that ends and a VV window
                                   within the hold that reopens it with the
                                   earlier VV edge as its onset, the onset
                                   16,384 tags and at most 3 ticks behind
                                   the newest tick in ``SUP_AGC`` after a
                                   retune, and a VV run of 20 ticks that
                                   spans a fade and its guard at an
                                   ``unlock_dwell`` of 100, whose onset is
                                   at most the dwell and the age behind the
                                   deciding tick
loss of lock                       frame lock dropped in ``SUP_TRACK`` restarts
                                   exactly after ``unlock_dwell`` ticks,
                                   ``loss_count``, a flush of 256 clocks, sweep
                                   offset cleared, reacquisition and
                                   ``relock_count``
qualifier                          after a flush the CMA flag waits for
                                   ``dispersion_valid`` and then uses the held
                                   value
equalizer settle                   after a sweep of three blocks with the
                                   dispersion constant, and with the frame
                                   flag set, ``SUP_FRAME`` held while the
                                   dispersion falls by 8 per tick from 65,000
                                   over three blocks of 1,024 ticks, then
                                   ``SUP_TRACK`` one to three blocks after the
                                   dispersion is held constant
DP settle in ``SUP_CMA``           in DP-QPSK with the CMA flag set,
                                   ``SUP_CMA`` held while the dispersion falls
                                   by 8 per tick over three blocks, then
                                   ``SUP_CARRIER`` one to three blocks after
                                   the dispersion is held constant, and in
                                   SP-BPSK on the same dispersion
                                   ``SUP_CARRIER`` within 8 ticks of the CMA
                                   flag; in DP-QPSK a dispersion held at
                                   0x900 above ``cma_thresh`` 0x800 for three
                                   blocks, then falling by 1 per tick from
                                   0x7F8 for one block, ``SUP_CMA`` held
                                   through the fall with the CMA flag set and
                                   ``SUP_CARRIER`` one to three blocks after
                                   the dispersion is held constant
carrier settle                     in DP-QPSK with the dispersion constant
                                   at 0x550 under ``cma_thresh`` 0x800 and the
                                   frame flag set, ``SUP_TRACK`` shown exactly
                                   6 clocks after the 1,024th tick taken from
                                   the tick that set the carrier flags,
                                   through slips of nsy_cpe every 100 ticks,
                                   and in a second acquisition ``SUP_FRAME``
                                   held through four VV dropouts of 100 ticks
                                   500 ticks apart and ``SUP_TRACK`` 6 clocks
                                   after the 1,024th tick from the tick that
                                   set the VV flag again
retune                             flush on the second clock after the pulse,
                                   every unit flushed with ``fsy.keep`` low,
                                   reacquisition to ``SUP_TRACK`` without reset,
                                   no relock counted
DD start                           CMA tracking (``eq.dd_en`` high,
                                   ``eq.dd_wait`` high) from carrier lock, the
                                   gear unchanged by writes of ``EQ.DD_LMS``,
                                   then in every clock ``eq.dd_wait`` high
                                   without ``cfe.track``, the VV flag or 8,191
                                   ticks from carrier lock and low after all
                                   three (300 ticks of slack); a VV flag
                                   cleared in ``SUP_TRACK`` raises
                                   ``eq.dd_wait`` with no restart and lowers it
                                   again when set; with the carrier settle
                                   time spent in ``SUP_CARRIER``, ``cfe.track``
                                   with ``SUP_FRAME`` and the DD start only
                                   after the DD settle time
step timeout                       restart exactly when the timeout-th tick is
                                   counted, ``timeout_count``
fade and holdover                  onset and finish tags of the first window
                                   beat, ``SUP_HOLDOVER`` controls with
                                   ``cfe.loop_en`` low at ``dec_log2`` 2 and
                                   high at 6, and the return,
                                   ``fade_count``, ``relock_count``, window
                                   edges by ``tag_in_fade``
reopened fade                      a second fade before the window closes keeps
                                   ``onset`` and counts in ``fade_count``
window close                       at 4 tags per beat and ``dec_log2`` 2 the
                                   ended window closes when the newest tag is
                                   1,024 plus 4 to 6 beats past ``finish``, and a
                                   fade after the close has its own ``onset``
long fade                          a fade of about 60,000 converter beats keeps
                                   the newest beat and one 16,000 beats older
                                   inside the window
reopened long fade                 at ``dec_log2`` 6, after the long fade ends,
                                   a second fade about 15,000 converter beats after
                                   ``finish`` reopens the window, and the newest
                                   beat tests as faded for 600 clocks
holdover expiry                    restart after ``holdover_max`` ticks, counted
                                   as a loss, window cleared, and with a frame
                                   numbered ``fsy.keep`` high with
                                   ``ain.flush`` and ``llr.flush`` low through
                                   the flush of 255 to 257 clocks and in
                                   ``SUP_AGC``, ``coast_rate`` and
                                   ``coast_shift`` from the configuration
fades in acquisition               no window in ``SUP_AGC`` at zero power, a fade
                                   in ``SUP_CMA`` holds the state, the step timer
                                   and the CMA flag for 400 clocks with the CMA
                                   condition met, the holdover levels low and
                                   ``cfe.loop_en`` low, then CMA lock after
                                   the end, a fade in ``SUP_CARRIER`` as long
                                   as ``carrier_timeout`` re-arms the detector
                                   with no restart and no new fade on the low
                                   power, and a fade in
                                   ``SUP_CARRIER`` past ``holdover_max`` restarts
                                   as a loss
loss of signal                     zero power in ``SUP_TRACK`` opens a fade,
                                   enters ``SUP_HOLDOVER`` and restarts after
                                   ``holdover_max``
frequency report                   300 residuals against the formula with a
                                   128-bit product, including the extremes of
                                   F and S, report 6 clocks after the residual
time log stamps                    300 frame starts at one beat per clock and
                                   one per three clocks, random lane, sidx, mu
                                   and ``step_recip``, against a log kept by the
                                   testbench, 4 clocks after the frame start,
                                   with the frame number one above ``fnum``
                                   for a lane other than 0 unless the state
                                   before the frame start was ``FSY_SEARCH``
                                   (a quarter of them)
statistics                         a snapshot after the earlier cases against
                                   the running counters, 40 intervals of random
                                   frame starts (held for one or more clocks),
                                   slip counts and running-count
                                   increases with snapshots at random clocks,
                                   restart from zero, saturation of two
                                   counters, a frame start held for 12 clocks
                                   counted once and stamped once, all against a
                                   model kept by the testbench from the events
                                   of each clock
acquisition disabled and reset     flush held while ``acq_en`` is low, 257
                                   clocks after it is set, reset in mid-run
handover                           in ``SUP_TRACK`` with the carrier gear at
                                   ``dec_log2`` 2 and random NCO input gaps,
                                   three steps of +2^20 (``hand_step``
                                   clamped), -2^20 and -300: the load 3 clocks
                                   after the residual, ``freq``, ``front_step``
                                   and the sweep offset moved by the step, the
                                   step taken by the NCO exactly once, never
                                   two loads in consecutive clocks, the next
                                   step 256 to 260 ticks after the last one was
                                   taken, ``front_step`` and ``hand_busy``
                                   held meanwhile
handover limits                    no step at \|F\| equal to the threshold, at
                                   \|F\| = 2^24 with ``hand_thresh`` 1,000
                                   (the floor) or with ``hand_thresh`` 0, a
                                   step at 2^24 + 1, none in a fade of 600
                                   clocks with the residual above the
                                   threshold, the first step 256 to 262 ticks
                                   after the fade ends
held report                        ``freq_held`` clear after a measured report,
                                   set in the fade, after a report taken in it
                                   and after one taken in the guard, and clear
                                   in the clock of the first report after the
                                   guard
kept handover offset               a loss of lock keeps the offset and the load
                                   after the flush applies it with
                                   ``front_step`` 0, a retune clears it
=================================  =============================================

Within the full sequence and loss cases, the testbench also checks that
``tr.track`` rises in exactly the clock in which the state shows ``SUP_CMA``,
``eq.dd_en`` in the clock in which it shows ``SUP_FRAME``, that ``tr.track``
falls in the first clock of the restart flush, that ``cfe.track`` is low
until the loop has been enabled for 8,191 ticks outside fades (a margin of
300 ticks either side is left open, which covers the lock guard after a
fade), rises after that in ``SUP_TRACK`` and falls with the restart flush. Within the fade case it drops the timing, VV and frame conditions for 100
clocks of the fade and checks that every lock flag stays set and the sequencer
returns to ``SUP_TRACK`` without a loss, and it keeps the frame condition
failing for 150 clocks after the return, inside the guard, without a loss.

The bound checker ``dv/checkers/nsy_sup_chk.sv`` asserts in every test that all
flush outputs but those of nsy_ain and nsy_llr are equal and high in
reset, that nsy_ain and nsy_llr are flushed whenever the others are and
``fsy.keep`` is low, that ``fsy.keep`` is low in the flush that follows a
retune, that no loop is enabled during a
flush, that ``cma_en`` and ``dd_en`` are exclusive, that ``freq_load`` is a
held only with a stable frequency and never during flush, that ``ended`` implies ``active`` and
``fade`` follows the window, that the holdover levels move together, that
``ev_reacq`` is high exactly with ``ev_loss`` or ``ev_timeout``, that
``tr.track``, ``cfe.track`` and ``eq.dd_en`` fall only with a flush, that
``eq.dd_wait`` is low only with ``eq.dd_en``, ``cfe.track`` and the VV flag,
that ``SUP_TRACK`` is
entered from ``SUP_FRAME`` only with the frame, frequency and VV flags set,
and that the event pulses and reset values are as stated. Under lock it asserts that every
``freq_load`` asks for a nonzero step of at most 2^(22 - ``dec_log2``), that
``front_step`` equals ``freq`` less the frequency the front NCO reports, that
no load follows a load, that the first load of a step does not come two
clocks after a fade in effect,
and it asserts that ``freq_held`` is set in the clock after a fade in effect.
For the sweep check it asserts that the block count is zero after a clock
in which the check is inactive, that the check is active only in
``SUP_TIMING`` to ``SUP_FRAME``, that a failure comes exactly 12 clocks
after a completed block, and that a failure in those states always leaves
the state and, when it restarts, raises ``ev_timeout`` and not ``ev_loss``,
unless a holdover expiry of the same clock takes precedence.
For the unlock window it asserts that ``ended`` implies ``active``, that the
window is open exactly when a flag of bits 1 to 4 was clear in the clock
before, and that it is open in reset.
