nsy_pol
=======

nsy_pol combines the two polarizations in the single-polarization (SP) modes
and passes them through in the dual-polarization (DP) modes. In SP the
transmitted signal s reaches the receiver as X = sqrt(alpha) * s and
Y = sqrt(1 - alpha) * e^(j*phi) * s plus noise, and the maximum-ratio
combination

  Z = sqrt(alpha) * X + sqrt(1 - alpha) * e^(-j*phi) * Y

returns s with the power of both polarizations. Z leaves on stream X and
stream Y carries zeros. phi is the angle of sum(Y * conj(X)), which is the
sign that cancels the phase of Y. The reference 2.5 GBaud FPGA coherent FSO
receiver paper writes phi with the opposite sign under its own model, and used
with this Z that sign cancels the signal at alpha = 0.5 and phi = 90 degrees.

alpha and phi come from sums of ``|X|^2``, ``|Y|^2`` and Y * conj(X) over windows of
beats, smoothed by a first-order low-pass filter. The power ratio
``|X|^2 / (|X|^2 + |Y|^2)`` is biased by the noise of both polarizations (at the
SP-BPSK 2.5 GBaud, BER 1e-3 point with all signal in Y it gives alpha = 0.27
instead of 0), so alpha is taken from the noise-free form

  alpha = (1 + D / sqrt(D^2 + 4 C^2)) / 2

with D = ``sum |X|^2 - sum |Y|^2`` and C = ``|sum Y * conj(X)|``.

With theta = atan2(2C, D) this is alpha = (1 + cos(theta)) / 2 = cos^2(theta / 2),
so sqrt(alpha) = cos(theta / 2) and sqrt(1 - alpha) = sin(theta / 2). One
time-shared CORDIC finds phi and C from the cross sum and then theta from
(D, 2C), and a sine table gives the weights, so the unit needs no divider and
no square root. phi is not updated while the weaker polarization holds too
little power to give a phase, nor on windows that contain faded beats, and a
fade restores the estimator state from before its onset.

The unit also sums the lag-one correlation of its X output for the front-NCO
frequency sweep in nsy_sup.

Ports
-----

==================  =========  ==================  ===============================================
Port                Direction  Type                Meaning
==================  =========  ==================  ===============================================
``clk``             in         logic               450 MHz clock
``rst_n``           in         logic               asynchronous reset, active low
``csr_pol_mode``    in         ``mode_e``          SP/DP BPSK/QPSK mode
``csr_pol_cfg``     in         ``pol_cfg_t``       window, filter and freeze threshold
``sup_pol_ctl``     in         ``pol_ctl_t``       flush and freeze
``sup_pol_fade``    in         ``fade_t``          fade window as converter-beat tags
``ddc_pol_valid``   in         logic               input beat valid
``ddc_pol_beat``    in         ``smp_beat_t``      16 samples per stream
``pol_tr_valid``    out        logic               output beat valid
``pol_tr_beat``     out        ``smp_beat_t``      combined (SP) or unchanged (DP) samples
``pol_sup_sts``     out        ``pol_sts_t``       alpha, phi and lag-one correlation
==================  =========  ==================  ===============================================

Fields
------

==============================  =====  ==================================================================
Field                           Width  Meaning
==============================  =====  ==================================================================
``pol_cfg_t.acc_log2``          4      window length N = 2^A beats with A = max(acc_log2, 5)
``pol_cfg_t.acc_stride``        2      samples s with s mod 2^acc_stride = 0 enter the sums
``pol_cfg_t.lpf_shift``         4      low-pass time constant, 2^lpf_shift windows
``pol_cfg_t.alpha_min``         16     phi freezes when min(alpha, 1 - alpha) < alpha_min, 32768 = 1.0
``pol_ctl_t.flush``             1      clear datapath and estimator state
``pol_ctl_t.freeze``            1      discard windows, the weights are held
``pol_sts_t.alpha``             16     alpha of the applied weights, unsigned, 32768 = 1.0
``pol_sts_t.phi``               16     applied phi, 2^16 = 2*pi
``pol_sts_t.phi_frozen``        1      the last applied estimate kept the previous phi
``pol_sts_t.lag_valid``         1      one-cycle pulse, a new lag-one correlation is presented
``pol_sts_t.lag_re``            32     real part of the lag-one correlation per beat, signed
``pol_sts_t.lag_im``            32     imaginary part, signed
==============================  =====  ==================================================================

The mode and the register fields other than ``lpf_shift`` are static during a
run. They are registered at the unit input and take effect one cycle after
they change, which keeps the port out of the lag and window sums. ``lpf_shift``
can be written while the unit runs and is sampled once per window (see
`Estimate`_), so it goes to the estimator without that register. SP means
``MODE_SP_BPSK`` or ``MODE_SP_QPSK``.

``sup_pol_ctl.flush`` is registered at the unit input. A flush therefore acts
from the clock after it reaches the port and ends one clock after it falls
there, and in this chapter the flush of a clock is the registered value.
``freeze`` acts in the clock in which it reaches the port.

Number formats
--------------

All values are two's complement unless marked unsigned. ``>>`` is an
arithmetic (floor) shift. ``rnd(v, k)`` is ``(v + 2^(k-1)) >> k`` for k >= 1
and ``v`` for k = 0. ``sat(v, W)`` clamps v to [-(2^(W-1)-1), 2^(W-1)-1].

=======================  ======================  ==============================================
Quantity                 Format                  Notes
=======================  ======================  ==============================================
input and output sample  10 bits per rail        ``cplx_t``
beat sums                24 bits                 exact
window sums              39 bits                 exact
filter state             42 bits                 value = state / 2^16 per beat
CORDIC x, y              28 bits                 exact, cannot overflow
CORDIC angle z           20 bits unsigned        2^20 = 2*pi, wraps
theta, phi               16 bits unsigned        2^16 = 2*pi
table value              16 bits                 32767 = 1.0
weights wx, wyr, wyi     16 bits                 32767 = 1.0
alpha                    16 bits unsigned        Q15, at most 32766
=======================  ======================  ==============================================

Beats
-----

An input beat is accepted in a cycle in which ``ddc_pol_valid`` is high and
``sup_pol_ctl.flush`` is low. Accepted beats are numbered n = 0, 1, 2, ...
from the first accepted beat after the last flush or reset. Every register
advances only in cycles in which a beat is accepted, so all timing is counted
in accepted beats. A value "arriving with beat k" is the value present in the
cycle in which beat k is accepted. Beat n carries samples X_n[s] and Y_n[s],
s = 0 to 15, with real part ``re`` and imaginary part ``im``.

Combiner
--------

The datapath has three stages: the input register (written when beat n is
accepted), the products (beat n+1) and the sums (beat n+2). Output beat n is
presented with ``pol_tr_valid`` high for one cycle, the cycle after beat n+2
is accepted, in every mode. The latency is 3 beats.

In SP, with the weights wx, wyr and wyi in force for beat n (see `Weights`_),

  Z.re = sat(rnd(wx * X.re + wyr * Y.re - wyi * Y.im, 15), 10)

  Z.im = sat(rnd(wx * X.im + wyr * Y.im + wyi * Y.re, 15), 10)

and the output beat carries x[s] = Z and y[s] = 0. In DP the output is x[s] =
X[s] and y[s] = Y[s]. The sums are exact.

The sideband is passed through. ``tag``, ``didx`` and ``marker`` are those of
the input beat, and ``fade`` = ``tag_in_fade(fade, tag)`` with the window
arriving with beat n+2.

Weights
-------

The weights follow from the applied angles theta_a and phi_a (both 0 after
reset and flush, which gives Z = X). With the table

  T[i] = round(32767 * sin(2*pi*i/1024)), i = 0 to 256,

a 16-bit phase v is looked up at index p = floor((v + 32) / 64) mod 1024, and
with q = p >> 8 and i = p mod 256,

=====  ==============
q      sinL(v)
=====  ==============
0      T[i]
1      T[256 - i]
2      -T[i]
3      -T[256 - i]
=====  ==============

  cosL(v) = sinL((v + 16384) mod 2^16).

With h = (theta_a + 1) >> 1,

  wx = cosL(h)

  wyr = rnd(sinL(h) * cosL(phi_a), 15)

  wyi = rnd(-(sinL(h) * sinL(phi_a)), 15)

  alpha_a = rnd(wx * wx, 15)

The tables T and A_i and the constant 19898 below are generated by
``dv/scripts/gen_front_tables.py`` into ``rtl/nsy_pol_lut_pkg.sv``.

wyr + j*wyi approximates sqrt(1 - alpha) * e^(-j*phi). The weights are
computed in a two-stage pipeline that runs on every beat. When theta_a or
phi_a is written in the cycle beat a is accepted, the new weights apply to
input beats n >= a + 2. Flush and reset load the pipeline with the weights
of theta_a = phi_a = 0, so beats 0 and 1 after a flush use those weights.

In the cycle after beat k is accepted, ``pol_sts_t.alpha`` is alpha_a of the
weights that beat k uses (from theta_a as it was after beat k-2), and
``phi`` and ``phi_frozen`` are the values after beat k.

Window sums
-----------

Of every beat the samples s with s mod 2^``acc_stride`` = 0 are used:

  xx(n) = sum X.re^2 + X.im^2

  yy(n) = sum Y.re^2 + Y.im^2

  yx_re(n) = sum Y.re * X.re + Y.im * X.im

  yx_im(n) = sum Y.im * X.re - Y.re * X.im

Beat n is added to the window sums in the cycle beat n+4 is accepted. It is
masked when ``tag_in_fade(fade, tag(n))`` holds for the window arriving with
beat n+4. Window w holds beats wN to wN + N - 1 (N = 2^A, aligned to the
first beat after flush). Its last beat is e = wN + N - 1 and its sums Sxx,
Syy, Syx_re and Syx_im are complete in the cycle beat e + 4 is accepted.

A window is discarded (nothing of the estimate below happens) when any of its
beats was masked, when ``freeze`` arriving with beat e + 4 is set, or when a
fade restore loads in the cycle of a beat in [wN + 4, e + 30] (see
`Fade restore`_).

Estimate
--------

For a window that is not discarded, the steps below take place in the cycles
in which the stated beats are accepted. The four low-pass states Fxx, Fyy,
Fyx_re and Fyx_im are 0 after reset and flush.

==========  ====================================================================================
Beat        Step
==========  ====================================================================================
e + 5       Gv = rnd(Sv, A) for each of the four sums v
e + 6       Ev = Gv * 2^16 - Fv
e + 7       Fv = Fv + rnd(Ev, lpf_shift)
e + 8       load the CORDIC with x0 = rnd(Fyx_re, 16), y0 = rnd(Fyx_im, 16),
            and form Dv = rnd(Fxx, 16) - rnd(Fyy, 16)
e + 9       CORDIC iterations 0 and 1, and so on, two per beat
e + 16      iterations 14 and 15
e + 17      phi_n = rnd(z, 4) mod 2^16, C = rnd(xK * 19898, 15) with xK the CORDIC x
e + 18      load the CORDIC with x0 = Dv, y0 = 2C
e + 19      iterations 0 and 1, two per beat
e + 26      iterations 14 and 15
e + 27      theta_n = rnd(z, 4) mod 2^16
e + 28      hn = (theta_n + 1) >> 1, cn = cosL(hn), sn = sinL(hn)
e + 29      alpha_n = rnd(cn * cn, 15), beta_n = rnd(sn * sn, 15)
e + 30      apply: theta_a = theta_n, phi_a = phi_n unless frozen, history write
==========  ====================================================================================

The value of ``lpf_shift`` for the update of window w is the one arriving
with beat e + 5, and the whole update uses it.

The low-pass update of beat e + 7 is formed in three stages from beat e + 5,
because a shift by ``lpf_shift`` followed by a 42-bit add does not fit one
clock. With s = ``lpf_shift``, r = 2^(s-1) (r = 0 for s = 0) and Fv = Fh *
2^s + Fl with 0 <= Fl < 2^s, Gv * 2^16 is a multiple of 2^s, so

  rnd(Ev, s) = Gv * 2^(16-s) + ~Fh + c,  c = 1 if Fl <= r, else 0

exactly, where ~Fh = -Fh - 1. The implementation registers ~Fh and c with beat
e + 5, adds Fv, ~Fh and the carry c and shifts Gv with beat e + 6, and adds the
two with beat e + 7. Fv does not change from beat e + 5 to e + 7 of a window
that is not discarded, so the low-pass states are those of the table.

The rounded states rnd(Fv, 16) that the CORDIC load and Dv read with beat
e + 8 are registered with beat e + 7 from the same sum that writes Fv. The
CORDIC load, iterate and iteration-index controls are decoded from the next
step and registered with the step counter, so the CORDIC register is fed
only from registers and its own arithmetic. Neither changes a value of the
table.

The estimate is frozen when min(alpha_n, beta_n) < ``alpha_min`` (unsigned).
A frozen estimate still applies theta_n but keeps phi_a, and
``phi_frozen`` is set to whether the last applied estimate was frozen. The
weights of window w therefore apply from input beat e + 32. Because N >= 32,
the next window's estimate starts after this one is applied.

The constant 19898 is round(2^15 / K) with K = prod over i = 0..15 of
sqrt(1 + 2^(-2i)), which removes the CORDIC gain from C so that D and 2C share
one scale. Because 2C >= 0, theta_n lies in [0, 32768], which is 0 to 180
degrees, and hn in [0, 16384].

CORDIC
------

Vectoring mode with 28-bit x and y and a 20-bit angle. At the load,

  if x0 < 0: x = -x0, y = -y0, z = 2^19, else x = x0, y = y0, z = 0.

Iteration i (i = 0 to 15) updates x, y and z together from their old values:

  if y >= 0: x = x + (y >> i), y = y - (x >> i), z = z + A_i

  else:      x = x - (y >> i), y = y + (x >> i), z = z - A_i

with z modulo 2^20 and A_i = round(atan(2^-i) * 2^20 / (2*pi)):

=====  =======  =====  =======  =====  =======  =====  =======
i      A_i      i      A_i      i      A_i      i      A_i
=====  =======  =====  =======  =====  =======  =====  =======
0      131072   4      10417    8      652      12     41
1      77376    5      5213     9      326      13     20
2      40884    6      2607     10     163      14     10
3      20753    7      1304     11     81       15     5
=====  =======  =====  =======  =====  =======  =====  =======

The shifts truncate (floor), which is a deviation from the rounding rule. The
angle of (x0, y0) is z after iteration 15, and x is K times its magnitude.

Fade restore
------------

Every applied estimate is also written into an 8-entry history (oldest entry
overwritten) with the four low-pass states, theta_a, phi_a, ``phi_frozen``
and the tag of the window's last beat e. With windows of at least 32 beats
the history covers at least 256 DDC-output beats, which is more than the
decision time of the fade detector (20 DDC-output beats) plus the latency of
nsy_ddc at any decimation.

A restore is requested in the cycle beat c is accepted when ``fade.active``
arriving with beat c is set and ``fade.active`` arriving with the previous
accepted beat was clear (clear after a flush or reset). An entry is eligible
when it is valid and ((onset - 1 - entry tag) mod 2^16) < 2^15, which means
its window ended before the onset. The newest eligible entry is chosen. The
search sees the history as it was before that cycle, so an entry written by
an apply in the same cycle is not a candidate. In the cycle beat c+1 is
accepted (the load cycle):

* when an entry was chosen, the four low-pass states, theta_a, phi_a and
  ``phi_frozen`` take its values, and the weights follow from beat c+3,
* every window whose range [wN + 4, e + 30] contains c+1 is discarded, which
  aborts an estimate in progress and the window being summed.

A restore load takes precedence over a low-pass update or an apply in the
same cycle. Flush clears the history.

Lag-one correlation
-------------------

For output beat n with X output samples z_n[s] (Z in SP, X in DP),

  L(n) = sum over s = 0..15 of z_n[s] * conj(z_n[s-1]),  z_n[-1] = z_(n-1)[15]

with z_(-1)[15] = 0 after a flush. In rails, with a = z[s] and b = z[s-1],
the term is (a.re*b.re + a.im*b.im) + j(a.im*b.re - a.re*b.im). L(n) is
added to the lag window sums in the cycle beat n+6 is accepted. Lag window v
holds output beats vN to vN + N - 1. With e its last beat, the cycle after beat
e + 7 is accepted has ``lag_valid`` high for one cycle with

  ``lag_re`` = sat(rnd(sum Re L, A), 32), ``lag_im`` = sat(rnd(sum Im L, A), 32).

A lag window is discarded, and ``lag_valid`` stays low in its cycle, when
the fade bit of any of its output beats is set. That bit is
``tag_in_fade(fade, tag)`` of the window arriving with the beat, as for the
output beat. The lag sums of a discarded window are cleared at its first beat
as for any other window, so the next window is unaffected. Masking the whole
window keeps filtered noise out of the front-NCO sweep, whose in-range test a
window of noise alone would pass. The angle of the lag-one correlation is
2*pi times the residual frequency over the DDC output sample rate.

Flush and reset
---------------

``flush`` acts in every cycle in which it is high, and the beat of that cycle
is dropped. It clears the window and lag sums and counters, the low-pass
states, theta_a and phi_a, the weight pipeline (to the weights of zero
angles), ``phi_frozen``, the estimate in progress, the history, the previous
fade state and every valid bit. ``lag_re`` and ``lag_im`` keep the values of
the last ``lag_valid`` pulse until the next one, through a flush, and reset
sets them to zero.

The window sums, the estimate and the lag sums run in every mode. In DP the
weights are computed but not used, and the status is the same function of
the input as in SP.

Latency and loops
-----------------

======================  ========  ===================================================
Path                    Beats     Notes
======================  ========  ===================================================
datapath                3         SP and DP
window to weights       32        from the window's last beat e to input beat e + 32
low-pass filter         1 window  gain 2^-lpf_shift per window, state read with beat
                                  e + 5 and written with beat e + 7, next read at least
                                  32 beats later
restore to weights      3         request with beat c, weights from beat c + 3
lag-one status          8         from the lag window's last beat
======================  ========  ===================================================

The estimator is feed-forward (the weights are computed from the input,
not from the output), so there is no feedback loop through the combiner.

Verification
------------

The directed testbench in dv/pol drives the unit with noise-free and noisy
SP signals and checks the results against an independent model written from
this chapter.

===================================  ==============================================================
Case                                 Check
===================================  ==============================================================
alpha 0.5, phi 0, 45, 90, 180 deg    output power within 0.25 dB of the ideal MRC power, no cancel
alpha near 0 and near 1              weight on the strong polarization, output power kept
noise bias                           all signal in Y with noise 0.604 of the signal power per
                                     polarization, alpha below 0.02
weak-polarization freeze             phi held and ``phi_frozen`` set when min(alpha, 1-alpha) is low
DP pass-through                      output equals input three beats later
lag-one correlation                  tone at 0.01 cycles per sample, lag angle within 0.01 rad
fade restore                         state changes at the onset, decision 15 beats later: phi and
                                     alpha restored from before the onset, held, then follow, no
                                     lag-one status from the windows with faded beats
lpf_shift written in a window        written from 4 to 5 with beat e + 5, e + 6 or e + 7 of window 1,
                                     whose input differs from window 0, every beat as the model
lpf_shift 15                         both cross-correlation states negative, every beat as the model
flush latency                        DP pass-through with a beat in every clock and the flush high at
                                     the port for three clocks, the first output after the flush
                                     comes from the second beat after the port flush falls
reset                                ``lag_re`` and ``lag_im`` of a tone kept by a flush, zero in
                                     reset and after it
===================================  ==============================================================

Every case but the flush latency also compares every output beat and the
status after every beat with the model, with random gaps between the input
beats.
