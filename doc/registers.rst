Registers
=========

The block has one APB4 register space of 32-bit words at word-aligned byte
offsets. The register table ``sw/nsy_regs.yaml`` is the source of this map and
of the software header ``sw/nsy_regs.h``, which ``sw/gen_regs_header.py``
generates from it. The slave is described in the nsy_csr chapter.

Register classes
----------------

Every register belongs to one class, which sets when a write takes effect.
Offsets count from the start of the block.

==========  ======================================================================
Class       Takes effect
==========  ======================================================================
control     In the clock after the write completes. Includes the interrupt
            registers and the commands.
mode        At the next retune. A write goes to a pending copy, which is what a
            read returns. ``COMMAND.RETUNE`` copies every pending mode register to
            the active one, which drives the units from the fifth clock after
            the command completes, the third clock of the flush that nsy_sup
            then issues before it reacquires with the new values. A mode write
            that completes after the command waits for the next retune.
tunable     At a frame boundary. A write goes to a pending copy, which is what a
            read returns. The active copy is loaded at the end of every clock
            in which ``fsy_sup_sts.frame_start`` rises or
            ``fsy_sup_sts.locked`` is low, so without frame lock a write takes
            effect two clocks after it completes. A write that completes in the
            clock of a frame start waits for the next one.
status      Read only. The value is sampled in the setup phase of the read.
==========  ======================================================================

Address map
-----------

==============  ==============================================  ===========
Range           Contents                                        Status
==============  ==============================================  ===========
0x0000-0x00FF   control, interrupts, identification             implemented
0x0100-0x01FF   mode registers                                  implemented
0x0200-0x02FF   tunables                                        implemented
0x0300-0x03FF   tunable shadow control (``SHADOW``)             reserved, unused
0x0400-0x04FF   status and statistics                           implemented
0x0800-0x08FF   capture control (``CAPTURE_CTRL``)              implemented
0x1000-0x10FF   equalizer tap window (``EQ_TAPS``)              implemented
0x8000-0xFFFF   capture SRAM, 8,192 entries (``CAPTURE_RAM``)   implemented
==============  ==============================================  ===========

An address with no register, including every reserved area, is unmapped and an
access there completes with ``pslverr``. ``paddr[1:0]`` is ignored.

Access types
------------

======  ======================================================================
Access  Behaviour
======  ======================================================================
ro      Read returns the value. A write fails with ``pslverr`` and changes
        nothing.
rw      Read returns the stored value with zeros outside the fields. A write
        updates the bytes selected by ``pstrb``, and bits outside the fields are
        dropped.
wo      A write acts on the bytes selected by ``pstrb``. A read fails with
        ``pslverr`` and returns zero.
w1c     Read returns the value. A write clears each field bit written as one in
        a byte selected by ``pstrb``. A cause that is set in the same clock wins.
======  ======================================================================

The equalizer tap window has a fifth access type, ``snapshot``, described with
the window.

Register tables
---------------

The column "Field of the struct" names the field of ``csr_all_cfg``
(``nsy_cfg_t``) that a register field drives, or the status field that it
reads.

Control and interrupt registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ==========  ======  ========  =====  ==========  =========================================  =============================================
Offset  Register    Access  Field     Bits   Reset       Field of the struct                        Meaning
======  ==========  ======  ========  =====  ==========  =========================================  =============================================
0x000   ID          ro      VALUE     31:0   0x4E535944                                             block identifier, ASCII NSYD
0x004   VERSION     ro      MINOR     15:0   0                                                      register map version
                            MAJOR     31:16  1
0x008   CTRL        rw      ACQ_EN    0      1           ``sup.acq_en``                             acquisition enabled, held in flush when clear
                            SWEEP_EN  1      1           ``sup.sweep_en``                           run the front NCO sweep step
0x00C   COMMAND     wo      RETUNE    0      0           ``retune``                                 apply the mode registers, flush and reacquire
                            SNAPSHOT  1      0           ``stats_snapshot``                         copy the statistics counters to the ``STAT_*`` registers and restart them
                            ARM       2      0                                                      arm the capture
                            TRIGGER   3      0                                                      trigger an armed capture
                            TAP_SNAP  4      0           ``csr_eq_tap.snap``                        copy the equalizer taps into the snapshot
                            TAP_LOAD  5      0           ``csr_eq_tap.load``                        load the staging buffer into the equalizer taps
0x010   IRQ_STATUS  w1c     LOCK      0      0           ``sup_csr_sts.ev_lock``                    frame lock reached
                            LOSS      1      0           ``sup_csr_sts.ev_loss``                    lock lost, reacquiring
                            FADE_ON   2      0           ``sup_csr_sts.ev_fade_on``                 fade onset
                            FADE_OFF  3      0           ``sup_csr_sts.ev_fade_off``                fade end
                            EXPIRE    4      0           ``sup_csr_sts.ev_expire``                  holdover maximum reached
                            TIMEOUT   5      0           ``sup_csr_sts.ev_timeout``                 acquisition step timeout or failed sweep check
                            STAMP     6      0           ``sup_csr_sts.ev_stamp``                   frame stamp taken
                            CW_DROP   7      0           ``llr_sup_sts.drop_count``                 codeword dropped
                            SLIP      8      0           ``tr_sup_sts.slip``, ``cpe_sup_sts.slip``  timing or phase slip
                            REACQ     9      0           ``sup_csr_sts.ev_reacq``                   acquisition restarted by loss of lock, holdover expiry, a step timeout or a failed sweep check
                            CAPTURE   10     0                                                      capture done
                            RELOAD    11     0           ``sup_csr_sts.ev_reload``                  Y row of the equalizer reloaded after a degenerate convergence
0x014   IRQ_ENABLE  rw      LOCK      0      0                                                      interrupt enables, same bits as IRQ_STATUS
                            LOSS      1      0
                            FADE_ON   2      0
                            FADE_OFF  3      0
                            EXPIRE    4      0
                            TIMEOUT   5      0
                            STAMP     6      0
                            CW_DROP   7      0
                            SLIP      8      0
                            REACQ     9      0
                            CAPTURE   10     0
                            RELOAD    11     0
======  ==========  ======  ========  =====  ==========  =========================================  =============================================

Mode registers
~~~~~~~~~~~~~~

======  ===============  ======  ========  =====  ==========  ===================================================================  =============================================================
Offset  Register         Access  Field     Bits   Reset       Field of the struct                                                  Meaning
======  ===============  ======  ========  =====  ==========  ===================================================================  =============================================================
0x100   MODE             rw      MODE      1:0    0           ``mode``                                                             0 SP-BPSK, 1 SP-QPSK, 2 DP-BPSK, 3 DP-QPSK
                                 DEC_LOG2  10:8   0           ``ddc.dec_log2``                                                     decimation 2^n
0x104   NCO_FREQ         rw      FREQ      31:0   0           ``nco_freq``                                                         front NCO frequency, cycles per converter sample x 2^32
0x108   TR_STEP          rw      STEP      31:0   0x80000000  ``tr.step_nominal``                                                  nominal timing NCO step, symbols per DDC-output sample x 2^32
0x10C   FRAME_LEN        rw      LEN       18:0   0x400       ``fsy.frame_len``, ``llr.frame_len``                                 frame length in symbols
0x110   PILOT            rw      EN        0      0           ``cpe.pilots_on``, ``fsy.pilots_on``, ``llr.pilots_on``              pilots, for nsy_cpe, nsy_fsy and nsy_llr together
                                 SPACING   28:16  0x40        ``cpe.pilot_spacing``, ``fsy.pilot_spacing``, ``llr.pilot_spacing``
0x114   PATTERN_A_LO     rw      BITS      31:0   0xFD1238DE  ``fsy.pattern_a[31:0]``                                              preamble pattern A, bits 31 to 0
0x118   PATTERN_A_HI     rw      BITS      31:0   0x9E1A6A80  ``fsy.pattern_a[63:32]``                                             preamble pattern A, bits 63 to 32
0x11C   PATTERN_B_LO     rw      BITS      31:0   0x58454075  ``fsy.pattern_b[31:0]``                                              preamble pattern B, bits 31 to 0
0x120   PATTERN_B_HI     rw      BITS      31:0   0xB245CE68  ``fsy.pattern_b[63:32]``                                             preamble pattern B, bits 63 to 32
0x124   LLR_NCW          rw      NCW       14:0   0x4000      ``llr.n_cw``                                                         codeword length in LLRs, a multiple of 32
0x128   TR_STEP_RECIP    rw      RECIP     18:0   0x20000     ``tr.step_recip``                                                    round(2^48 / TR_STEP), computed by software
0x12C   CFE_FRONT_SCALE  rw      SCALE     19:0   0x1000      ``cfe.front_scale``                                                  converter samples per symbol, 11 fraction bits
======  ===============  ======  ========  =====  ==========  ===================================================================  =============================================================

Tunable registers
~~~~~~~~~~~~~~~~~

======  ===============  ======  ============  =====  ==========  =======================  ==================================================================
Offset  Register         Access  Field         Bits   Reset       Field of the struct      Meaning
======  ===============  ======  ============  =====  ==========  =======================  ==================================================================
0x200   AIN_DESKEW       rw      XI            5:0    0           ``ain.deskew[0]``        lane deskew in samples
                                 XQ            13:8   0           ``ain.deskew[1]``
                                 YI            21:16  0           ``ain.deskew[2]``
                                 YQ            29:24  0           ``ain.deskew[3]``
0x204   AIN_IQ_GAIN      rw      X             15:0   0x4000      ``ain.iq_gain[0]``       I/Q gain correction per polarization
                                 Y             31:16  0x4000      ``ain.iq_gain[1]``
0x208   AIN_IQ_PHASE     rw      X             15:0   0           ``ain.iq_phase[0]``      I/Q phase correction per polarization
                                 Y             31:16  0           ``ain.iq_phase[1]``
0x20C   AIN_AGC          rw      EN            0      1           ``ain.agc_en``           DC removal and AGC
                                 DC_SHIFT      7:4    0xA         ``ain.dc_shift``
                                 ATTACK        11:8   4           ``ain.agc_attack``
                                 DECAY         15:12  7           ``ain.agc_decay``
                                 TARGET        31:16  0x2000      ``ain.agc_target``
0x210   POL              rw      ACC_LOG2      3:0    4           ``pol.acc_log2``         polarization combiner estimators
                                 LPF_SHIFT     7:4    6           ``pol.lpf_shift``
                                 ACC_STRIDE    9:8    0           ``pol.acc_stride``
                                 ALPHA_MIN     31:16  0x800       ``pol.alpha_min``
0x214   TR_ACQ           rw      KP            4:0    9           ``tr.kp_acq``            timing loop acquisition gains and long-window shift
                                 KI            12:8   0x15        ``tr.ki_acq``
                                 LW_SHIFT      20:16  0xE         ``tr.lw_shift``
0x218   TR_TRK           rw      KP            4:0    0xC         ``tr.kp_trk``            timing loop tracking gains
                                 KI            12:8   0x1B        ``tr.ki_trk``
0x21C   EQ               rw      CMA_STEP      4:0    5           ``eq.cma_step``          equalizer adaptation
                                 CMA_DECIM     11:8   0           ``eq.cma_decim``
                                 CMA_LANE      14:12  0           ``eq.cma_lane``
                                 DD_STEP       20:16  7           ``eq.dd_step``
                                 DD_DECIM      27:24  0           ``eq.dd_decim``
                                 DD_LMS        28     1           ``eq.dd_lms``
0x220   CFE              rw      WIN_LOG2      3:0    5           ``cfe.win_log2``         carrier frequency loop
                                 LPF_SHIFT     7:4    1           ``cfe.lpf_shift``
                                 KF_ACQ        12:8   2           ``cfe.kf_acq``
                                 KR_ACQ        17:13  6           ``cfe.kr_acq``
                                 KF_TRK        22:18  4           ``cfe.kf_trk``
                                 KR_TRK        27:23  9           ``cfe.kr_trk``
0x224   CPE              rw      WIN_LEN       7:0    0x20        ``cpe.win_len``          carrier phase estimator
0x228   FSY              rw      THRESH_MULT   7:0    0x60        ``fsy.thresh_mult``      frame synchronizer
                                 VERIFY_WIN    11:8   2           ``fsy.verify_win``
                                 MISS_LIMIT    15:12  4           ``fsy.miss_limit``
                                 MAP_LEAD      21:16  0x30        ``fsy.map_lead``
0x22C   LLR              rw      NOISE_SHIFT   3:0    5           ``llr.noise_shift``      soft demapper
0x280   SUP_LOCK         rw      LOCK_DWELL    7:0    0x10        ``sup.lock_dwell``       lock detector dwell times in ticks and loss mask
                                 UNLOCK_DWELL  15:8   0x40        ``sup.unlock_dwell``
                                 LOSS_MASK     21:16  0x20        ``sup.loss_mask``
0x284   SUP_TMO_AGC      rw      TICKS         19:0   0x200       ``sup.agc_timeout``      AGC step timeout in ticks, zero disables
0x288   SUP_TMO_SWEEP    rw      TICKS         19:0   0x800       ``sup.sweep_timeout``    sweep step timeout in ticks, zero disables
0x28C   SUP_TMO_TIMING   rw      TICKS         19:0   0x800       ``sup.timing_timeout``   timing step timeout in ticks, zero disables
0x290   SUP_TMO_CMA      rw      TICKS         19:0   0x2000      ``sup.cma_timeout``      CMA step timeout in ticks, zero disables
0x294   SUP_TMO_CARRIER  rw      TICKS         19:0   0x800       ``sup.carrier_timeout``  carrier step timeout in ticks, zero disables
0x298   SUP_TMO_FRAME    rw      TICKS         19:0   0x10000     ``sup.frame_timeout``    frame search step timeout in ticks, zero disables
0x29C   SUP_THR_LOOP     rw      TIMING        15:0   0x4000      ``sup.timing_thresh``    timing and CMA lock thresholds
                                 CMA           31:16  0x800       ``sup.cma_thresh``
0x2A0   SUP_THR_CARRIER  rw      FREQ          15:0   0xFFFF      ``sup.freq_thresh``      frequency variance and VV magnitude lock thresholds
                                 VV            31:16  0x200       ``sup.vv_thresh``
0x2A4   SUP_SWEEP_STEP   rw      STEP          31:0   0x4000000   ``sup.sweep_step``       sweep step, cycles per converter sample x 2^32
0x2A8   SUP_SWEEP_SPAN   rw      SPAN          31:0   0x20000000  ``sup.sweep_span``       largest sweep offset, cycles per converter sample x 2^32
0x2AC   SUP_SWEEP        rw      TOL           15:0   0x1937      ``sup.sweep_tol``        sweep in-range tolerance and settle count
                                 SETTLE        19:16  2           ``sup.sweep_settle``
0x2B0   SUP_FADE         rw      THRESH        15:0   0x9000      ``sup.fade_thresh``      fade onset level and hysteresis, fractions of the reference x 2^16
                                 HYST          31:16  0x2000      ``sup.fade_hyst``
0x2B4   SUP_FADE_WIN     rw      WIN           3:0    8           ``sup.fade_win``         fade detection window and reference time constant
                                 REF_SHIFT     12:8   0xA         ``sup.fade_ref_shift``
0x2B8   SUP_HOLDOVER     rw      MAX           23:0   0x40000     ``sup.holdover_max``     holdover maximum in ticks, zero disables
0x2BC   SUP_HAND_THRESH  rw      THRESH        31:0   0x8000000   ``sup.hand_thresh``      front-NCO handover threshold on the nsy_cfe frequency magnitude, cycles per symbol x 2^32, zero disables, at least 2^24 is used
0x2C0   SUP_HAND_STEP    rw      STEP          23:0   0x400000    ``sup.hand_step``        front-NCO handover step, cycles per converter sample x 2^32, limited to 2^(22 - DEC_LOG2)
======  ===============  ======  ============  =====  ==========  =======================  ==================================================================

Status registers
~~~~~~~~~~~~~~~~

======  =================  ======  ================  =====  ===========  =================================  ============================================================================
Offset  Register           Access  Field             Bits   Reset        Field of the struct                Meaning
======  =================  ======  ================  =====  ===========  =================================  ============================================================================
0x400   SUP_STATE          ro      STATE             3:0    0            ``sup_csr_sts.state``              sequencer state (0 IDLE, 1 AGC, 2 SWEEP, 3 TIMING, 4 CMA, 5 CARRIER, 6 FRAME, 7 TRACK, 8 HOLDOVER), fade and lock flags, report held, handover step in flight
                                   FADE              4      0            ``sup_csr_sts.fade``
                                   LOCKS             13:8   0            ``sup_csr_sts.locks``
                                   FREQ_HELD         16     1            ``sup_csr_sts.freq_held``
                                   HAND_BUSY         17     0            ``sup_csr_sts.hand_busy``
0x404   SUP_FADE_COUNT     ro      COUNT             31:0   0            ``sup_csr_sts.fade_count``         fades detected
0x408   SUP_RELOCK_COUNT   ro      COUNT             31:0   0            ``sup_csr_sts.relock_count``       returns to tracking
0x40C   SUP_LOSS_COUNT     ro      COUNT             31:0   0            ``sup_csr_sts.loss_count``         losses of lock
0x410   SUP_TIMEOUT_COUNT  ro      COUNT             31:0   0            ``sup_csr_sts.timeout_count``      acquisition step timeouts and failed sweep checks
0x414   SUP_SWEEP_OFFSET   ro      OFFSET            31:0   0            ``sup_csr_sts.sweep_offset``       sweep and handover offset added to NCO_FREQ
0x418   SUP_FREQ_REPORT    ro      FREQ              31:0   0            ``sup_csr_sts.freq_report``        last residual carrier offset, cycles per converter sample x 2^32
0x41C   STAMP_FRAME        ro      FRAME             31:0   0            ``sup_csr_sts.stamp_frame``        frame number of the last stamp
0x420   STAMP_TIME_LO      ro      TIME              31:0   0            ``sup_csr_sts.stamp_time[31:0]``   last stamp time, bits 31 to 0, a read holds the upper half for STAMP_TIME_HI
0x424   STAMP_TIME_HI      ro      TIME              31:0   0            ``sup_csr_sts.stamp_time[63:32]``  last stamp time, bits 63 to 32, as held by the last STAMP_TIME_LO read
0x428   STAMP_FRAC         ro      MU                15:0   0            ``sup_csr_sts.stamp_frac``         last stamp mu and sample index
                                   SIDX              19:16  0            ``sup_csr_sts.stamp_sidx``
0x440   AIN_POWER          ro      POWER             23:0   0            ``ain_sup_sts.power``              converter-rate power
0x444   AIN_AGC_STATUS     ro      GAIN              15:0   0x1000       ``ain_sup_sts.agc_gain``           AGC gain and lock
                                   LOCKED            16     0            ``ain_sup_sts.agc_locked``
0x448   DDC_FREQ           ro      FREQ              31:0   0            ``ddc_sup_sts.freq``               front NCO frequency in use
0x44C   POL_EST            ro      ALPHA             15:0   0x7FFE       ``pol_sup_sts.alpha``              combiner alpha and phi
                                   PHI               31:16  0            ``pol_sup_sts.phi``
0x450   POL_FLAGS          ro      PHI_FROZEN        0      0            ``pol_sup_sts.phi_frozen``         combiner flags
0x454   POL_LAG_RE         ro      VALUE             31:0   0            ``pol_sup_sts.lag_re``             lag-one autocorrelation, real part
0x458   POL_LAG_IM         ro      VALUE             31:0   0            ``pol_sup_sts.lag_im``             lag-one autocorrelation, imaginary part
0x45C   TR_STEP_NOW        ro      STEP              31:0   0            ``tr_sup_sts.step``                timing NCO step in use
0x460   TR_STEP_LONG       ro      STEP              31:0   0            ``tr_sup_sts.step_long``           long-window timing NCO step
0x464   TR_STATUS          ro      TED_POWER         15:0   0            ``tr_sup_sts.ted_power``           timing detector power, long-window validity and repacker fill
                                   STEP_LONG_VALID   16     0            ``tr_sup_sts.step_long_valid``
                                   FULL              17     0            ``tr_sup_sts.full``
0x468   EQ_STATUS          ro      DISPERSION        15:0   0            ``eq_sup_sts.dispersion``          CMA dispersion
                                   DISPERSION_VALID  16     0            ``eq_sup_sts.dispersion_valid``
0x46C   CFE_FREQ           ro      FREQ              31:0   0            ``cfe_sup_sts.freq``               carrier residual, cycles per symbol x 2^32
0x470   CFE_STATUS         ro      VARIANCE          15:0   0            ``cfe_sup_sts.variance``           carrier frequency variance
                                   FREQ_VALID        16     0            ``cfe_sup_sts.freq_valid``
0x474   CPE_STATUS         ro      VV_MAG            15:0   0            ``cpe_sup_sts.vv_mag``             Viterbi-Viterbi magnitude and phase resolution
                                   RESOLVED          16     0            ``cpe_sup_sts.resolved``
0x478   FSY_STATUS         ro      STATE             1:0    0            ``fsy_sup_sts.state``              flywheel state (0 SEARCH, 1 VERIFY, 2 LOCK, 3 HOLD), lock and degenerate equalizer
                                   LOCKED            4      0            ``fsy_sup_sts.locked``
                                   DEGENERATE        5      0            ``fsy_sup_sts.degenerate``
                                   RENUMBERED        6      0            ``fsy_sup_sts.renumbered``         a frame numbered beyond the drift bound since the last retune or clear of ACQ_EN
0x47C   FSY_FNUM           ro      FNUM              31:0   0xFFFF_FFFF  ``fsy_sup_sts.fnum``               current frame number
0x480   LLR_SNR            ro      SNR               15:0   0            ``llr_sup_sts.snr``                SNR estimate
0x484   LLR_DROP_COUNT     ro      COUNT             31:0   0            ``llr_sup_sts.drop_count``         codewords dropped at the output FIFO
0x488   LLR_DISCARD_COUNT  ro      COUNT             31:0   0            ``llr_sup_sts.discard_count``      LLRs discarded at frame ends
0x48C   LLR_CW_COUNT       ro      COUNT             31:0   0            ``llr_sup_sts.cw_count``           codewords delivered
0x490   TR_SLIP_COUNT      ro      COUNT             31:0   0            ``tr_sup_sts.slip_count``          slip drops since reset or flush
0x494   CPE_SLIP_COUNT     ro      COUNT             15:0   0            ``cpe_sup_sts.slip_count``         cycle slips corrected
0x498   DDC_POWER          ro      POWER             23:0   0            ``ddc_sup_sts.beat_power``         power of the latest DDC-output beat
0x49C   EQ_TAP_STATUS      ro      LOAD_PENDING      0      0            ``eq_csr_tap.load_pending``        a tap load is requested and not yet applied or dropped
                                   LOAD_DROPPED      1      0            ``eq_csr_flush``                   the last tap load was dropped by a flush
======  =================  ======  ================  =====  ===========  =================================  ============================================================================

Statistics registers
~~~~~~~~~~~~~~~~~~~~

Each register returns the last snapshot of a statistics counter of nsy_sup.
A write of ``COMMAND.SNAPSHOT`` copies all ten live counters in the
completing clock of the write and restarts them from zero, so the ten
registers always hold one consistent set, and a read whose setup clock
follows the completing clock already returns the new set. A live counter
saturates at 0xFFFFFFFF and stays there until the next snapshot. Reset clears
the counters and the snapshots. A flush or retune does not.

======  ===================  ======  =====  =====  =====  ===================================  ============================================================
Offset  Register             Access  Field  Bits   Reset  Field of the struct                  Meaning
======  ===================  ======  =====  =====  =====  ===================================  ============================================================
0x4A0   STAT_FRAMES          ro      COUNT  31:0   0      ``sup_csr_sts.stat_frames``          frame starts reported by nsy_fsy
0x4A4   STAT_ERASED_FRAMES   ro      COUNT  31:0   0      ``sup_csr_sts.stat_erased_frames``   frames delivered wholly as erasures
0x4A8   STAT_ERASED_SYMBOLS  ro      COUNT  31:0   0      ``sup_csr_sts.stat_erased_symbols``  payload symbols delivered as erasures
0x4AC   STAT_CW_DROPS        ro      COUNT  31:0   0      ``sup_csr_sts.stat_cw_drops``        codewords dropped at the output FIFO
0x4B0   STAT_CYCLE_SLIPS     ro      COUNT  31:0   0      ``sup_csr_sts.stat_cycle_slips``     beats flagged as a phase slip by nsy_cpe
0x4B4   STAT_FADES           ro      COUNT  31:0   0      ``sup_csr_sts.stat_fades``           fade openings
0x4B8   STAT_REACQS          ro      COUNT  31:0   0      ``sup_csr_sts.stat_reacqs``          restarts by loss of lock, holdover expiry, a step timeout or a failed sweep check
0x4BC   STAT_TIMEOUTS        ro      COUNT  31:0   0      ``sup_csr_sts.stat_timeouts``        restarts by a step timeout or a failed sweep check
0x4C0   STAT_GATE_DROPS      ro      COUNT  31:0   0      ``sup_csr_sts.stat_gate_drops``      beats flagged by the slip gate of nsy_tr
0x4C4   STAT_RELOADS         ro      COUNT  31:0   0      ``sup_csr_sts.stat_reloads``         Y row reloads of nsy_eq
======  ===================  ======  =====  =====  =====  ===================================  ============================================================

Capture registers
~~~~~~~~~~~~~~~~~

======  ==============  ======  =========  =====  =====  ======================================================
Offset  Register        Access  Field      Bits   Reset  Meaning
======  ==============  ======  =========  =====  =====  ======================================================
0x800   CAPTURE_CTRL    rw      TAP        2:0    0      tap point: 0 nsy_ain, 1 nsy_ddc, 2 nsy_pol, 3 nsy_tr,
                                                         4 nsy_cpe symbols, 5 to 7 none (an arm returns to idle)
                                STREAM     4      0      0 stream X, 1 stream Y (at ``TAP`` 4, output stream 0
                                                         or 1 of the nsy_eq stream map)
                                TRIG_FADE  8      0      a fade onset (``sup_csr_sts.ev_fade_on``) triggers
                                TRIG_LOSS  9      0      a loss of lock (``sup_csr_sts.ev_loss``) triggers
                                PRE        24:16  0x100  pre-trigger depth in rows of 16 entries
0x804   CAPTURE_STATUS  ro      STATE      1:0    0      0 idle, 1 armed, 2 triggered, 3 done
                                HALF       2      0      the trigger fell inside a symbol row at ``TAP`` 4
                                START      28:16  0      ``CAPTURE_RAM`` index of the oldest entry of the last
                                                         triggered capture
======  ==============  ======  =========  =====  =====  ======================================================

``CAPTURE_CTRL`` is of the control class and takes effect in the clock after
the write. ``CAPTURE_RAM`` is a read-only window of 8,192 words at
0x8000-0xFFFF. Word i holds entry i of the capture SRAM (a sample, or a
symbol at ``TAP`` 4), with the real part
sign-extended in bits 15 to 0 and the imaginary part sign-extended in bits 31
to 16. A write to the window fails with ``pslverr``, and so does a read while
the capture is armed or triggered, which returns zero. The capture SRAM is not
cleared by reset. The behaviour is described in the nsy_csr chapter.

Equalizer tap window
~~~~~~~~~~~~~~~~~~~~

``EQ_TAPS`` holds two words for each of the 28 complex tap accumulators of
nsy_eq. Tap i of branch b (0 hxx, 1 hxy, 2 hyx, 3 hyy) has index 7b + i, and
its real and imaginary parts are at the offsets below. The value is the 24-bit
accumulator (unity is 0x200000). Reset and flush set the start taps of the
nsy_eq chapter. Their real parts of hxx and hyy (taps 0 to 6) read
0xFFFD1000, 0xFFFEE000, 0x000AC000, 0x00127000, 0x000AC000, 0xFFFEE000 and
0xFFFD1000 after a snapshot, and every other entry reads zero.

The window has its own access type, because a read and a write reach two
different buffers. A read returns the snapshot entry and a write goes to the
staging buffer, which cannot be read back.

===============  ========  =====  ===================================================
Offset           Access    Bits   Meaning
===============  ========  =====  ===================================================
0x1000 + 8n      snapshot  23:0   real part of tap n, 0 to 27
0x1004 + 8n      snapshot  23:0   imaginary part of tap n, 0 to 27
0x10E0-0x10FF    snapshot         indices 28 to 31, read zero, writes ignored
===============  ========  =====  ===================================================

A read returns the snapshot entry, sign-extended to 32 bits, and takes one
APB wait state, in which nsy_eq registers the entry. The snapshot is
taken by ``COMMAND.TAP_SNAP`` and holds all 28 taps of one clock, so the words
read after one snapshot are consistent while the taps adapt. The snapshot
reads zero after reset, and a flush leaves it alone, so a read after a retune
returns the taps from before the flush until the next ``TAP_SNAP``.

A write goes to the staging buffer of nsy_eq, and bits 31 to 24 are dropped.
The value 0x800000 (-2^23) lies outside the accumulator range and is written
as 0x800001. A write must set ``pstrb[2:0]``, and ``pstrb[3]`` is ignored. The
same rules hold for indices 28 to 31. A write fails with ``pslverr`` and
changes nothing if it leaves any of ``pstrb[2:0]`` low or if
``EQ_TAP_STATUS.LOAD_PENDING`` reads one, because nsy_eq takes the staging
entries only when the load is applied.

``COMMAND.TAP_LOAD`` copies the whole staging buffer into the taps with the
next beat that nsy_eq accepts. ``LOAD_PENDING`` reads one from the clock after
the command until that beat. A flush drops a pending load, and so does a flush
in the clock of the command. Either sets ``LOAD_DROPPED``, which stays set
until the next ``TAP_LOAD``, so a load has been applied when ``LOAD_PENDING``
and ``LOAD_DROPPED`` both read zero. The meetings of a load with adaptation
are given in the nsy_eq chapter and the interface chapter.

Notes
-----

Interrupt causes are set from one-clock events of nsy_sup, except ``CW_DROP``,
which is set in a clock in which ``llr_sup_sts.drop_count`` differs from its
value in the previous clock (never in the first clock after reset), and ``SLIP``, which is set in every clock in which
``tr_sup_sts.slip`` or ``cpe_sup_sts.slip`` is high. ``CAPTURE`` is set at the
end of the clock that follows the write of the last row of a capture. ``irq`` is high while any
bit of ``IRQ_STATUS`` is set together with its ``IRQ_ENABLE`` bit, so it rises
two clocks after the clock of the cause or after the clock that completes the
enabling write.

A read of ``STAMP_TIME_LO`` holds bits 63 to 32 of the same stamp, and a read of
``STAMP_TIME_HI`` returns the held value, so a read of the two in that order is
consistent. ``STAMP_TIME_HI`` reads zero until ``STAMP_TIME_LO`` has been read.

``PILOT`` drives the pilot fields of nsy_cpe, nsy_fsy and nsy_llr, so they can
never disagree. The pattern registers hold the preamble patterns as 64-bit
values split into halves.

Register reset values for the unit tunables are starting points. The unit
chapters give the useful range of each field. The reset column of a status
field other than ``ID`` and ``VERSION`` is the value with every source at its
own reset value, since a status register shows its source as it is.
