nsy_cfe
=======

nsy_cfe removes the carrier frequency offset left after the front NCO. A 32-bit
derotator NCO rotates the 8 symbols of each stream on every beat. An M-th power
differential estimator (M = 2 for BPSK, M = 4 for QPSK) measures the residual
frequency of the derotated symbols over a window of beats, with its range from
a lag of one symbol and its value from a lag of one beat, a first-order
smoother filters the measurement, and a second-order loop (frequency and
Doppler rate) closes on the NCO. The unambiguous range is ±Rs/4 for BPSK and
±Rs/8 for QPSK. The NCO phase of every output beat is passed to nsy_eq, and
the NCO frequency is reported to nsy_sup.

In DP modes one NCO serves both streams and the estimator sums over both. In SP
modes stream Y is derotated like stream X, but only stream X feeds the
estimator.

Ports
-----

====================  =========  ===================  ==============================================
Port                  Direction  Type                 Meaning
====================  =========  ===================  ==============================================
``clk``               in         logic                450 MHz clock
``rst_n``             in         logic                asynchronous reset, active low
``csr_cfe_mode``      in         ``mode_e``           SP/DP BPSK/QPSK mode
``csr_cfe_cfg``       in         ``cfe_cfg_t``        window, smoother, loop gains, front-step scale
``sup_cfe_ctl``       in         ``cfe_ctl_t``        flush, loop enable, gear, holdover, front-NCO step
``sup_cfe_fade``      in         ``fade_t``           fade window as converter-beat tags
``eq_cfe_valid``      in         logic                input beat valid
``eq_cfe_beat``       in         ``sym_beat_t``       8 symbols per stream
``eq_cfe_exchange``   in         logic                stream exchange mark of the input beat
``eq_cfe_reload``     in         logic                Y row reload mark of the input beat
``cfe_cpe_valid``     out        logic                output beat valid
``cfe_cpe_beat``      out        ``sym_beat_t``       8 derotated symbols per stream
``cfe_cpe_exchange``  out        logic                stream exchange mark of the output beat
``cfe_cpe_reload``    out        logic                Y row reload mark of the output beat
``cfe_eq_phase``      out        ``cfe_eq_phase_t``   NCO phase of symbol 0 of the output beat
``cfe_sup_sts``       out        ``cfe_sts_t``        NCO frequency and estimator spread
====================  =========  ===================  ==============================================

Fields
------

===============================  =====  ==============================================================
Field                            Width  Meaning
===============================  =====  ==============================================================
``cfe_cfg_t.win_log2``           4      estimator window W = 2^min(max(win_log2, 2), 10) beats,
                                        2 to 5 for acquisition with the reset gains (Gears)
``cfe_cfg_t.lpf_shift``          4      smoother shift l, 0 to 15 (0 passes the measurement)
``cfe_cfg_t.kf_acq``             5      frequency gain shift at W = 32 while ``track`` is low, 0 to 31
``cfe_cfg_t.kr_acq``             5      rate gain shift at W = 32 while ``track`` is low, 0 to 30, and 31
                                        turns the rate term off
``cfe_cfg_t.kf_trk``             5      frequency gain shift at W = 32 while ``track`` is high
``cfe_cfg_t.kr_trk``             5      rate gain shift at W = 32 while ``track`` is high
``cfe_cfg_t.front_scale``        20     converter samples per symbol, unsigned, 11 fraction bits
``cfe_ctl_t.flush``              1      clear datapath and loop state while asserted
``cfe_ctl_t.loop_en``            1      loop updates frequency and rate
``cfe_ctl_t.track``              1      selects the tracking gains
``cfe_ctl_t.holdover``           1      estimator stopped, frequency follows the rate term
``cfe_ctl_t.front_step``         32     signed change of the front NCO step on a marked beat,
                                        cycles per converter sample times 2^32
``cfe_sts_t.freq_valid``         1      at least one loop update has been applied since the flush
``cfe_sts_t.freq``               32     NCO frequency f, signed, cycles per symbol times 2^32
``cfe_sts_t.variance``           16     smoothed deviation of the raw estimate from the smoothed one
``cfe_eq_phase_t.valid``         1      equal to ``cfe_cpe_valid``
``cfe_eq_phase_t.phase``         16     NCO phase of symbol 0 of the output beat, 2^16 = 2π
``cfe_eq_phase_t.step``          16     NCO phase step per symbol of the output beat, 2^16 = 2π
===============================  =====  ==============================================================

``freq`` is in cycles per symbol. nsy_sup converts it to the top-level
``freq_report`` (cycles per converter sample) with the timing step of nsy_tr
and the decimation. ``front_scale`` goes the other way and is programmed by
software, which knows the decimation D and the samples per symbol at the
nsy_tr input. It is their product, the number of converter samples per symbol,
with 11 fraction bits (4,096 at 2 converter samples per symbol).

``sup_cfe_ctl.flush`` is registered at the unit input. A flush therefore acts
from the clock after it reaches the port and ends one clock after it falls
there, and in this chapter the flush of a clock is the registered value. The
other fields of ``sup_cfe_ctl`` act in the clock in which they reach the port.

Number formats
--------------

All values are two's complement unless marked unsigned. Shifts written ``>>``
are arithmetic (floor) shifts. ``rnd(v, k)`` is ``(v + 2^(k-1)) >> k`` for
k >= 1 and ``v`` for k = 0. ``sat(v, W)`` clamps v to [-(2^(W-1)-1),
2^(W-1)-1]. ``mod`` returns a value in [0, m). ``wrapB(v)`` reduces v modulo
2^B into [-2^(B-1), 2^(B-1)).

=======================  ===================  =================================================
Quantity                 Format               Notes
=======================  ===================  =================================================
input symbol             10 bits per rail     -512 is accepted
output symbol            10 bits per rail     saturated to ±511
frequency register F     40 bits              F / 2^40 cycles per symbol, kept in range
NCO frequency f          32 bits              F >> 8 taken modulo 2^32
NCO phase Θ              32 bits unsigned     wraps, Θ / 2^32 cycles
derotator phase          10 bits unsigned     2^10 = 2π
sine table               12 bits              amplitude 2047
estimator power w        16 bits per rail     nominal modulus 4,096 for input modulus 256
differentials d, g       24 bits per rail     exact after their rounding, cannot overflow
beat sums B, G           28 bits per rail     exact
window sums A, A'        40 bits per rail     exact, below 2^38 at W = 1,024
angles a_c, a_f, k       18 bits              2^18 = 2π
combined estimate X      21 bits              fine angle units, wraps
smoother s, rate r       40 bits              2^-40 cycles per symbol, r wraps
held rate h              40 bits              2^-40 cycles per symbol, wraps
counts n, q              12 bits unsigned     up to N = 2,048 at W = 4, shift b up to 11
variance V               16 bits unsigned
=======================  ===================  =================================================

Beats
-----

A beat is accepted in a clock cycle in which ``eq_cfe_valid`` is asserted and
``sup_cfe_ctl.flush`` is low. Accepted beats are numbered n = 0, 1, 2, ... from
the first accepted beat after the last flush or reset. Every register of the
unit advances only in cycles in which a beat is accepted, so all timing in this
document is counted in accepted beats. Beat n carries x_n[0..7] and
y_n[0..7].

The fade flag of beat n is ``side.fade | tag_in_fade(sup_cfe_fade, side.tag)``,
evaluated with ``sup_cfe_fade`` as it is in the cycle beat n is accepted. Beat n
is excluded from estimation when its fade flag is set or
``sup_cfe_ctl.holdover`` is high in the cycle it is accepted.

Derotator
---------

The frequency register F (40 bits) and the phase register Θ (32 bits) are zero
after reset and flush. For each accepted beat n, in order:

1. If beat n carries ``side.marker``, the front-NCO step is converted to the
   symbol rate and removed from F on this same beat::

     g_n = rnd(front_step * front_scale, 11) mod 2^32
     F = (F - g_n * 2^8) mod 2^40

   ``front_step`` is signed and ``front_scale`` unsigned, both taken in the
   cycle beat n is accepted. The product is exact (52 bits) before rounding.
   This applies also while the loop is off, so the steps of a sweep and the
   initial load of the front NCO are undone in F before the loop starts, and
   the loop then pulls in the whole carrier offset (a known issue).

2. If a loop update U is scheduled for beat n (see `Loop`_), F = (F + U) mod
   2^40. While ``track`` is low in the cycle beat n is accepted, F is then
   reduced to the unambiguous range of the estimator, F = wrap39(F) for BPSK
   and F = wrap38(F) for QPSK, sign-extended to 40 bits. The reduction
   applies on every such beat, with or without a marker or an update. While
   ``track`` is high, F is not reduced.

3. The beat frequency is f_n = floor(F / 2^8) mod 2^32. The phase of symbol k
   (k = 0 to 7) is φ_n[k] = (Θ_n + (j + k) * f_n) mod 2^32, where Θ_n is the
   value of Θ before this beat, j = 8 if beat n carries ``side.slip`` and j = 0
   otherwise. Then Θ = (Θ + (j + 8) * f_n) mod 2^32. A slip stands for the 8
   symbols that nsy_tr dropped ahead of the flagged beat, so the NCO advances
   over them.

4. Each symbol of both streams is rotated by -φ_n[k]. The derotator phase is
   p = ((φ + 2^21) mod 2^32) >> 22, a 10-bit index, split into quadrant
   h = p >> 8 and offset i = p mod 256. With the sine table S,

   =====  ==============  ==============
   h      c               s
   =====  ==============  ==============
   0      S[256 - i]      S[i]
   1      -S[i]           S[256 - i]
   2      -S[256 - i]     -S[i]
   3      S[i]            -S[256 - i]
   =====  ==============  ==============

   and for an input symbol (a, b) the output symbol is::

     a' = sat(rnd(a*c + b*s, 11), 10)
     b' = sat(rnd(b*c - a*s, 11), 10)

The sine table has 257 entries S[i] = floor(2047 * sin(π i / 512) + 0.5) for
i = 0 to 256.

The reduction in step 2 keeps f within ±Rs/4 (BPSK) or ±Rs/8 (QPSK) during
pull-in. The estimator sees the frequency only modulo Rs/2 or Rs/4, so
without it the loop can also settle a whole period away, for example after a
pull-in overshoot. Such a lock derotates every symbol by an extra π (BPSK) or
π/2 (QPSK) per symbol, passes the VV lock, and its symbols cannot be
resolved. In ``test-top-dp-qpsk`` the loop settled Rs/4 away in this way,
after sweep steps had been removed from F while the loop was off (step 1).
In tracking the residual can move past the range edge with a Doppler ramp,
and a reduction there would itself move the lock by a whole period, so F
follows it unreduced. nsy_sup moves the front NCO by marked steps while F
is beyond its handover threshold (nsy_sup chapter), so F stays well inside
the range under a Doppler ramp.

Output beat n carries the derotated symbols of beat n and the sideband of beat
n with ``fade`` replaced by the fade flag of beat n. ``cfe_cpe_exchange``
carries the ``eq_cfe_exchange`` bit and ``cfe_cpe_reload`` the
``eq_cfe_reload`` bit sampled with beat n. The reload mark is passed on
only, and the estimator pairs the symbols across a marked beat as usual,
which disturbs one beat of its window. ``cfe_cpe_valid`` is
asserted in the cycle after beat n+9 is accepted, for every n >= 0, and the
beat stays on ``cfe_cpe_beat`` until the next output beat. In the same cycle
``cfe_eq_phase`` carries ``phase = floor((φ_n[0] + 2^15) / 2^16) mod 2^16`` and
``step = floor((f_n + 2^15) / 2^16) mod 2^16`` of that output beat.

The estimator takes the derotated symbols 5 beats after the input beat. The
output beat is held 4 beats longer, so that the unit latency stays at the 9
beats that nsy_eq (phase pulse lookup) and nsy_fsy (``map_lead``) count on.

Estimator
---------

The estimator works on the derotated symbols z = (a, b) of output beat n.

M-th power, for each symbol, with q the exact square::

  qr = a*a - b*b
  qi = 2*a*b
  BPSK:  w = (rnd(qr, 4), rnd(qi, 4))
  QPSK:  u = (rnd(qr, 7), rnd(qi, 7))
         w = (sat(rnd(ur*ur - ui*ui, 6), 16), sat(rnd(2*ur*ui, 6), 16))

Two differentials are formed from w, at lags of one symbol and of one beat
(8 symbols), for symbol k of stream X and, in DP modes, of stream Y.

Symbol differential, with w_prev the w of the previous symbol of the same
stream (symbol k-1, or symbol 7 of beat n-1 for k = 0, and zero for k = 0 of
beat 0 and of a beat that carries ``side.slip`` or the exchange mark)::

  dr = rnd(wr*wr_prev + wi*wi_prev, 8)
  di = rnd(wi*wr_prev - wr*wi_prev, 8)

Beat differential, with v the w of symbol k of beat n-1 of the same stream
(zero for every symbol of beat 0 and of a beat that carries ``side.slip``)::

  gr = rnd(wr*vr + wi*vi, 8)
  gi = rnd(wi*vr - wr*vi, 8)

A beat that carries the stream exchange mark of nsy_eq (input
``eq_cfe_exchange``) takes v = 0 for every symbol, as for ``side.slip``,
because beat n-1 of the same stream is then the other polarization.

The beat sums B_n and G_n are the exact sums of (dr, di) and of (gr, gi) over
the 8 symbols of stream X in SP modes, and over the 16 symbols of both streams
in DP modes. When beat n-1 was excluded, w_prev of symbol 0 and every v of
beat n are zero, so the first window after a fade pairs no symbol with a faded
one.

Windows are consecutive runs of accepted beats, the first starting with
beat 0. A window that starts with beat s holds W = 2^w beats, where
w = min(max(``win_log2``, 2), 10) is taken in the cycle in which beat s + 12 is
accepted, and it closes with its last beat c = s + W - 1. A change of
``win_log2`` therefore applies to the first window whose beat s + 12 is
accepted in or after the cycle of the change, which can be a window whose
first 12 beats have already been accepted. Its coarse sum A is
the exact sum of B_n and its fine sum A' the exact sum of G_n over the beats of
the window. A window is clean when none of its beats is excluded.

Angles of a closed window. Each sum is normalized alike. For A, let L be the
bit length of ``max(ca, ci)``, where ca = Ar if Ar >= 0 and -Ar - 1 otherwise,
and likewise ci from Ai (L = 0 when both are zero). With sh = max(0, L - 15),
the CORDIC input is x0 = Ar >> sh, y0 = Ai >> sh, both in [-2^15, 2^15 - 1].

The CORDIC runs in vectoring mode with 18-bit angles and I iterations:

1. If x0 < 0 then x = -x0, y = -y0, z = 2^17, else x = x0, y = y0, z = 0.
2. For i = 0 to I - 1, from the values of the previous step: if y >= 0 then
   x += y >> i, y -= x >> i, z += T_i, else x -= y >> i, y += x >> i,
   z -= T_i.
3. The angle is wrap18(z). It is 0 when x0 = y0 = 0.

T_i = floor(2^18 * atan(2^-i) / (2π) + 0.5), which gives T_0 to T_13 =
32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5.
No intermediate value overflows 19 bits. The coarse angle a_c is taken from A
and the fine angle a_f from A', both with I = 14.

The fine angle measures the phase advance of the M-th power over 8 symbols,
so it gives the frequency only modulo 1/(8M) cycles per symbol. The coarse
angle selects the period. Under fast phase noise the one-beat products lose
coherence, and the fine angle is then used only while its sum keeps half the
magnitude of the coarse one. With m(A) = ca | ci, the bitwise OR of the two
40-bit magnitudes defined above, and m(A') likewise::

  k = wrap18(a_f - 8 * a_c)
  X = wrap21(8 * a_c + k)      when m(A') >= m(A) >> 1
  X = wrap21(8 * a_c)          otherwise

The raw estimate is e = X * 2^18 for BPSK and X * 2^17 for QPSK, the residual
frequency in units of 2^-40 cycles per symbol. Its range is that of the coarse
angle, ±Rs/4 for BPSK and ±Rs/8 for QPSK. The period is chosen wrongly when
the coarse error less the fine error exceeds 1/(16M) cycles per symbol, which
is 1/64 for QPSK, and such a window moves the estimate by a whole period.

The symbol differential weights every phase step by the magnitudes of two
M-th powers, so the noise of consecutive steps does not cancel in the sum,
and the fourth power leaves little signal at moderate SNR. The table gives
the standard deviation of the three estimates from a floating-point model of
SP-QPSK windows (``dv/cfe/loop_gains.py --estimators``, two lasers of
300 kHz, offsets in cycles per symbol). Errors are taken against the mean
frequency of the window with the laser walk included.

=======  ==  ===========  ======  ==========  ==========  ==========
Es/N0    W   Rs           offset  coarse      combined    as used
=======  ==  ===========  ======  ==========  ==========  ==========
12 dB    32  2.5 GBaud    0       2.4·10^-3   3.6·10^-4   3.6·10^-4
12 dB    32  2.5 GBaud    0.1     2.35·10^-3  3.7·10^-4   3.7·10^-4
12 dB    32  450 MBaud    0.01    2.7·10^-3   8.4·10^-4   1.6·10^-3
12 dB    32  112.5 MBaud  0.01    3.7·10^-3   6.7·10^-3   3.8·10^-3
12 dB    32  28.1 MBaud   0.01    1.2·10^-2   1.5·10^-2   1.3·10^-2
9.8 dB   32  2.5 GBaud    0.01    4.6·10^-3   1.7·10^-3   1.8·10^-3
9.8 dB   32  112.5 MBaud  0.01    6.7·10^-3   9.2·10^-3   7.0·10^-3
9.8 dB   16  2.5 GBaud    0.01    6.7·10^-3   4.7·10^-3   5.0·10^-3
9.8 dB   8   2.5 GBaud    0.01    1.0·10^-2   1.0·10^-2   1.0·10^-2
9.8 dB   4   2.5 GBaud    0.01    1.7·10^-2   1.8·10^-2   1.8·10^-2
=======  ==  ===========  ======  ==========  ==========  ==========

The gain is large at high symbol rates with W = 32 and shrinks as the laser
walk per symbol grows. At 112.5 MBaud and below the error as used stays within
10 % of the coarse one, although at 28.125 MBaud the coarse estimate itself is
near the end of its use and the windows that pass the test often carry a wrong
period. Between about 150 and 900 MBaud the test gives up part of the gain
(at 450 MBaud 1.6·10^-3 as used against 8.4·10^-4 combined). The OR magnitude
lies between max(ca, ci) and ca + ci, so the effective threshold on the
ratio of the two magnitudes moves between 0.25 and 1.0 with the angles of the
two sums. A
comparison of true magnitudes against a programmable threshold would recover
that gain and is not built.
For QPSK at the BER 10^-3 point (9.8 dB) windows of 4 and 8 beats gain nothing,
because wrong periods there are frequent, and the fine estimate helps from
W = 16 on.

In DP modes the beat that carries the exchange mark pairs no symbol with the
previous beat, so an exchange of the streams by nsy_eq inside a window costs
that window one beat of products and adds no term at an arbitrary phase.

The loop model of the Loop section treats e as the mean residual of the
window. During pull-in each window holds the previous update, and the
one-beat products that straddle it weight the residual before the step more
than a mean would. Depending on the size of the update, the sum A' then
shrinks and the window falls back to the coarse angle, or it keeps its
magnitude and reports the residual before the update. The effect of this on
the overshoot has not been modeled at symbol level. The offset cases of the
unit testbench pull in within their tolerances.

Loop
----

The smoother s, rate r, held rate h, window count n, quiet count q,
variance V and the freq_valid flag are zero after reset and flush. When
window m closes with beat c, the following runs once, in window order, with
``loop_en`` taken in the cycle beat c is accepted:

============================  =================================================
Case                          Update
============================  =================================================
clean, ``loop_en`` high       V, s, r as below, U = rnd(s, kf) + r
clean, ``loop_en`` low        V and s as below, r unchanged, U = 0
not clean, ``loop_en`` high   U = h if n >= N, else U = 0 (the frequency
                              follows the held rate once it is complete)
not clean, ``loop_en`` low    U = 0
============================  =================================================

with, in this order::

  dev = min(floor(|e - s| / 2^14), 65535)
  V   = V + rnd(dev - V, 4)
  s   = s + rnd(e - s, l)
  r   = wrap40(r + rnd(s, kr))          (r unchanged when kr = 31)

Every window close first rescales the terms that count per window to its
own window length, so that F keeps its rate per symbol and the baseline its
length in symbols. With w the length exponent (W = 2^w) that the window was
summed over, taken with its beat s + 12 (Estimator section) and carried with
the window, and w' that of the window close before it since the flush (none
for the first), d = w - w':

- d > 0: r = wrap40(r * 2^d), h = wrap40(h * 2^d), n = n >> d, q = q >> d.
- d < 0: r = wrap40(rnd(r, -d)), h = wrap40(rnd(h, -d)), n = n * 2^-d,
  q = q * 2^-d.

The case of the table then runs with the rescaled values.

The held rate h is a mean of r over a baseline of N = 2^(13 - w) windows,
which is 65,536 symbols per stream at every window length (N = 256 at W = 32).
Here w is the length exponent the window was summed over, so after a change
of window length N follows from the first window summed at the new length. A window that is not clean with ``loop_en`` high sets
q = N. A clean window with ``loop_en`` high then runs, with ``track`` as
sampled with its gains:

- ``track`` low: n = 0.
- ``track`` high and q > 0: q = q - 1.
- ``track`` high and q = 0::

    n   = min(n + 1, N)
    h   = wrap40(h + rnd(wrap40(r - h), b))     with b = floor(log2(n))

The first update loads h with r (b = 0). The shift grows by one each time n
doubles, so h starts as a short mean and becomes an exponential mean over N
windows once n >= N, when h is complete. Only windows in the tracking gear
enter h. nsy_sup raises ``track`` after the loop has settled, so the r of a
pull-in, which can be many times any Doppler rate, never enters the mean.
After a window that is not clean, h and n wait for N clean windows, because
the loop pulls in the error left by the holdover and that swing of r would
otherwise enter h and be added again in the next fade. Until h is complete a
window that is not clean adds nothing, and F is held.

The update U is scheduled for beat c + 23, so the first beat derotated with the
new frequency is beat c + 23. The loop latency is 23 beats from the last beat
of a window to the first beat that carries its correction, within the limit of
24 cycles for every feedback loop. The rate term has the same latency, because
r and U are formed in the same step and U carries the new r. In holdover h
is added with the same latency. h is updated two beats after r and is used
only by a later window, which closes at least 4 beats later. Note that e is
measured on beats derotated with frequencies up to 23 beats old, so the loop
sees a delay of one window plus 23 beats. ``freq_valid`` becomes 1 with the
first update from a clean window with ``loop_en`` high.

Loop schedule, in beats after beat c is accepted (stage k holds beat c in the
cycle after beat c + k is accepted):

=====  ============================================================
Stage  Step
=====  ============================================================
0      beat c registered with its flags
2      beat frequency f_c, which carries an update scheduled for c
3      symbol phases, top 10 bits
4      sine and cosine
5      derotated symbols, taken by the estimator
9      M-th powers w, and output beat c
10     differentials d and g
11     beat sums B_c and G_c
12     window sums A and A', window closed
13     CORDIC normalization of both sums, magnitude test
14     half plane and iterations 0 and 1 of both CORDICs
20     angles a_c and a_f, after two iterations per stage from stage 15
21     combined estimate X
22     e - s, with ``lpf_shift``, gains and ``track`` sampled (``track`` also
       for h)
23     s, deviation from e - s, window offset added to kf and kr
24     U, r and V, applied to the beat that reaches stage 1, beat c + 23
25     n, q, wrap40(r - h) and the shift b
26     h
=====  ============================================================

Gears
-----

Two gear settings are used, both with W = 32 beats (``win_log2`` = 5, 256
symbols per stream) and l = 1. ``sup_cfe_ctl.track`` selects them. nsy_sup
raises it after carrier lock, once the loop has run at the acquisition gains
for a settle time, and lowers it with a flush (nsy_sup chapter). While it is
low, kf = ``kf_acq`` and kr = ``kr_acq``; while it is high, kf = ``kf_trk`` and
kr = ``kr_trk``. The pair in use for the window closing with beat c is the one
selected in the cycle in which beat c + 22 is accepted, so a change of
``track`` takes effect from the first window whose last beat is accepted at
least 22 beats later. The gains may be changed while the loop runs.

=============  ==  ==  =================================================
Gear           kf  kr  Loop model at latency 23, W = 32, l = 1
=============  ==  ==  =================================================
acquisition    2   6   settles from Rs/16 to within 10^-4 cycles per
                       symbol in 2,230 beats, overshoot 30 %
tracking       4   9   frequency noise 0.49 times that of acquisition
=============  ==  ==  =================================================

The loop model (``dv/cfe/loop_gains.py``) is the linear window-rate model of
this section with the 23-beat delay. The delay is short against the window
and the smoother, so these gains behave as they did at longer delays. The
faster pair kf = 2, kr = 5 settles in 1,370 beats but overshoots by 49 % and is
not used. Shifts kf below 1 and kr below 4 are not recommended at W = 32.

The shifts act once per window, so they must grow for shorter windows. With
unchanged shifts the loop model overshoots by 91 % at W = 8 and diverges at
W = 4. The shifts of the ``CFE`` register are therefore those of W = 32, and
the loop adds the window's own offset to them. For a window summed over
W = 2^w beats, with w taken with its beat s + 12 and carried with the window
(Loop section), the shifts used are

.. code-block:: none

   a  = max(5 - w, 0)
   kf = min(kf_reg + a, 31)
   kr = kr_reg = 31 ? 31 : min(kr_reg + 2a, 30)

where ``kf_reg`` and ``kr_reg`` are the register shifts of the gear in use.
Windows of 32 beats and more take the register shifts as they are. The offset
follows the length of the window itself, so a change of ``win_log2`` never
runs a window with the offset of another length, while the register shifts
are still taken with beat c + 22. With the reset shifts the loop model gives
(``dv/cfe/loop_gains.py --windows``, acquisition from Rs/16 to within 10^-4
cycles per symbol, l = 1):

=====  ==============  ==============  ===========================  =============================
W      acquisition     tracking        acquisition, loop model      tracking, loop model
=====  ==============  ==============  ===========================  =============================
4      kf 5, kr 12     kf 7, kr 15     2,170 beats, overshoot 16 %  6,354 beats, overshoot 22 %
8      kf 4, kr 10     kf 6, kr 13     2,182 beats, overshoot 17 %  6,318 beats, overshoot 22 %
16     kf 3, kr 8      kf 5, kr 11     2,198 beats, overshoot 20 %  6,246 beats, overshoot 23 %
32     kf 2, kr 6      kf 4, kr 9      2,230 beats, overshoot 30 %  6,102 beats, overshoot 24 %
64     kf 2, kr 6      kf 4, kr 9      4,502 beats, overshoot 25 %  12,310 beats, overshoot 23 %
128    kf 2, kr 6      kf 4, kr 9      8,982 beats, overshoot 23 %  converges, not settled in
                                                                    20,000 beats
=====  ==============  ==============  ===========================  =============================

Every window length of the table converges with the reset shifts. Windows of
64 and 128 beats settle at the same rate in windows and therefore take two
and four times as many beats as W = 32, for which the carrier step timeout of
the ``nsy_sup`` chapter is set. No acquisition through ``nsy_sup`` has been
run at those lengths, and with the reset shifts the range of ``win_log2`` for
acquisition is 2 to 5. Acquisition at W = 64 needs kf 1, kr 4 and l = 0, which
settles in 2,330 beats (overshoot 23 %), and at W = 128 kf 1, kr 3 and l = 0
(2,450 beats, overshoot 30 %). No shifts with l of 0 to 2 keep the
acquisition of windows of 256 beats and more near these figures (W = 256
takes 4,890 beats at kf 0, kr 2, l = 0), so those windows are for tracking
only.

A change of ``win_log2`` under the loop rescales r, h, n and q at the close
of the first window summed at the new length (Loop section), so r and h
always match the length of the window that adds them and F keeps its rate
per symbol.

In ``test-cfe`` at Es/N0 13 dB the frequency error from beat 6,000 on is
3.4·10^-5 cycles per symbol rms for SP-QPSK at Rs/16 and 1.4·10^-5 for SP-BPSK
at -Rs/8. Windows shorter than 4 beats are not supported because the smoother
and variance registers take two beats to update.

Doppler rate
------------

The largest Doppler rate of a moving link is 200 MHz/s in every band. That
is a line-of-sight acceleration of 310 m/s² at 1,550 nm, which covers a low
orbit passing over a ground terminal (about 115 m/s² at 500 km) and two low
orbits crossing at 1,000 km closest range (about 225 m/s²). In cycles per
symbol squared the rate is 200 MHz/s over the square of the symbol rate, so
each band reaches its largest value at its lowest symbol rate:

=====  =====================  =========================================
D      symbol rates           largest rate, cycles per symbol squared
=====  =====================  =========================================
1      1.8 to 3.6 GBaud       6.2·10^-11 (3.2·10^-11 at 2.5 GBaud)
2      0.9 to 1.8 GBaud       2.5·10^-10
4      450 to 900 MBaud       9.9·10^-10
8      225 to 450 MBaud       4.0·10^-9
16     112.5 to 225 MBaud     1.6·10^-8
32     56.25 to 112.5 MBaud   6.3·10^-8
64     28.125 to 56.25 MBaud  2.5·10^-7
=====  =====================  =========================================

The loop is specified for Doppler rates up to 2.5·10^-7 cycles per symbol per
symbol at every symbol rate, the largest value of the table. The loop
is of type 2, so a steady ramp leaves no mean error. The frequency advances
once per window, which leaves a staircase error of about 124 times the rate
per symbol, 3·10^-5 cycles per symbol at the largest rate. A rate that starts
abruptly at the largest rate gives a peak error of 7.4·10^-4 cycles per symbol
with tracking gains in the loop model. A ramp through zero is not a special
case for the loop, and ``freq`` changes sign at the crossing because it is
the signed NCO frequency.

Holdover
--------

In holdover (``holdover`` high, or faded beats) the estimator windows are not
clean, so s, r, h, n and V stay as they were. Each window close adds h to F
once h is complete, and nothing before that, so F is then held. The
frequency keeps the Doppler rate measured over the long baseline, and after
the holdover the loop resumes from its own r, which was not changed. Marked
beats still remove the front-NCO step.

In the tracking gear the held rate is not r itself, because r carries the
estimator noise integrated by the loop. Held for a whole fade, that noise is
added once per window, and the frequency walks in proportion to the fade
length. In the loop model with a noise of 1.2·10^-3 cycles per symbol per
window (the symbol differential alone, SP-BPSK near Es/N0 11 dB), the
standard deviation of r is
2.8·10^-5 cycles per symbol with the acquisition gains and 6.5·10^-6 with
the tracking gains, and that of h is 8.0·10^-7 and 5.2·10^-7
(``dv/cfe/loop_gains.py --holdover``). Over a fade of 20 µs at 2.5 GBaud
(195 windows) that is a walk of 1.6·10^-4 cycles per symbol with h against
5.4·10^-3 with r at the acquisition gains. The deviations scale with the
estimator noise, which the combined estimate lowers several times at high
symbol rates (Estimator section). The cost is a lag
of h behind a changing rate of about N windows (65,536 symbols).

Holding F instead of adding h is better where the real Doppler rate is
small against the walk of h. The two are equal at a rate of about
σ_h / (8W), about 2·10^-9 cycles per symbol squared with the tracking gains
(12.5 GHz/s at 2.5 GBaud, 1.6 MHz/s at 28.125 MBaud). At high symbol rates
and physical Doppler rates holding F is therefore the better choice, and at
D = 32 and 64 adding h is. The unit always adds h once it is complete. A
register that selects between the two is not built.

From D = 16 up nsy_sup keeps ``loop_en`` high through fades, so the faded
windows take the third row of the loop table, and below D = 16 it lowers
``loop_en`` in fades, so F is held (nsy_sup chapter, Controls per state).
The run below had ``loop_en`` high in fades at D = 1. In a run of ``test-top-fade-pilot`` on a
development revision, with both fades moved 90 µs into tracking (the make
target places them 4 µs in), h was complete before the first fade at
-7.0·10^-7 cycles per symbol per window with no ramp, and adding it walked F
by about 1.4·10^-4 cycles per symbol (340 kHz) over each 20 µs fade, in line
with the loop model, and every check of the test passed. A walk of about
100 MHz per 4.4 µs, seen when h was first selected on an earlier revision of
the held rate, was not reproduced. In the fade tests as built, h is not
complete at the first fade, so F is held.

Status
------

``cfe_sup_sts`` changes with each output beat and describes that beat: ``freq``
is f_n of output beat n, interpreted as signed, and ``freq_valid`` and
``variance`` are the values after every update scheduled for beats up to and
including beat n (an update scheduled for beat c + 23 changes V and
``freq_valid`` from output beat c + 23 on). All three are zero after reset and
flush. ``variance`` is in units of 2^-26 cycles per symbol. It is a mean
absolute deviation, not a variance.

Control timing
--------------

=========================  ======================================================
Input                      Takes effect
=========================  ======================================================
``csr_cfe_mode``           change only with a flush
``win_log2``               window starting with beat s, sampled with beat s + 12,
                           and N and the rescale of that window at its close
``lpf_shift``, gains,      loop update of the window closing with beat c, sampled
``track``                  with beat c + 22
``front_scale``            marked beat n, sampled with beat n
``flush``                  every cycle, level, one clock after the port
``loop_en``                window closing with beat c, sampled with beat c
``holdover``               beat n, sampled with beat n
``front_step``             marked beat n, sampled with beat n
``sup_cfe_fade``           fade flag of beat n, sampled with beat n
=========================  ======================================================

While ``flush`` is high no beat is accepted, and F, Θ, the estimator history
(the previous symbol and the powers of the previous beat), the window count,
length and both sums, pending updates, s, r, V, ``freq_valid`` and the
pipeline valid bits return to zero. The CSR configuration is not touched.

Latency
-------

===========================================  ==============================================
Path                                         Latency
===========================================  ==============================================
input beat n to output beat n                9 beats (emitted after beat n+9 is accepted)
window close (last beat c) to change of F    applied to beat c + 23 (loop latency 23)
window sum closed to change of F             12 beats
rate and holdover terms                      applied to beat c + 23
marker to change of F                        0 beats (the marked beat itself)
``cfe_eq_phase``                             with the output beat
===========================================  ==============================================

Each pipeline stage holds at most one 16x16 multiply, one carry-save sum
closed by a single carry-propagate add (no deeper than the multiply), one
add of up to 41 bits after a shift, or two adder levels of up to 21 bits.
The stages that reach the loop latency of 23 are placed as follows.

- The front-step product is formed from the two 16-bit halves of
  ``front_step``. Its rounding is split so that F takes g_n without a
  separate add, since rnd(h * 2^16 + q, 11) = h * 2^5 + (q >> 11) + bit 10
  of q for the signed high half h and unsigned low half q. F then adds U and
  the three marker terms in one carry-save sum at stage 1.
- The symbol phases are Θ plus a multiple of f formed from at most two
  shifted copies, the slip advance 8 f and the rounding constant, in one
  carry-save sum.
- The sine and cosine are looked up in one stage, and a' and b' are each one
  sum of two 10x12 products with the rounding constant, then saturated.
- The differentials d and g of each symbol are each one sum of two 16x16
  products with the rounding constant, and the beat sums B and G each add 16
  differentials in one carry-save sum. The beat differential doubles the
  multipliers of the estimator (128 instead of 64) and adds a register of the
  16 powers w of the previous beat, and the second CORDIC adds 8 stages. A
  product of the beat sums of w, one complex product per stream, was
  considered and not used, because its magnitude vanishes where the offset
  is near a multiple of the fine period.
- Each CORDIC normalizes in one stage (leading-bit search and shift). The next
  stage folds the half-plane negation into iteration 0 as carry-in terms and
  runs iteration 1, and the remaining iterations run two per stage. The
  magnitude test at stage 13 is an OR of the rail magnitudes and one 40-bit
  compare, in parallel with the normalization.
- X is formed at stage 21 in two adder levels of up to 21 bits (the 18-bit
  difference k, then the 21-bit sum) and a select.
- The smoother uses rnd(v, k) = (v >> k) + bit k-1 of v, so s + rnd(e - s, l)
  is one add with a carry-in. U = r + (s >> kf) + (s >> kr) plus the two
  rounding bits is one carry-save sum, and r is updated in parallel.

The only recurrences are the adds of F, Θ, the window sums and the loop
registers. No synthesis run of this pipeline has been made yet.

Verification
------------

The SystemVerilog testbench in ``dv/cfe`` (run with Verilator and
``--assert``) drives the unit from a fixed-seed generator and checks the
reported frequency and the output symbols against floating-point expectations
computed from the stimulus. Valid is applied with gaps. The bound checker
``nsy_cfe_chk`` runs in every case.

The symbols have modulus 256 and, where noise is added, Gaussian noise of 40 LSB
rms per rail (13 dB). Acquisition gains are used for the first 3,000 beats and
tracking gains after that. Errors are taken against the true frequency of each
output beat.

=================  ====================================================================
Case               Checks
=================  ====================================================================
zero_offset        SP-QPSK without offset or noise: first output after 10 beats,
                   output within 1 LSB of the input and ``cfe_eq_phase`` zero before
                   the first update, the rotation between input and output matches
                   ``cfe_eq_phase`` within 0.02 rad, frequency within 10^-5
offset_qpsk        SP-QPSK at +Rs/16 (half the range): from beat 6,000 the frequency
                   error is below 6·10^-4 rms and 2·10^-4 mean, ``freq_valid`` set
offset_bpsk        SP-BPSK at -Rs/8 (half the range), same tolerances
qpsk_12db          SP-QPSK at +Rs/16 with noise 45.5 LSB (12 dB) and the acquisition
                   gains throughout: from beat 4,000 the frequency error is below
                   3·10^-4 rms (the loop model gives 1.8·10^-4 with the fine estimate
                   and 1.2·10^-3 with the coarse one alone)
period_sweep       SP-QPSK and SP-BPSK without noise, acquisition gains throughout, at
                   offsets of 0.5, 1.5, 2.5, -3.5, 3.9 and -3.9 fine periods (1/32
                   cycles per symbol for QPSK, 1/16 for BPSK): from beat 4,000 the
                   frequency is within 10^-5 of the offset
fine_select        SP-QPSK at 1/128 cycles per symbol with every odd beat turned by
                   π/8, without noise, acquisition gains: from beat 4,000 within
                   10^-4 (the fine sum cancels and the coarse angle is used); the
                   same with π/16 at 12 dB: below 5·10^-4 rms (the fine angle stays
                   in use)
window_change      SP-QPSK at +Rs/16, the reset gains (tracking from beat 3,000) kept
                   through the changes, ``win_log2`` 5 to 6 with beat 6,405 (5 beats
                   after a window start) and 6 to 4 with beat 11,001: every change
                   of the frequency falls on beat c + 23 of a window laid out by the
                   rule of the Estimator section, and the error is below 6·10^-4 rms
                   over beats 8,000 to 10,999 (W = 64) and from beat 13,000 (W = 16)
doppler_ramp       DP-QPSK, ramp from -0.02 to +0.02 cycles per symbol over 20,000
                   beats: from beat 4,000 the error is below 6·10^-4 rms, 2·10^-4
                   mean and 3·10^-3 peak, and below 6·10^-4 rms within 500 beats
                   of the zero crossing
marker             front-NCO step of 2^20 at ``front_scale`` 6.0 on beat 5,005: the
                   reported frequency changes on exactly that beat by the scaled
                   step, and the error stays below 6·10^-4 rms afterwards
holdover           ramp of 2·10^-7 cycles per symbol per symbol, noise 20 LSB,
                   tracking gains from beat 3,000, holdover from beat 12,000 to
                   15,000 (h complete): the frequency keeps moving by at least half
                   the ramp and ends within 10^-3
window_ramp        SP-QPSK on a ramp of 2·10^-7 cycles per symbol per symbol, noise 20
                   LSB, tracking gains from beat 3,000, ``win_log2`` 5 to 4 with beat
                   10,005: the largest frequency error from beat 10,100 on is
                   within twice that over beats 6,000 to 9,999 plus 5·10^-5
window_lengths     SP-QPSK at +Rs/16 without noise, the reset gains throughout, one run
                   at each ``win_log2`` of 2, 3, 4, 6 and 7 (W = 4 to 128, W = 32 is
                   offset_qpsk): the frequency is within 10^-4 of the offset from
                   beat 6,000 (W = 4 to 16), 10,000 (W = 64) or 16,000 (W = 128)
window_ramp_up     as window_ramp with ``win_log2`` 5 to 6 with beat 10,005: the
                   largest frequency error from beat 10,300 on is within twice
                   that over beats 6,000 to 9,999 plus 5·10^-5
holdover_noise     SP-BPSK without a ramp at noise 40 LSB, the acquisition gains in
                   both gears (r at its noisiest), holdover from beat 12,000 to
                   20,000: the held frequency moves by less than 6·10^-4 cycles per
                   symbol
fade               as holdover, with the beats of tags 12,000 to 14,999 faded through
                   ``sup_cfe_fade``: fade bit on exactly those output beats, the
                   frequency keeps moving, and the loop tracks again afterwards
ramp_zero          SP-BPSK, ramp at the largest Doppler rate, 2.5·10^-7 cycles per
                   symbol per symbol, from -0.01 to +0.01 cycles per symbol: from beat
                   4,000 the error of ``freq`` is below 6·10^-4 rms and 3·10^-3 peak,
                   below 6·10^-4 rms within 500 beats of the crossing, and ``freq``
                   has the sign of the true frequency wherever that exceeds 2·10^-3
slip               SP-QPSK at 0.03 cycles per symbol without noise, 8 symbols dropped
                   ahead of beat 5,000, which carries ``side.slip``: the carrier phase
                   against the derotation phase moves by less than 0.1 rad across the
                   slip (0.24 cycles, 1.51 rad, if the NCO did not advance)
flush              a flush returns the status and the frequency register to zero
=================  ====================================================================

The loop latency is measured from the RTL by a second testbench
(``dv/cfe/tb_cfe_latency.sv``) without noise. It finds the first output beat
whose ``freq`` differs from the one before and subtracts the last beat of the
window whose update it is. The test fails when the latency exceeds 24 beats
or differs from one update to the next.

==========================  =======================================================
Target                      Case
==========================  =======================================================
``test-cfe-latency``        frequency path: offset of 0.01 cycles per symbol from
                            beat 0 at W = 8, 32 and 64 beats with the reset
                            acquisition gains, every update of the first windows
``test-cfe-rate-latency``   rate path: kf = 31, so only rnd(s, kr) + r reaches F,
                            then holdover in the acquisition gear, where F is
                            held on every beat of windows 10 to 15
==========================  =======================================================

Checker assertions:

- ``cfe_cpe_valid`` is only asserted in the cycle after an accepted beat.
- ``cfe_eq_phase.valid`` equals ``cfe_cpe_valid``.
- Output symbols lie within ±511.
- No output is valid until ten beats have been accepted after a flush.
- F does not change in a cycle without an accepted beat.
- F lies within the estimator range (wrap39 or wrap38) until ``track`` is
  first seen high after a flush.
