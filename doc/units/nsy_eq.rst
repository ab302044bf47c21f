nsy_eq
======

nsy_eq is the polarization and channel equalizer of the receive chain. It is a
2x2 butterfly of four complex FIR filters (hxx, hxy, hyx, hyy) with 7 T/2-spaced
taps each, computing 8 output symbols per stream on every beat. The taps adapt
by the constant modulus algorithm (CMA) on a programmable decimated subset of
symbols during acquisition. After carrier lock they adapt by CMA at the
tracking step, and from the DD start by decision-directed LMS, with decisions
taken on symbols derotated by the carrier phase that nsy_cfe and nsy_cpe feed
back, and with a step that scales with the SNR estimate of
nsy_llr. Both updates share one gradient, step and accumulation datapath. In SP
modes only the hxx filter runs. A stream map behind the butterfly exchanges the
two output streams and delays either by up to three symbols on request from
nsy_fsy. The unit reports a smoothed CMA dispersion to the lock detector in
nsy_sup, and the taps can be read through a snapshot and loaded through a
staging buffer.

In DP-BPSK a separation term joins the CMA error, so that a unitary
polarization state that leaves both outputs mixed but of constant modulus is
still resolved. In DP modes a detector of degenerate convergence reloads the Y
row orthogonal to the X row when both rows converge on one polarization. Every
Y row reload, by the detector or by ``ortho``, is reported in the status and
marked on the first output beat computed with the new row, so that nsy_cpe
erases the stream until it is resolved again.

Ports
-----

====================  =========  ==================  =================================================
Port                  Direction  Type                Meaning
====================  =========  ==================  =================================================
``clk``               in         logic               450 MHz clock
``rst_n``             in         logic               asynchronous reset, active low
``csr_eq_mode``       in         ``mode_e``          SP/DP BPSK/QPSK mode
``csr_eq_cfg``        in         ``eq_cfg_t``        adaptation steps, decimations and lane
``sup_eq_ctl``        in         ``eq_ctl_t``        flush, adaptation enables, freeze, ortho reload
``sup_eq_fade``       in         ``fade_t``          fade window as converter-beat tags
``tr_eq_valid``       in         logic               input beat valid
``tr_eq_beat``        in         ``t2_beat_t``       16 T/2 samples per stream, even index on a symbol centre
``fsy_eq_map``        in         ``eq_map_t``        stream map request
``cfe_eq_phase``      in         ``cfe_eq_phase_t``  NCO phase and step of each nsy_cfe output beat
``cpe_eq_phase``      in         ``cpe_eq_phase_t``  causal Viterbi-Viterbi phase per stream
``llr_eq_snr``        in         logic [15:0]        SNR estimate, 8 fraction bits
``csr_eq_tap``        in         ``eq_tap_req_t``    tap window request
``eq_cfe_valid``      out        logic               output beat valid
``eq_cfe_beat``       out        ``sym_beat_t``      8 symbols per stream
``eq_cfe_exchange``   out        logic               stream exchange mark of the output beat
``eq_cfe_reload``     out        logic               Y row reload mark of the output beat
``eq_csr_tap``        out        ``eq_tap_rsp_t``    tap window read data and load state
``eq_csr_flush``      out        logic               the flush as registered at the unit input
``eq_sup_sts``        out        ``eq_sts_t``        dispersion estimate, DD state and reload event
====================  =========  ==================  =================================================

Fields
------

==============================  =====  ============================================================
Field                           Width  Meaning
==============================  =====  ============================================================
``eq_cfg_t.cma_step``           5      acquisition step exponent s, the update is scaled by 2^-s
``eq_cfg_t.cma_decim``          4      selected windows have an index that is a multiple of 2^cma_decim
``eq_cfg_t.cma_lane``           3      symbol lane (0 to 7) used in a selected window
``eq_cfg_t.dd_step``            5      tracking step exponent, scaled by the SNR table in the DD setting
``eq_cfg_t.dd_decim``           4      tracking decimation, used as D in the tracking setting
``eq_cfg_t.dd_lms``             1      the tracking setting is DD-LMS (set) or CMA (clear),
                                       DD-LMS after reset
``eq_ctl_t.flush``              1      clear datapath and loop state while asserted
``eq_ctl_t.cma_en``             1      CMA updates enabled
``eq_ctl_t.dd_en``              1      tracking updates enabled while ``cma_en`` is low
``eq_ctl_t.dd_wait``            1      the tracking setting is the CMA tracking setting
                                       while set, whatever ``dd_lms``
``eq_ctl_t.freeze``             1      tap updates discarded while asserted
``eq_ctl_t.ortho``              1      reload the Y row orthogonal to the X row
``eq_sts_t.dispersion``         16     smoothed CMA dispersion, 4096 = 1.0
``eq_sts_t.dispersion_valid``   1      at least 256 dispersion samples since the last flush
``eq_sts_t.dd_active``          1      the newest window selected for update gave a DD update
``eq_sts_t.dd_step``            5      SNR-scaled step of the newest window selected for update
                                       in the DD setting
``eq_sts_t.reload``             1      high for one clock after a beat that starts a run of Y row
                                       reloads (`Reload report`_)
``eq_tap_req_t.snap``           1      copy the taps into the snapshot in this cycle
``eq_tap_req_t.load``           1      request a load of the staging buffer into the taps
``eq_tap_req_t.write``          2      write ``data_re`` (bit 0) and ``data_im`` (bit 1) into
                                       staging entry ``index`` in this cycle
``eq_tap_req_t.index``          5      tap index 7b + i for branch b (0 to 3 for hxx, hxy, hyx,
                                       hyy) and tap i, 28 to 31 unused
``eq_tap_req_t.data_re/im``     24     accumulator value to write
``eq_tap_rsp_t.data_re/im``     24     snapshot entry ``index`` of the cycle before, from a register,
                                       zero for 28 to 31
``eq_tap_rsp_t.load_pending``   1      a load has been requested and has not been applied yet
==============================  =====  ============================================================

``sup_eq_ctl.flush`` is registered at the unit input. A flush therefore acts
from the clock after it reaches the port and ends one clock after it falls
there, and in this chapter the flush of a clock is the registered value.
``eq_csr_flush`` carries it to nsy_csr, which judges the tap window requests
against the same flush clocks. The other fields of ``sup_eq_ctl`` act in the
clock in which they reach the port.

Number formats
--------------

All values are two's complement unless marked unsigned. Shifts written ``>>``
are arithmetic (floor) shifts. ``rnd(v, k)`` is ``(v + 2^(k-1)) >> k`` for
k >= 1 and ``v`` for k = 0 (round half up). ``sat(v, W)`` clamps v to
[-(2^(W-1)-1), 2^(W-1)-1].

==================  ====================  ========================================
Quantity            Format                Notes
==================  ====================  ========================================
input sample        10 bits per rail      ``cplx_t``, -512 is accepted
tap accumulator     24 bits per rail      value = acc / 2^21, range +-(2^23-1)
tap coefficient     12 bits per rail      c = acc >> 12, value = c / 2^9
FIR sum             26 bits per rail      exact, cannot overflow
output symbol       10 bits per rail      saturated to +-511
R2                  constant 65536        target modulus 256 output LSB
d (modulus error)   14 bits               range [-7136, 1024]
e (CMA error)       16 bits per rail      range [-14244, 14244], ±16383 with the
                                          DP-BPSK separation term
g (gradient)        25 bits per rail      exact, cannot overflow
dispersion state    22 bits unsigned
==================  ====================  ========================================

The coefficient is the accumulator truncated by 12 bits (a floor, not a
rounding, which is a deviation from the rounding rule). The unity tap is
acc = 2^21, so c = 512. The accumulator keeps 12 more fractional bits than
the coefficient, so small steps still accumulate. A tap spans a gain of almost
+-4, which covers input symbol amplitudes from about 64 to 511 LSB at the
converged output modulus of 256.

Beats and windows
-----------------

A beat is accepted in a clock cycle in which ``tr_eq_valid`` is asserted and
``sup_eq_ctl.flush`` is low. Accepted beats are numbered n = 0, 1, 2, ... from
the first accepted beat after the last flush or reset. Every register of the
unit advances only in cycles in which a beat is accepted, so all timing in this
document is counted in accepted beats. Input beat n carries samples X_n[0..15]
and Y_n[0..15], where sample 2k is the centre of symbol k (k = 0 to 7).

Window j (j >= 0) computes the 8 output symbols of input beat j. It holds 21
samples per stream

  W[0..2] = samples 13, 14, 15 of beat j-1,
  W[3..18] = samples 0 to 15 of beat j,
  W[19..20] = samples 0 and 1 of beat j+1,

so window j is complete when beat j+1 is accepted. Samples of beats before
beat 0 are zero. Symbol k of window j is centred on W[2k+3], and its tap
vector is w_i = W[2k+i] for tap i = 0 to 6. Tap 3 is the centre tap, tap 0
multiplies the earliest sample.

The Y sample history advances only on DP beats, which are beats accepted while
the mode is DP. On an SP beat the Y samples are discarded and the history keeps
its content. This matters only when the mode changes without a flush, which a
retune never does.

Butterfly
---------

For each symbol k of window j and each rail, with coefficients c taken from the
tap set H(j) defined in `Tap state`_::

  SX = sum_{i=0..6} cxx[i]*wx_i + cxy[i]*wy_i
  SY = sum_{i=0..6} cyx[i]*wx_i + cyy[i]*wy_i
  A[k] = sat(rnd(SX, 9), 10)
  B[k] = sat(rnd(SY, 9), 10)

The complex product of coefficient (cr, ci) and sample (sr, si) is
(cr*sr - ci*si) + j(cr*si + ci*sr). The sums are exact (at most 26 bits), and
real and imaginary rails are rounded and saturated separately. A is the raw X
row output and B the raw Y row output, before the stream map.

In SP modes the window's hxy terms are left out of SX, B is zero and the Y
row is neither computed nor adapted. The registers of the hxy, hyx and hyy
branches, the Y sample history and the Y error path are disabled on SP beats,
so they do not toggle.

The mode of window j is the mode sampled in the cycle beat j+1 is accepted (DP
for ``MODE_DP_BPSK`` and ``MODE_DP_QPSK``).

Adaptation settings
-------------------

The taps adapt in one of three settings. The CMA setting applies while
``cma_en`` is high. While ``dd_en`` is high and ``cma_en`` is low, the tracking
setting applies, which is the DD setting when ``dd_lms`` is set and
``dd_wait`` is low, and the CMA tracking setting otherwise. When both enables
are high, ``cma_en`` takes precedence. With dd = ``dd_lms`` and not
``dd_wait``, the step s and the decimation D of window j are::

  s = cma_en ? cma_step  : (dd ? min(dd_step + t(snr), 31) : dd_step)
  D = cma_en ? cma_decim : dd_decim

where t is the SNR table of `SNR-scaled step`_. The CMA tracking setting is
the CMA update at the tracking step and decimation. The DD setting is the
reset choice, and nsy_sup holds ``dd_wait`` high from carrier lock until the
DD start, so the taps adapt at the tracking step in between (`Handover from
CMA`_). Window j is selected when
``(j mod 2^cma_decim) = 0`` and selected for update when ``(j mod 2^D) = 0``.
Selection governs the dispersion sample, selection for update governs the
update. In a window selected for update one symbol, lane L = ``cma_lane``, is
used in either setting. Each row gives an error e from its output y (A[L] for
the X row, B[L] for the Y row), by the CMA rule below in the CMA and CMA
tracking settings and by the decision-directed rule of
`Decision-directed error`_ in the DD setting.

The gradient, step and accumulation are the same for both errors. For each tap
i and input stream with sample w_i = (wr, wi) of lane L, the gradient is
g = e * conj(w_i)::

  gr = er*wr + ei*wi
  gi = ei*wr - er*wi

and the accumulator change is delta = rnd(g, s) per rail. The X row error
updates hxx (with wx_i) and hxy (with wy_i). The Y row error updates hyx (with
wx_i) and hyy (with wy_i). Each accumulator rail becomes
``sat(acc + delta, 24)``. An update from an SP window changes hxx only.

CMA error
---------

Per row::

  d   = (R2 + 32 - (yr*yr + yi*yi)) >> 6
  er  = rnd(yr * d, 8)
  ei  = rnd(yi * d, 8)

which is ``e = y (R2 - |y|^2)`` scaled by 2^-14.

An update from window j exists when all of these hold:

- window j is selected for update,
- ``cma_en`` or ``dd_en`` was high in the cycle beat j+1 was accepted,
- none of beats j and j+1 is faded or carries ``slip``,
- in the DD setting, window j is neither held nor settling (`DD hold`_)
  and its cfe pulse (`Carrier phase`_) is available,
- no load of the staging buffer is applied with beats j+2 to j+10, or j+2 to
  j+11 for a DP-BPSK window (`Tap window`_).

``cma_en``, ``dd_en``, ``dd_wait``, ``cma_step``, ``cma_decim``, ``dd_step``,
``dd_decim``, ``dd_lms``, ``cma_lane``, ``llr_eq_snr`` and the mode are all
taken from the cycle beat j+1 was accepted, so a change of setting first applies to the update from the
window completed by the next accepted beat. The update is applied with beat
j+10 unless ``freeze`` is high in the cycle that beat is accepted, in which
case it is discarded. The update of a DP-BPSK window is applied with beat j+11
instead, because its error takes one more stage (`DP-BPSK separation`_).
Rounding, saturation, freeze, fades, slips, the ortho reload and the loop
latency are the same in both settings.

With beat j+7, for every window j selected for update while ``cma_en`` or
``dd_en`` is high, ``dd_active`` is set if window j is in the DD setting and
still has an update, and cleared otherwise. Still has an update means every
condition above holds except that loads applied with beats j+7 to j+10 (j+11
for DP-BPSK) and ``freeze`` are not taken into account. In the DD setting ``dd_step`` of the
status takes the step s of window j with the same beat. Both are zero after
reset and flush.

DP-BPSK separation
------------------

With real bits x and y, the state X = (x + jy)/sqrt(2), Y = (x - jy)/sqrt(2)
and every state between it and the separated one give outputs of constant
modulus, so the CMA error does not move the taps along that direction. The
squares X^2 = jxy and Y^2 = -jxy then have zero mean, and the M = 2 estimator
of nsy_cfe sees no carrier. Each row therefore adds a separation term to its
error, which descends on the lag-one statistic Q = E[y[n]^2 conj(y[n-1])^2].
``|Q|`` is R2^2 for a separated row and zero for an evenly mixed one, and it does
not depend on the carrier frequency. The term is added in DP-BPSK windows in
the CMA setting only, and only while the row is still mixed (below). Tracking
adapts by CMA alone as in the other modes, and the DD setting separates the
rows by its decisions.

For lane L of a row, y is symbol L and y' the symbol before it, which is
symbol L-1 of the same window or, for L = 0, symbol 7 of window j-1 (zero for
window 0). Both are raw row outputs before the stream map::

  sq(u)  = (rnd(ur*ur - ui*ui, 8), rnd(2*ur*ui, 8))
  s      = sq(y),  s' = sq(y')
  l      = s * conj(s')
  m      = rnd(Qs, 6)
  v      = rnd(Im(conj(q) * (l - m)), 8)
  zr     = rnd(yi * v, 4)
  zi     = rnd(-yr * v, 4)
  e      = sat(e_cma + z, 15)

where Qs is the smoothed statistic of the row below and q is one of 1, j, -1
and -j, the axis nearest to it. The squares have a modulus of at most 2040,
so ``|l|`` and ``|m|`` are at most 4,161,600 and ``|v|`` stays below 32,768. For outputs
normalized to 256, z is ``-2 nu j y Im(conj(q) (l - m))`` in the units of the
CMA error with nu = 2. This is the one-sided stochastic gradient of ``|Q|`` with
its radial part removed, so the modulus is left to CMA. Without that
projection the term pushes the modulus up and CMA settles above 256.

m is the running mean of l. At a separated row l has a mean of R2^2 at twice
the per-symbol carrier angle, and an axis q that is off that angle by δ would
leave a mean term Im(conj(q) l) proportional to sin δ, which turns the common
phase of the row by a fixed amount with every update. Subtracting m removes
that mean, so the row turns only by what the smoothing leaves, while the part
of l that varies with the symbols still separates the rows. The error saturates
at 15 bits so that the gradient g = e conj(w) fits its 25 bits with both error
rails at the limit and input samples of -512.

The term is added only when the magnitude of m, taken as
``max(|m.re|, |m.im|) + (min(|m.re|, |m.im|) >> 1)``, is below 2^15, which is
half of the value 2^16 that a separated row of modulus 256 gives. Above that
the error is e_cma unchanged and unsaturated. The term is there to lift a
row out of the mixed region, and the rest is left to CMA as in the other
modes. In ``test-top-dp-bpsk`` (random rotating state) the carrier did not
settle with an ungated term, and the run missed its BER bound, while with the
gated term it meets it. A row that CMA leaves less than about 20 degrees from
separation keeps that mixing, which costs up to about 0.5 dB on its decisions
in the CMA tracking setting.

Each row keeps a smoothed statistic Qs (two rails of 30 bits, zero after
reset, flush and a load of the staging buffer). A DP-BPSK window that gives a
dispersion sample (`Dispersion`_) adds its l with beat j+8::

  Qs = Qs - rnd(Qs, 6) + l

unless a load is applied with that beat or with one of beats j+2 to j+7,
because such a window was computed with the taps from before the load. q
and m of window j are taken from Qs as it is in the cycle beat j+6 is
accepted, that is after the samples of windows up to j-3. q is the first
that applies of: 1 when Qs.re >= ``|Qs.im|``, -1 when -Qs.re > ``|Qs.im|``, j when
Qs.im > ``|Qs.re|``, and -j. An axis is enough for the sign of the projection,
and 45 degrees off still leaves 0.7 of the gain.

The mixed state is a stationary point of ``|Q|``, and the term leaves it on the
noise of the outputs. In floating-point runs of this rule, without the gate,
on a one-tap 2x2 channel at Es/N0 12 dB and the CMA step s = 5, mixed and
random states separated within 300 windows at carrier offsets of 0, Rs/32,
Rs/16 and Rs/8, and the common phase of the separated rows moved by at most
1.4 rad over the following 2,000 windows. Both rows follow the same rule and can land on the
same polarization, which the detector below resolves. The separation must
fit the carrier step of nsy_sup (16,384 symbols at the reset timeout), because
a DP-BPSK output in the mixed state already has a low dispersion and passes
the CMA step at once. Only ``cma_decim`` = 0 with s = 5 has been run
(``test-eq`` case ``bpsk_mixed`` and ``test-top-dp-bpsk-mixed``). Each step of
``cma_decim`` doubles the separation time.

The error of a DP-BPSK window is registered one beat later than in the other
modes, in every setting, so the CMA and DD loops are 10 beats long in
DP-BPSK. The DD decision, the ψ update and ``dd_active`` keep their beats
(j+6 and j+7), only the error that enters the gradient moves to j+8. The
multiply of stage j+8 takes e_cma * 16 + 8 into its partial-product tree, so
one final add and the saturation follow it in the stage. This path has not
been synthesized. Because the mode changes only with a flush, updates of the
two lengths never meet. If it changes without one, an update from a DP-BPSK
window and an update from a window of another mode can be due with one beat,
and only the DP-BPSK update is applied.

Degenerate detection
--------------------

In DP modes three smoothed cross products of the raw rows (two rails of 28
bits each, zero after reset and flush) watch for both rows carrying one
polarization, at the same symbol or one symbol apart. With A, B the lane
symbols of the two rows and A', B' the symbols before them, as for y' above,
a DP window in the CMA setting that gives a dispersion sample adds with beat
j+7::

  D0 = D0 - rnd(D0, 6) + A * conj(B)
  D1 = D1 - rnd(D1, 6) + A * conj(B')
  D2 = D2 - rnd(D2, 6) + A' * conj(B)

If any of the three holds ``|Re|`` + ``|Im|`` >= 2^21 in the cycle beat n is accepted
(before the update of that beat), the three states are cleared with beat n,
dropping the sample of that beat, and a reload is noted. The noted reload is
applied with beat n+1 as if ``ortho`` were high, provided ``cma_en`` is high
in that cycle. The threshold is half of R2 in the state units. A separated or
mixed pair of outputs gives a mean cross product near zero and a degenerate
pair one of magnitude near R2.

The detector belongs to the CMA setting. With every accepted beat while
``cma_en`` is low, and with a beat that applies a load, the three states and
a noted reload are cleared, and samples from windows computed with the taps
from before a load (windows n-10 to n-2 for a load with beat n) are dropped.
A flush clears them too. The detector therefore never reloads the Y row in a
tracking setting, and a load is never overwritten by a reload. The reload and
nsy_sup's ``ortho`` have the same effect and can meet on one beat.

The rule assumes independent data on the two polarizations. Identical
payloads on X and Y give a mean cross product near R2 on separated rows, and
the Y row is then reloaded about every 44 selected windows for as long as CMA
runs. Y row updates still in flight when the reload applies are kept, as
after ``ortho``. They come from a converged degenerate row, so they are small
against the reloaded taps, and CMA continues from there.

A pair is found in one of two ways:

- In the CMA setting this detector finds a pair on either polarization at the
  same symbol or one symbol apart.
- nsy_fsy finds a pair on either polarization up to three symbols apart from
  the preambles, at its detection in search and at every preamble check, in
  every setting, and nsy_sup answers its degenerate report with ``ortho``
  (nsy_fsy chapter). A pair that forms in a tracking setting, or that this
  detector misses, is therefore reloaded after the next detection or preamble
  check.

Rows three or more symbols apart on one polarization are seen by neither.

Reload report
-------------

A Y row reload is applied with beat n when ``ortho`` is high in the cycle
beat n is accepted or a noted detector reload is due with it, and no load of
the staging buffer applies with beat n. ``ortho`` stays high for many beats,
so the reloads of consecutive beats form one run, and only the first beat of
a run is reported: beat n starts a run when it applies a reload and beat n-1
(the previous accepted beat since the flush) did not.

For a beat n that starts a run:

- ``eq_sts_t.reload`` is high for exactly one clock, the cycle after beat n
  is accepted. nsy_sup counts these pulses and raises an interrupt cause
  (nsy_sup chapter).
- ``eq_cfe_reload`` is set on output beat n-1, the first output beat whose
  Y row is computed with the reloaded taps (window n-1 uses the taps after
  beat n). It is valid with ``eq_cfe_beat`` like the exchange mark, and
  nsy_cfe passes it on with its beat. nsy_cpe erases its streams from that
  beat on until it resolves them again (nsy_cpe chapter), because the stream
  carried by the Y row changes polarization and its phase and rotation are no
  longer known.

The mark is set only on DP output beats and never on beat n-1 < 0, and the
status pulse is given in every mode. Every beat of a run, the first included,
loads the DD hold and settle counters (`DD hold`_), so after a reload in the
DD setting the residual phase of both rows is taken again from nsy_cpe and
settles before the DD updates resume. A load of the staging buffer is not a
reload and is not reported, because software chose the new taps.

Step and stability
------------------

For a normalized output y/256 and input samples near 256 LSB, the step in
floating point is mu = 2^-(s+3). With one update per beat and the 9-beat loop
delay, s = 0 is unstable. The ranges below were measured on the 9-beat loop
without the separation term. DP-BPSK, with its 10-beat loop and a
separation gain of up to 2 nu = 4 times the CMA scale along the separating
directions, has been run only at s = 5 and at s = 0 and 4 in short directed
cases, so its stability limit is not measured. In runs of the reference model on the unit
testbench channel (DP-QPSK, RRC pulses with roll-off 0.25, symbol-centre
amplitude 170 LSB, random polarization, four seeds), steps s = 1 to 6 brought
the dispersion below 200 within 1,200 beats at ``cma_decim`` = 0 and s = 8
within 4,600 beats. s = 4 to 6 are the recommended acquisition steps. Each
step of ``cma_decim`` halves the update rate, so it must be matched by a smaller
s for the same acquisition time.

The DD error is scaled by 8 so that, for a small radial error of a converged
symbol, it equals the CMA error of the same symbol, and a DD step s has the
same loop gain as a CMA step s. The DD loop has the same delay as the CMA
loop (9 beats, 10 in DP-BPSK), so the radial mode has the same stability
limit. The residual phase
tracker and the common phase of the taps both act on the tangential part of
the error, so their gains add on that mode. By a root estimate of the two
delayed integrators (4 and 9 beats, tracker gain up to 0.14) that mode needs
s >= 3, which no test has checked at its limit. The estimate leaves out
nsy_cfe, whose carrier loop follows the same row output. In the SP-BPSK
acceptance chain at ``dd_decim`` = 0, DD-LMS that started at the handover
lost tracking with ``dd_step`` = 7 at Es/N0 8 and 13 dB. Started 6,000
cycles or more into ``SUP_TRACK``, the same step matched CMA tracking at
8 dB and made no error at 13 dB, so the handover is the weak
point rather than the step. nsy_sup therefore delays the DD setting past
the nsy_cfe tracking gear (`Handover from CMA`_).

Decision-directed error
-----------------------

Each row output y of lane L is compared with the decision on y derotated by the
carrier phase θ of its row (`Carrier phase`_), and the error is formed in the
frame of y, so the rotation back costs no multiply::

  p       = ((θ + 2^5) mod 2^16) >> 6
  (c, s)  = T(p)
  zr      = yr*c + yi*s
  zi      = yi*c - yr*s

T is the quadrant table of the nsy_cfe chapter on its 257-entry sine table
(amplitude 2047), and (zr, zi) is y rotated by -θ, exact and unscaled. The
decision point P is rotated by +θ into the frame of y::

  BPSK:  (u, v) = T(p)
  QPSK:  (u, v) = T((p + 128) mod 1024)
  a      = (rnd(u, 3), rnd(v, 3))

  BPSK:  P = a if zr >= 0, -a otherwise
  QPSK:  P = a            if zr >= 0 and zi >= 0
         P = (-ai, ar)    if zr < 0 and zi >= 0
         P = -a           if zr < 0 and zi < 0
         P = (ai, -ar)    if zr >= 0 and zi < 0

  er = 8 * (Pr - yr)
  ei = 8 * (Pi - yi)

P has modulus 256, the converged output modulus, at the angle θ (BPSK on the
real axis) or θ + π/4 (QPSK on the diagonals) plus a multiple of the decision.
The constellation follows the mode sampled with beat j+1 (BPSK for
``MODE_SP_BPSK`` and ``MODE_DP_BPSK``). The error rails lie within
±8·(256 + 511), inside the 16-bit error format.

Carrier phase
-------------

The phase that derotates row output y of window j is the nsy_cfe NCO phase of
the symbol that y becomes, extrapolated from an earlier nsy_cfe output beat,
plus a residual phase ψ of the row. ψ starts from the newest causal nsy_cpe
estimate of the stream that y becomes and in the DD setting follows the row's
own decisions (`Residual phase tracker`_).

Every cycle with ``cfe_eq_phase.valid`` high is a cfe pulse, and the pulses
after a flush are numbered k = 0, 1, 2, ... in order. Pulse k carries phase
P_k and step S_k of nsy_cfe output beat k, which is window k of this unit,
because nsy_sup flushes both units together. cpe pulses are numbered the same
way and pulse k carries the causal estimates C_k[0] (stream X) and C_k[1]
(stream Y) of window k. For window j the unit uses cfe pulse j-15::

  θ = (P + (120 + m) * S + (ψ >> 8)) mod 2^16

where P and S come from cfe pulse j-15 and ψ is the residual phase of the
row as it is in the cycle beat j+4 is accepted. m is the symbol position that
y takes in the output beat after the stream map: m = L + (swap ? delay_y :
delay_x) for the X row and m = L + (swap ? delay_x : delay_y) for the
Y row, with the map as it is in the cycle beat j+1 is accepted. In SP windows
m = L. The output stream r that y becomes is swap for the X row and 1 - swap
for the Y row (0 in SP windows).

The unit keeps the 8 newest cfe pulses and the 8 newest cpe pulses. cfe pulse
j-15 is looked up in the cycle beat j+3 is accepted and cpe pulse j-33 in the
cycle beat j+4 is accepted. A pulse is available when it arrived in an earlier
cycle and is still among those kept, and j >= 15 (j >= 33) holds. With the
present 9-beat nsy_cfe latency, cfe pulse k arrives two cycles after beat k+15
is accepted and cpe pulse k three cycles after beat k+33 is accepted. At one
beat per cycle this is the cycle of beat k+17 and k+36, which the lookups just
follow, and at lower beat rates a pulse arrives at most 2 (cfe) or 3 (cpe)
pulses ahead of its lookup. The 5-beat nsy_cfe schedule brings both 4 beats
earlier, which the 8 kept pulses still cover. The ages below are those of the
lookups and do not shrink with the faster schedule.

==================  ======================================================
Source              Age at the symbol decided (symbol position m of window j)
==================  ======================================================
nsy_cfe NCO phase   15 beats, extrapolated over 120 + m symbols with S
nsy_cpe estimate    newest symbol 257 + m symbols older, window centre a further
                    4K - 0.5 symbols older (K = ceil(N/8) beats), used only as
                    the starting value of ψ at the handover
ψ                   adapted with beat j'+7 from window j' = j - 4 and earlier
==================  ======================================================

A change of the NCO frequency within the 15 beats of extrapolation shifts the
phase by up to 0.1 rad on the windows after a loop update of nsy_cfe in
tracking. The tracker removes this with its own time constant.

Residual phase tracker
----------------------

Each row keeps a residual phase ψ (24 bits unsigned, 2^24 = 2π) and a drift ν
(24 bits, two's complement, same unit per update), both zero after reset and
flush. With beat j+4, for every window j that is not in the DD setting or
is refreshing (`DD hold`_) and whose cpe pulse j-33 is available, ψ of the X
row is loaded with C[r]·2^8 of the X row and ψ of the Y row likewise, and ν
of both rows is cleared. The load then follows the
channel phase through CMA and carrier acquisition, so ψ holds the newest
causal estimate when the DD setting begins.

Otherwise ψ is not loaded in the DD setting. For every window j in the DD setting that
still has an update with beat j+7 (as for ``dd_active``) or is settling with
its cfe pulse available and no load applied with beats j+2 to j+6, each row
adapts ψ with beat j+7 from the rotation products (zr, zi) of its DD error::

  BPSK:  q = (zr >= 0 ? zi : -zi)
  QPSK:  q = (zr >= 0 ? zi : -zi) - (zi >= 0 ? zr : -zr)
  u = rnd(q, 1)
  ψ = (ψ + u + ν) mod 2^24
  ν = wrap24(ν + rnd(u, 6))

with ν taken before its own update in the first line.
The Y row adapts only in DP windows. A load with beat j+4 takes precedence over
an adaptation with the same beat, which happens only when the DD setting ends
or a refresh begins.

The tracker is needed because the causal estimate is more than 260 symbols
old. At the acceptance linewidth (2 x 300 kHz at 2.5 GBaud) the laser phase
drifts by 0.6 rad rms over that age, and a DD error on that phase has a large
tangential part. The taps follow it by rotating their common phase, nsy_cpe
measures that rotation 33 beats later and feeds it back, which closes a
42-beat loop on the common tap phase with no restoring force. With ψ taken
from the row's own decisions the DD error has no mean tangential part, and the
nsy_cpe estimate does not enter θ in the DD setting, so that loop does not
exist.

The drift ν makes the tracker second order. A first-order tracker leaves a
static phase error when the NCO frequency of nsy_cfe differs from the
frequency of the row output, and that error is a mean tangential DD error
which turns the taps until the output frequency meets the NCO frequency.
nsy_cfe measures on the same output, so the two would then follow each other
and the taps would integrate the frequency noise of nsy_cfe. With ν the mean
error is zero at any constant frequency difference.

q is Im(z conj(sign(z))), which for a symbol of modulus 256 at a phase error ε
is about 2^19 ε (BPSK) and 2^19.5 ε (QPSK), so the proportional gain is about
0.10 (BPSK) and 0.14 (QPSK) of the phase error per update, and the drift gain
64 times smaller. The tracker sees the update of window j in the phase of
window j+4, a loop latency of 4 beats. At one update per beat the proportional
path alone has a phase margin of about 67 degrees (BPSK) and 58 degrees
(QPSK) and a time constant of 7 to 10 beats, against a laser phase drift of
about 0.11 rad rms per beat at the acceptance linewidth. The drift path, with
a gain below a quarter of the square of the proportional gain, lowers that
margin by a few degrees.

DD hold
-------

A DD hold counter (6 bits, zero after reset and flush) is loaded with 49 with
every accepted beat that carries ``marker``, ``slip`` or a set fade flag,
that applies a Y row reload (`Reload report`_), or with which a stream-map
change is applied, and otherwise counts down to zero with every accepted
beat. Window j is held when that counter is not zero in the cycle beat j+1 is
accepted, or beat j+1 itself loads it. A held window gives no DD update and
does not adapt ψ. The 15-beat extrapolation of the NCO phase needs 16 beats
after a front NCO step or a slip. The hold is longer so that the taps and ψ
also rest for the nsy_cpe latency and window after a fade, a reload or a map
change, whose symbols nsy_cfe and nsy_cpe see late. A map change is a
request whose swap, ``delay_x`` or ``delay_y`` field differs from the map in
use when it applies (delays compared as sent, before the clamp to 2). A
request that repeats the map does not load the counter, because the symbols
that nsy_cfe and nsy_cpe see do not change.

A DD settle counter (7 bits, 64 after reset and flush) is loaded with 64 with
every accepted beat outside the DD setting (in the CMA and CMA tracking
settings and with both enables low), with every beat that carries a set fade
flag and with every beat that applies a Y row reload. Otherwise it counts
down by one with every accepted beat that neither loads the hold counter nor
finds it above zero in the cycle it is accepted, and stops at zero. A
window in the DD setting finds the counter as it is in the cycle beat j+1 is
accepted, before that beat's change, and is then:

- refreshing, when it is held and the counter is not zero. ψ and ν of both
  rows are then loaded from cpe pulse j-33 as outside the DD setting
  (`Residual phase tracker`_), and the window gives no update.
- settling, when it is selected for update, not held, and the counter is not
  zero. A settling window adapts ψ as a DD window would but gives no tap
  update.

Over the first 64 windows of the DD setting, and over the 64 windows that
follow the hold after a fade or a reload, the tracker therefore learns the
phase and frequency of the row output before the taps follow its decisions.
Without the settle the first DD updates push the taps with the phase error of
the starting value. Without the refresh, ψ would leave a fade with the phase
it had at the onset, while the laser phase has walked on through the fade, and
a reloaded Y row would keep the ψ of the polarization it carried before. A
counter that runs out during a fade or a hold starts again, so the settle
always follows the hold. A marker, slip or map change in the DD setting
holds the windows without a new settle, because ψ stays valid across them,
and the held windows refresh ψ only while a settle is pending. The CMA
tracking setting also reloads ψ from nsy_cpe, so a fall of ``dd_wait`` or a
write that sets ``dd_lms`` during tracking starts a new settle as the handover
from CMA does.

SNR-scaled step
---------------

The DD step is ``dd_step`` plus t(snr), with snr = ``llr_eq_snr`` taken in the
cycle beat j+1 is accepted and clamped to 31:

=================  ===============  =====
``llr_eq_snr``     Es/N0            t
=================  ===============  =====
4096 and above     12.0 dB and up   0
2048 to 4095       9.0 to 12.0 dB   1
1024 to 2047       6.0 to 9.0 dB    2
512 to 1023        3.0 to 6.0 dB    3
0 to 511           below 3.0 dB     4
=================  ===============  =====

An SNR of 0 means no estimate yet and takes the smallest step. At the
uncoded 10^-3 point (about 6.8 dB for BPSK and 9.8 dB for QPSK) ``dd_step`` = 7
gives s = 9 and s = 8. The step is zero (no update) in fades, on slipped beats
and while frozen, as for CMA.

Handover from CMA
-----------------

nsy_sup holds ``cma_en`` high in ``SUP_TIMING``, ``SUP_CMA`` and
``SUP_CARRIER`` and passes from ``SUP_CARRIER`` to ``SUP_FRAME`` when the
frequency-variance and VV-magnitude lock detectors both report lock. With
the entry to ``SUP_FRAME`` ``cma_en`` falls and ``dd_en`` rises in every
format, and ``dd_en`` then stays high through ``SUP_TRACK`` and
``SUP_HOLDOVER`` (where ``freeze`` is also high) until the next flush. The
taps therefore adapt at the tracking step and decimation from carrier lock
on, and the degenerate detector, which belongs to the CMA setting, stops
there in DP modes.

With ``dd_lms`` set, ``dd_wait`` stays high after carrier lock, so the
equalizer runs the CMA tracking setting, until nsy_sup has switched nsy_cfe
to its tracking gains (``cfe.track``), a further 8,191 ticks have passed
since carrier lock and the VV lock flag is set. ``dd_wait`` then falls, the
residual phase tracker starts from the newest causal nsy_cpe estimate and
settles over 64 windows, and the DD updates continue from the taps that CMA
reached. ``dd_wait`` rises again whenever the VV lock flag clears, which
returns the equalizer to CMA tracking until the flag is set again, and the
next fall starts a new settle. With ``dd_lms`` clear the equalizer stays in
the CMA tracking setting (nsy_sup chapter).

Carrier lock must come first because the extrapolated NCO phase and the
starting value of ψ come from nsy_cfe and nsy_cpe. The DD start waits for
the carrier tracking gear because the DD update and the carrier loops act on
the same row output, and a handover at carrier lock in the SP-BPSK
acceptance chain turned the hxx taps one T/2 sample either side of the
centre negative while the nsy_cfe frequency wandered. Before ``dd_wait``
existed, the CMA setting itself ran on from carrier lock to the DD start at
``cma_step`` and ``cma_decim``. The chain runs of `Verification`_ show that
this interval, and not the DD update, made the faults of the DD runs of
``test-top-chain``. The dispersion keeps its CMA meaning in every setting.

Tap state
---------

The tap state is the 4 x 7 complex accumulators. Reset and flush load hxx
and hyy with the start set S and set every tap of hxy and hyx to zero. S is
real, and its accumulator values are S[i] = s[i] * 2^12 with

====  =====  =====  =====  =====  =====  =====  =====
i     0      1      2      3      4      5      6
s[i]  -47    -18    172    295    172    -18    -47
====  =====  =====  =====  =====  =====  =====  =====

so the coefficients c = s[i] are exact. s is the transmit pulse (root-raised
cosine, roll-off 0.25) sampled at T/2 from -1.5 to +1.5 symbols and scaled so
that its gain on a symbol centre of that pulse is one. With the pulse taken
as 1 at its centre, the sum of s[i] times the pulse samples is 512.4, against
512 for the unity tap. S is symmetric, so the Y row is orthogonal to the X row
in the sense below.

The equalizer is the only receive matched filter of the chain, and nsy_tr
passes most of the noise between 0.625 Rs and Rs to its T/2 output. From S
the taps start at the matched filter, while from a unity centre tap they must
find it by adaptation. The direction from the unity tap to the matched filter
is excited only by that out-of-band noise, so the updates move along it
slowly, and at the tracking step the taps had not converged within the first
10^5 symbols after carrier lock. ``make eq-stage-snr`` measures the SNR of
the unit output in ``test-top-chain-cma`` (SP-BPSK, Es/N0 12 dB, first
acquisition to symbol 99,000, blocks of 4,096 symbols, phase taken from the
transmitted symbols over 33 symbols). On the same nsy_tr samples it measures
the centre samples alone and the least-squares 7-tap filter, and on the same
converter codes the NumPy receiver of ``make accept``:

===============================  ===================  ===================
Quantity                         ``SUP_FRAME``        ``SUP_TRACK``
===============================  ===================  ===================
nsy_tr centre samples alone      9.5 to 9.6 dB        9.5 to 9.7 dB
least-squares 7-tap filter       11.4 to 11.6 dB      11.5 to 11.7 dB
unit output, start set S         11.3 to 11.5 dB      11.4 to 11.6 dB
unit output, unity centre tap    10.2 to 10.5 dB      10.6 to 11.1 dB
NumPy receiver, after its CMA    11.3 to 11.4 dB      11.0 to 11.5 dB
===============================  ===================  ===================

The unity row was measured by the same target on the revision before S. With
the unity start the two taps next to the centre stood between -0.05 and
+0.01 of the centre tap in ``SUP_FRAME`` and reached 0.11 and 0.12 by symbol
99,000, where the least-squares filter has 0.55 to 0.66. That loss made the
one wrong decision of ``test-top-chain-cma`` on that revision, in
``SUP_FRAME`` at position 305 of a frame. The unit output of that symbol was
-0.015 of the symbol level, where the least-squares filter on the same
samples gives +0.42 and the NumPy receiver +0.42 after its equalizer. With S
the unit output of that symbol is +0.42 (``dv/scripts/nsy_eq_stage_snr.py``
with ``--symbol``). The CMA and DD updates then refine S toward the least-squares filter, whose
outer taps (at 1 and 1.5 symbols) are -0.12 to -0.18 and -0.05 to -0.08 of
the centre tap instead of the -0.06 and -0.16 of the sampled pulse.

When ``ortho`` is high in the cycle beat n is accepted, the Y row is loaded
from the X row as it was before beat n (before the X row update applied with
beat n)::

  hyy[i] = conj(hxx[6-i])
  hyx[i] = -conj(hxy[6-i])

This makes the Y row the para-unitary complement of the X row, so the two rows
cannot converge on one polarization. nsy_sup asserts it when nsy_fsy reports a
degenerate equalizer, and the unit reloads the Y row in the same way after its
own detection (`Degenerate detection`_). An update for the Y row applied with
the same beat is discarded, the X row update is applied as usual.

A load from the staging buffer (`Tap window`_) applied with beat n replaces all
28 accumulators with the staging entries, and takes precedence over the update
and the ortho reload of that beat.

The tap set H(j) used by window j is the accumulator state after beat j+1,
that is after the updates applied with beats up to j+1. The update from window
j is therefore first used by window j+9, or j+10 in DP-BPSK.

A bit-exact model processes every accepted beat n in this order:

1. Set ``dd_active`` and the status ``dd_step`` from window n-7, and note
   its tracker steps. Evaluate the fade flag of beat n and append it to the
   history.
2. Apply the pending update from window n-10 (n-11 in DP-BPSK), if any and
   ``freeze`` is low. If ``ortho`` is high or a detector reload is due, the Y
   row instead takes the reload computed from the X row before this step,
   and beat n applies a Y row reload. It starts a run when beat n-1 applied
   none, which raises ``reload`` in the next cycle and notes the mark for
   output beat n-1. If
   a load applies with beat n, all taps instead take the staging entries, no
   reload is applied, the
   updates queued for beats n+1 to n+8 (n+9 in DP-BPSK) are dropped and
   windows n-9 to n-2 (n-10 to n-2) lose their updates, and Qs, the
   detector states, a noted reload and the pending statistic and detector
   samples are cleared. Then, with ``cma_en`` low or a load, clear the
   detector states and a noted reload. Otherwise test the detector states,
   clear them and note a reload for beat n+1 if one meets the threshold, or
   else add the detector sample of window n-7.
3. Form window n-1 (if n >= 1) with the controls and the stream map sampled
   with beat n and compute A and B with the current taps. Update the DD hold
   and settle counters with beat n, after noting for window n-1 whether it
   is held, refreshing or settling.
4. In the CMA setting, compute the update from window n-1 and queue it for
   beat n+9 (n+10 in DP-BPSK for the CMA tracking setting). In DP-BPSK the
   CMA error of a window of the CMA setting, window n-1, waits, and the
   separation term of window n-6 is formed now, with q and m from Qs before
   step 5 of this beat (after the samples of windows up to n-9), and its
   update queued for beat n+5. In the DD setting, complete the update from
   window n-4 with cfe pulse n-19 (if available with beat n-1) and the
   current ψ, and queue it for beat n+6 (n+7 in DP-BPSK). If window n-4 is
   not in the DD setting or is refreshing, and cpe pulse n-37 is available
   with beat n, load ψ from it. Otherwise add the tracker steps noted in step 1 to ψ.
5. Update the dispersion state with the sample from window n-9, and in
   DP-BPSK the statistic Qs of each row with the sample of window n-8.
6. Load a pending map request that applies from beat n, run the stream map
   on window n-6 and emit output beat n-6 in the next cycle.

Loop latency
------------

=====  ============================  ==========================================
Beat   Stage                         Operation on window j
=====  ============================  ==========================================
j+1    window                        window registered, controls and map
                                     sampled, DD hold evaluated
j+2    multiply                      28 complex tap products per symbol and row
j+3    sum 1                         two adder levels, cfe pulse j-15 looked up
                                     and extrapolated per row
j+4    sum 2                         two adder levels, row sums SX, SY, ψ
                                     added, θ per row, cpe pulse j-33 loaded
                                     into ψ outside the DD setting
j+5    round                         A, B rounded and saturated, T(p) and the
                                     decision points a per row
j+6    modulus                       lane L selected, d (CMA) or the rotation
                                     products zr, zi (DD)
j+7    error                         e, CMA or DD, the status and the ψ update
j+8    gradient                      g for 28 taps
j+9    step                          delta = rnd(g, s)
j+10   accumulate                    taps updated
j+11   multiply                      window j+9 uses the new taps
=====  ============================  ==========================================

In DP-BPSK, j+6 also forms the squares s and s' and the cross products of the
detector, j+7 forms l and v, and the error e takes one more stage at j+8. The
gradient, step and accumulation follow at j+9 to j+11, and window j+10 is the
first to use the new taps.

The loop latency, from the window whose output gives the error to the first
window whose output uses the updated taps, is 9 beats in both settings (10 in
DP-BPSK), within the 12-beat limit for CMA and the 24-beat limit for DD-LMS. The phase lookups run beside the butterfly and add nothing
to the loop. The test case ``dd_latency`` measures it from a step. The
residual phase tracker updates ψ with beat j+7 and the lookup of window j+4
adds it with beat j+8, a loop latency of 4 beats.

Dispersion
----------

The dispersion sample of a window is taken whenever the window is selected
(by ``cma_decim`` in either setting) and neither beat j nor beat j+1 is faded
or carries ``slip``, independent of ``cma_en``, ``dd_en`` and ``freeze``. Per row, p = min(rnd(d*d, 8), 65535) from the d of
lane L. For an SP window the sample is p of the X row, for a DP window it is
rnd(p_X + p_Y, 1).

The state S (22 bits unsigned, zero after flush) is updated with beat j+9::

  S = S - rnd(S, 6) + p

and ``dispersion`` = S >> 6 (truncated) from the cycle after that beat.
``dispersion_valid`` is set once 256 samples have entered S since the last
flush. The value approximates ``4096 E[(|y|^2/R2 - 1)^2]``, so 4096 means a mean
squared modulus error of 1.0. A converged DP-QPSK output without noise and ISI
gives a value close to 0.

Stream map
----------

The map works on the raw outputs A and B of windows, with the last three
symbols of the previous window (zero after flush) kept per raw stream::

  extA = { Aprev[5], Aprev[6], Aprev[7], A[0], ..., A[7] }
  extB = { Bprev[5], Bprev[6], Bprev[7], B[0], ..., B[7] }
  X[k] = ext(swap ? B : A)[k + 3 - delay_x]
  Y[k] = ext(swap ? A : B)[k + 3 - delay_y]

The delays of 0 to 3 symbols cover every offset between the rows that 7
taps at T/2 allow. Delaying a raw stream
keeps its symbols contiguous, so a change in delay repeats or drops symbols
once. In SP windows the map is the identity and Y is zero.

A request is the rise of ``fsy_eq_map.valid`` (high in cycle t, low in cycle
t-1, flush cycles included, so valid held across a flush makes no request).
Its fields (swap, delay_x, delay_y) are taken in cycle t and apply from
the fifth beat accepted after cycle t-4: the output beat emitted in the cycle
after that acceptance, and every later one, use the new map. Beats accepted
before a flush are not counted, so after a flush in cycles t-3 to t-1 the map
applies from the fifth beat accepted after the flush. The valid stream reaches
nsy_fsy three cycles after it reaches this unit (one registered hop each in
nsy_eq, nsy_cfe and nsy_cpe), so the switching beat is a fixed number of beats
after the beat nsy_fsy accepted in cycle t-1, whatever the beat rate. A new
request replaces one that has not yet applied. Holding ``valid`` high for
more than one cycle has no further effect. Flush and reset set the identity
map and drop a pending request, and a request that rises in a flush cycle is
ignored.

The exchange mark tells the later units where the streams change places.
``eq_cfe_exchange`` is valid with ``eq_cfe_beat`` and is set on output beat j
when j lies in a DP window, its map has swap set, and the beat before it was
emitted with swap clear, or the other way round. The first beat after a flush
is compared with swap clear. A request that changes only ``delay_x`` or
``delay_y`` sets no mark. nsy_cfe passes the mark on with its beat, and
nsy_cpe uses it to keep its per-stream state with the stream (the nsy_cpe
chapter).

Output beat
-----------

Output beat j carries X[0..7] and Y[0..7] of window j and the sideband of input
beat j with ``fade`` replaced by the fade flag of beat j. ``eq_cfe_valid`` is
asserted in the cycle after beat j+6 is accepted, for every j >= 0, and the
beat stays on ``eq_cfe_beat`` until the next output beat.

Fades, slips and flush
----------------------

The fade flag of beat n is ``side.fade | tag_in_fade(sup_eq_fade, side.tag)``,
evaluated with ``sup_eq_fade`` as it is in the cycle beat n is accepted. A
window touching a faded or slipped beat (j or j+1) gives no CMA update and no
dispersion sample. The taps keep their values and the outputs keep flowing.

While ``flush`` is high no beat is accepted, the sample histories, pipeline
valid bits, pending updates, stream map and map history, window count and
dispersion state return to their reset values and the taps to the start set.
The CSR configuration is not touched.

Tap window
----------

The tap window lets software read the taps while they adapt and replace all of
them at once. It has two banks of 28 accumulators, indexed 7b + i for branch b
(hxx, hxy, hyx, hyy) and tap i:

- The snapshot is copied from the accumulators in every cycle with
  ``csr_eq_tap.snap`` high. It takes the state of that cycle, after the beats
  accepted in earlier cycles, so all 28 entries come from one beat.
  The entry ``index`` of the snapshot, or zero for indices 28 to 31, is
  registered at the end of every cycle, and ``eq_csr_tap.data_re`` and
  ``data_im`` show it in the next cycle, so the read path ends at a register
  of the unit. Adaptation never writes
  the snapshot. It is zero after reset and is not changed by a flush, so
  after a retune it shows the taps from before the flush until the next
  ``snap``.
- The staging buffer is written per rail in every cycle with a ``write`` bit
  set, at ``index`` (28 to 31 are ignored). It is zero after reset and is not
  cleared by a flush. A rail written as -2^23 is stored as -(2^23 - 1), so a
  load keeps every accumulator within its range.

A cycle with ``load`` high makes a load pending, shown on ``load_pending`` from
the next cycle. The load is applied with the first beat accepted in a later
cycle. With that beat all 28 accumulators take the staging entries as they are
in that cycle, the pending flag clears, and updates in flight from windows
computed with the earlier taps are discarded (see `Tap state`_). Further load
cycles while a load is pending have no additional effect.

==========================================  =====================================================
Meeting                                     Outcome
==========================================  =====================================================
load in a flush cycle                       ignored, no load is pending after the flush
load and an update applied with one beat    the load wins, the update and those queued for the
                                            next 8 beats (9 in DP-BPSK) are discarded
load and ``ortho`` or a detector reload     the load wins for both rows
load and the degenerate detector            the load clears the detector states and a
                                            noted reload, and drops the samples of
                                            windows computed with the old taps
load and the DP-BPSK statistic              the load clears Qs and drops the samples
                                            of windows computed with the old taps
load and ``freeze`` with one beat           the load is applied, freeze only discards updates
load pending and ``flush``                  the flush sets the start taps and drops the load,
                                            the staging buffer keeps its content
snapshot and an accepted beat in one cycle  the snapshot takes the taps before that beat
snapshot and ``flush`` in one cycle         the snapshot takes the taps before the flush
write and load apply in one cycle           the load takes the entry before the write
write and read of one index                 independent, the read shows the snapshot
==========================================  =====================================================

Control timing
--------------

=================  ==========================================================
Input              Takes effect
=================  ==========================================================
``csr_eq_mode``    window j, sampled with beat j+1; change only with a flush
``cma_step``       update of window j, sampled with beat j+1
``cma_decim``      selection of window j, sampled with beat j+1
``cma_lane``       lane of window j, sampled with beat j+1
``cma_en``         update of window j, sampled with beat j+1
``dd_step``        update of window j, sampled with beat j+1
``dd_decim``       selection for update of window j, sampled with beat j+1
``dd_en``          update of window j, sampled with beat j+1
``dd_lms``         update of window j, sampled with beat j+1
``freeze``         updates applied with beat n, sampled with beat n
``ortho``          Y row reload with beat n, sampled with beat n
``dd_wait``        update of window j, sampled with beat j+1
``flush``          every cycle, level, one clock after the port
``sup_eq_fade``    fade flag of beat n, sampled with beat n
``fsy_eq_map``     from the fifth beat accepted after cycle t-4 (rise in cycle t)
``llr_eq_snr``     DD step of window j, sampled with beat j+1
``cfe_eq_phase``   pulse k is window k, looked up for window k+15 with beat k+18
``cpe_eq_phase``   pulse k is window k, loaded into ψ for window k+33 with beat k+37
``csr_eq_tap``     snap and write in the cycle, load with the next accepted beat
=================  ==========================================================

Latency
-------

=================================  =========================================
Path                               Latency
=================================  =========================================
input beat j to output beat j      6 beats (emitted after beat j+6 is accepted)
CMA and DD loop                    9 beats, 10 in DP-BPSK
residual phase tracker             4 beats
dispersion sample to status        S updated with beat j+9
``dd_active``, ``dd_step``         with beat j+7
reload with beat n to ``reload``   the next cycle
reload with beat n to the mark     output beat n-1, emitted after beat n+5
=================================  =========================================

Each stage holds one multiply or one multi-operand sum. The complex tap product
uses three multiplies, k1 = sr(cr + ci), k2 = cr(si - sr) and k3 = ci(sr + si),
with the coefficient sums formed once per tap and the sample sums once per
window sample. The multiply stage registers k1, k2 and k3, the first sum stage
adds k1 - k3 (real) and k1 + k2 (imaginary) over taps 0 to 3 and 4 to 6, and
the second sum stage adds the two partial sums of the own and the cross
branch. The result equals the four-multiply form of the Butterfly section
exactly. The variable step shift and the saturating accumulation are separate
stages.

Synthesis with the project flow settings, timed at the slow corner before
placement, gave about 95,000 cells and a worst register-to-register path of
1.35 ns for one symbol slice (``nsy_eq_sym``), and about 160,000 cells and
1.6 ns for the adaptation path (``nsy_eq_taps``) with the four-multiply
gradient, against the 2.22 ns period.
The whole unit has not been synthesized. From these figures it is near
0.95 million cells, dominated by the 8 x 28 tap products and the 28
full-precision tap updates per beat.

The decision-directed error adds per row a phase adder chain, two table
lookups and four 10 x 12 products, and the tap window adds two banks of 28 x
48 flops. The gradient, step and accumulation of the CMA update are shared
with the DD update.

The gradient of each tap also uses three multiplies, k1 = wr(er + ei),
k2 = ei(wi - wr) and k3 = er(wr + wi), with gr = k1 + k2 and gi = k1 - k3.
The error sum is formed once per row and the sample sums once per picked
sample, so a DP update takes 84 products instead of 112. The result equals the
form of `Adaptation settings`_ exactly, and the tap values are the same as
with four multiplies. The pre-adds sit in the gradient stage ahead of the
multiply and lengthen it, and the stage has not been timed in the flow since.

The gradient bank is not shared over beats. DD-LMS must be able to update
from every window (``dd_decim`` = 0), and CMA
acquisition runs at ``cma_decim`` = 0, so a bank shared over two beats would
halve the highest update rate and add a beat to the loop. The gradient and
step registers are written only for windows that give an update. The 26-bit
row sums and the 13-bit coefficient rail sums are exact, and 24-bit
accumulators with 12 guard bits are wider than a step of s >= 4 needs.

Structure
---------

==================  ==========================================================
Module              Contents
==================  ==========================================================
``nsy_eq``          beat acceptance, fade flags, sample history, window
                    controls, adaptation setting, SNR table, DD hold counter
``nsy_eq_sym``      one symbol of both rows: products, sums, rounding
``nsy_eq_err``      lane selection, modulus error d, CMA error e, DD decision
                    and DD error of one row
``nsy_eq_phase``    cfe and cpe pulse histories, phase extrapolation, residual
                    phase tracker, θ and decision points per row
``nsy_eq_win``      snapshot, staging buffer and load request of the tap
                    window
``nsy_eq_taps``     gradient, step, tap accumulators, freeze and ortho reload
``nsy_eq_disp``     dispersion samples and smoothing
``nsy_eq_sep``      DP-BPSK separation term and statistic of one row
``nsy_eq_degen``    cross products, detector states and the Y row reload
``nsy_eq_map``      stream map, request timing and output register
``nsy_eq_pkg``      widths, formats and arithmetic functions
==================  ==========================================================

Verification
------------

The unit testbench in ``dv/eq`` (target ``test-eq``) drives the unit from C++
with fixed seeds and compares every output beat and the status, bit for bit,
with a reference model written from this document. Beats are offered with
random idle cycles, so every case also checks that the results depend on beats
and not on cycles. The bound checker ``nsy_eq_chk`` is active in every case.
The testbench compares ``eq_cfe_reload`` but not ``eq_cfe_exchange``. The exchange mark is exercised
through ``nsy_cpe`` in the top-level DP runs, where the bound checker of
``nsy_cpe`` requires every map boundary of ``nsy_fsy`` to fall on a marked
beat.

=============  =====================================================================
Case           Checks
=============  =====================================================================
start          the start taps filter the input samples in all four modes, checked
               against the filter computed from the input samples directly
fir_sp         SP-QPSK adapting for 2,500 beats, then frozen. While frozen a repeated
               input beat must give identical output beats
fir_dp         the same in DP-QPSK
converge       DP-QPSK through a unitary Jones matrix, RRC pulses and noise, three
               random states and one close to an exchange of X and Y, 5,000 beats
               at s = 6 with the lane rotating. The dispersion must be valid and
               below 100, and each output must correlate with one transmitted
               polarization with magnitude above 0.9 (crossed for the fourth)
fade           fade windows by tag, upstream fade bits and slips during adaptation,
               output fade bits checked against the tags
decim_lane     ``cma_decim``, ``cma_lane``, ``cma_step`` (0 to 31) and ``cma_en``
               changed every 50 beats, then 1,000 beats at s = 0, which is unstable
               and must drive some tap updates into saturation
track          SP-QPSK and DP-QPSK, 1,600 beats of CMA at s = 5, then 3,000 beats in
               the DD setting with a carrier offset and phase walk, carrier phase
               pulses from a testbench model of nsy_cfe and nsy_cpe at their chain
               timing, ``dd_step``, ``dd_decim``, ``cma_lane`` and the SNR changed
               every 50 beats for the first 1,500. DD updates must be applied, and
               then 600 beats with both enables high, where the CMA setting must
               apply
cma_track      SP-QPSK and DP-QPSK, 1,600 beats of CMA at s = 5, then 3,000 beats of
               the CMA tracking setting (``dd_lms`` clear) with ``cma_step`` = 0 and
               ``cma_decim`` = 2, ``dd_step``, ``dd_decim`` and ``cma_lane`` changed
               every 50 beats for the first 1,500. The taps must keep adapting and
               the dispersion must fall
dd_converge    SP-BPSK and DP-QPSK through a unitary Jones matrix, RRC pulses, noise,
               a carrier offset of 1/64 cycle per symbol and a phase walk, CMA for
               2,000 beats and DD for 4,000. Over the last 1,000 beats every
               derotated decision must be right. The mean squared decision error
               must be below that of CMA alone continued on the same input in
               DP-QPSK, and at most 5 % above it in SP-BPSK
dd_latency     DD setting, one update from window 64 (the first selected after the
               settle) on a constant input: the first window whose output changes
               must follow by 9 windows (10 in DP-BPSK), and the case fails above 24
snr_step       ``llr_eq_snr`` stepped across every boundary of the SNR table, with
               ``dd_step`` 0, 7 and 30: the status step must follow the table and
               clamp at 31
dd_hold        markers, slips, faded beats, map changes, requests that repeat the
               map and ``ortho`` runs during DD updates: the held windows, the
               freeze in fades and on slips, and the refresh of ψ and the new settle
               after fades and reloads checked bit for bit
dd_wait        DP-QPSK in the DD setting with ``dd_wait`` raised and lowered every
               300 beats: CMA tracking windows while it is high and a settle after
               every fall, checked bit for bit
dd_linewidth   DP-QPSK at 9.8 dB with the acceptance laser phase walk (2 x 300 kHz
               at 2.5 GBaud), CMA for 2,000 beats, then DD or CMA for 4,000 on the
               same input. Over the last 3,000 beats the DD run must not make more
               decision errors than CMA alone plus three standard deviations of the
               CMA count, scored with a centred testbench VV phase
tap_window     snapshot during adaptation compared with the reference taps of that
               cycle, staging writes of every index and rail, loads during CMA and
               DD updates, together with ``ortho`` and ``freeze``, and a pending
               load dropped by a flush, and a load requested in a flush cycle
ortho          orthogonal reload from an adapted X row, also together with freeze
map            exchange and delays 0 to 3, requests held one to three cycles in
               idle and beat cycles, with beats in every cycle, at 0.6 and at 0.15
               per cycle
flush          flush in mid-stream with a map request pending or held across it, no
               output for the first six beats after it
loop_latency   a single CMA update from window 0 on a constant input must first
               change window 9 in SP-QPSK and window 10 in DP-BPSK
sp_gating      SP-BPSK and SP-QPSK with a live Y input, Y output zero
bpsk_mixed     DP-BPSK through the mixed state X = (x + jy)/sqrt(2),
               Y = (x - jy)/sqrt(2) at carrier offsets of Rs/8, Rs/32 and Rs/16 and
               through random states at Rs/32 and Rs/16, RRC pulses and noise, 6,000
               beats of CMA at s = 5. Over the last 1,000 beats each output, with
               the channel carrier removed, must correlate with one transmitted
               polarization with magnitude above 0.9, the two with different ones.
               A turning common phase of the rows lowers that magnitude
sep_saturate   DP-BPSK with taps of gain 3 and inputs at -512, so outputs and the
               separation term saturate, CMA at s = 4, checked bit for bit
degenerate     DP-QPSK adapted, then a load that copies the X row into the Y row
               under CMA: the detector must reload the Y row, and the outputs must
               end on different polarizations. The ``reload`` pulse and
               ``eq_cfe_reload`` are compared with the model on every beat and must
               each be seen. Then the copy again until the
               detector is within 10 % of its threshold, and a load of separated
               taps, which no reload may overwrite over the next 1,500 beats
=============  =====================================================================

In SP-BPSK the DD error also carries the noise across the real axis, which
the CMA error of a BPSK symbol does not, so at one step the DD setting is
not better than the CMA tracking setting once the taps lie near the
matched filter. A copy of the testbench ran the case with its seeds raised
by 0 to 230 in steps of 10 (24 channels). DD was below CMA alone in SP-BPSK on 15 of
them with the unity start and on 5 with the start set S, and in DP-QPSK on
all 24 with either. With S the SP-BPSK ratio of the two was 1.02 in the
median and 1.008 on the seed of the case, and 18 of the 23 channels without
a wrong decision lay within 5 % (19 with the unity start). The DD error
itself fell by 9 % in SP-BPSK and by 20 % in DP-QPSK against the unity start
(medians).

The chain test ``test-top-chain`` (SP-BPSK, 2.5 GBaud, Es/N0 12 dB, 2 x 300
kHz) runs the reset DD setting, and ``test-top-chain-cma`` runs the same chain
with ``dd_lms`` clear, the one top-level test of the CMA tracking setting.

Before ``dd_wait`` the DD setting was held back by keeping ``cma_en`` high
after carrier lock, so the taps adapted at ``cma_step`` and ``cma_decim``
until the DD start. A run of ``test-top-chain`` by hand with EQ written as
0x10070005 at that revision lost lock in its first acquisition and made
26,351 errors in 54,916 decisions in the second. The same run with
``dd_lms`` clear and ``dd_step`` 5 (EQ 0x00050005), whose CMA tracking
setting is exactly the CMA setting of that interval, repeated both faults
decision for decision, so they came from the CMA acquisition step after
carrier lock and not from the DD update, which started later. The front
frequency of 337.5 MHz in the first acquisition (225 MHz with the reset EQ)
came from the write of EQ itself, which starts the acquisition four cycles
later. A write of EQ that changes no field (0x000700E5) took the same sweep
path with CMA tracking. 337.5 MHz with a residual near -25 MHz and 225 MHz
with one near +88 MHz are the same carrier. The CMA tracking setting from
carrier lock on (``dd_wait``) removes that interval, and the present results
of both chain tests are in the verification chapter.

Every case also checks the cfe and cpe pulse histories: pulses are sent at
random points inside the window that the chain allows, so an off-by-one in the
lookup changes the decisions.

The checker asserts that:

- ``eq_cfe_valid`` follows an accepted beat and is low after a flush cycle,
- output symbols lie within +-511 and Y is zero for SP windows,
- tap accumulators lie within +-(2^23-1),
- the taps do not change in a cycle without an accepted beat, or with
  ``freeze`` high and neither ``ortho`` nor a detector reload, unless
  ``flush`` is high or a load is applied,
- the snapshot changes only in a cycle with ``snap`` high, and a load is
  applied only with an accepted beat while ``load_pending`` is set,
- a flush leaves the start taps,
- SP beats leave the Y sample history and the hyy products unchanged, and the
  hxy, hyx and hyy taps change only with a DP update, ``ortho``, a detector
  reload or ``flush``,
- the map register changes only on a request or a flush, and a flush leaves
  the identity map.
