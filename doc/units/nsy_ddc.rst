nsy_ddc
=======

nsy_ddc moves the signal to baseband and lowers the sample rate to suit the
symbol rate. A 32-bit front NCO at the converter rate rotates all 16 samples
of both streams on every beat (32 rotations per clock, 16 phases shared by X
and Y). Behind the mixer sit six decimating halfband stages. For a
decimation D = 2^n (n = 0 to 6) the first n stages are used and the others
are bypassed. A gearbox repacks the decimated samples into 16-sample beats, so
later units always see full beats at 1/D of the input beat rate, and a limiter
loop keeps a clean decimated signal from rising above the level it has at
D = 1. The unit
numbers its output beats (``didx``), carries the converter-beat tag, marks
frequency changes and reports the power of every output beat to nsy_sup,
which detects fades on it when the symbol rate is low.

Ports
-----

==================  =========  ==================  ===============================================
Port                Direction  Type                Meaning
==================  =========  ==================  ===============================================
``clk``             in         logic               450 MHz clock
``rst_n``           in         logic               asynchronous reset, active low
``csr_ddc_cfg``     in         ``ddc_cfg_t``       decimation
``sup_ddc_ctl``     in         ``ddc_ctl_t``       flush and front NCO frequency
``sup_ddc_fade``    in         ``fade_t``          fade window as converter-beat tags
``ain_ddc_valid``   in         logic               input beat valid
``ain_ddc_beat``    in         ``smp_beat_t``      16 samples per stream at the converter rate
``ddc_pol_valid``   out        logic               output beat valid
``ddc_pol_beat``    out        ``smp_beat_t``      16 decimated samples per stream
``ddc_sup_sts``     out        ``ddc_sts_t``       output beat log entry, power and frequency
==================  =========  ==================  ===============================================

Fields
------

==============================  =====  ==================================================================
Field                           Width  Meaning
==============================  =====  ==================================================================
``ddc_cfg_t.dec_log2``          3      n, decimation D = 2^n, values 7 act as 6
``ddc_ctl_t.flush``             1      clear datapath state, the frequency register is kept
``ddc_ctl_t.freq_load``         1      load ``freq`` into the front NCO
``ddc_ctl_t.freq``              32     NCO frequency F, 2^32 = converter sample rate
``ddc_sts_t.beat_valid``        1      one-cycle pulse, a new output beat entry is presented
``ddc_sts_t.beat_didx``         8      ``didx`` of that output beat
``ddc_sts_t.beat_tag``          16     ``tag`` of that output beat
``ddc_sts_t.beat_power``        24     power of that output beat, unsigned
``ddc_sts_t.freq``              32     frequency register F
==============================  =====  ==================================================================

``dec_log2`` is static during a run and must be changed only together with a
flush. ``csr_ddc_cfg`` is registered at the unit input, so the unit uses a new
value from the clock after it reaches the port.

``sup_ddc_ctl.flush`` is registered at the unit input too. A flush therefore
acts from the clock after it reaches the port and ends one clock after it
falls there, and in this chapter the flush of a clock is the registered
value. ``freq_load`` and ``freq`` act in the clock in which they reach the
port.

Number formats
--------------

All values are two's complement unless marked unsigned. ``>>`` is an
arithmetic (floor) shift. ``rnd(v, k)`` is ``(v + 2^(k-1)) >> k`` for k >= 1
and ``v`` for k = 0. ``sat(v, W)`` clamps v to [-(2^(W-1)-1), 2^(W-1)-1].

====================  ======================  =============================================
Quantity              Format                  Notes
====================  ======================  =============================================
input sample          10 bits per rail        ``cplx_t``
NCO phase             32 bits unsigned        2^32 = 2*pi, wraps
table value           12 bits                 2047 = 1.0
mixer output          14 bits per rail        value = v / 8 input LSB, cannot saturate
halfband sample       14 bits per rail        value = v / 8 input LSB, saturated
halfband coefficient  16 bits                 32768 = 1.0
output sample         10 bits per rail        ``SMP_W``, saturated to +-511
beat power            24 bits unsigned        exact
====================  ======================  =============================================

Beats
-----

An input beat is accepted in a cycle in which ``ain_ddc_valid`` is high and
``sup_ddc_ctl.flush`` is low. Accepted beats are numbered k = 0, 1, 2, ...
from the first accepted beat after the last flush or reset. Every register
advances only in cycles in which a beat is accepted, so all timing is counted
in accepted input beats. A control value "arriving with beat k" is the value
present in the cycle in which beat k is accepted. Sample i = 16k + s of the
converter-rate stream is sample s of input beat k, and every sequence below
is zero for negative indices (after reset and after a flush).

Front NCO
---------

The NCO holds the frequency register F (0 after reset, kept by flush), a
table of its multiples s*F mod 2^32 for s = 0 to 15 that is loaded together
with F, and the phase accumulator P (0 after reset and flush). When
``freq_load`` arriving with beat k is set, F takes ``freq`` and the new value
applies from beat k+1 on. With F(k) the frequency that applies to beat k,

  P(0) = 0, P(k+1) = P(k) + 16 * F(k) mod 2^32

  theta(16k + s) = P(k) + s * F(k) mod 2^32.

A frequency for which 16 * F exceeds 2^32 makes the phase wrap more than once
within one clock, which the per-sample phases handle without special cases.

The phase is rounded to 10 bits, p = floor((theta + 2^21) / 2^22) mod 1024. The
quarter-wave table holds

  Q[i] = round(2047 * sin(2*pi*i/1024)), i = 0 to 256,

and with q = p >> 8 and i = p mod 256 the sine and cosine are

=====  ==============  =========
q      sinv(p)         quadrant
=====  ==============  =========
0      Q[i]            0 to 90
1      Q[256 - i]      90 to 180
2      -Q[i]           180 to 270
3      -Q[256 - i]     270 to 360
=====  ==============  =========

  cosv(p) = sinv((p + 256) mod 1024).

The mixer multiplies each sample a + jb (10-bit rails) by e^(-j*theta):

  re = sat(rnd(a * cosv(p) + b * sinv(p), 8), 14)

  im = sat(rnd(b * cosv(p) - a * sinv(p), 8), 14)

X and Y sample s of beat k share the phase theta(16k + s). A positive F moves
a tone at +F/2^32 times the converter sample rate to DC. The products and sum
are exact and the result stays within +-5792, so the saturation never acts.

Halfband stages
---------------

All six stages use the same 15-tap halfband filter, generated by the
committed script ``dv/scripts/gen_front_tables.py`` into
``rtl/nsy_ddc_coef_pkg.sv``. The taps at odd distance t = 2u - 1 from the
centre are c_u, the centre tap is 16384 (0.5) and the other taps are zero:

=====  ==========
u      c_u
=====  ==========
1      10044
2      -2475
3      744
4      -121
=====  ==========

The taps are a Kaiser-windowed sinc (beta 4.1, chosen for the best stopband
after quantization) quantized to 2^-15 with c_1 adjusted so that the DC gain
is exactly 1 (2 * (c_1 + c_2 + c_3 + c_4) + 16384 = 32768).

================================================  =================
Property (f relative to the stage input rate)     Value
================================================  =================
passband ripple, 0 <= f <= 0.15                   0.053 dB peak to peak
stopband rejection, 0.35 <= f <= 0.5              50.1 dB
gain at f = 0.25                                  -6.02 dB
================================================  =================

Stage r (r = 1 to 6) maps its input sequence x to its output sequence

  w(m) = 16384 * x(2m - 6) + sum over u = 1..4 of c_u * (x(2m - 6 - (2u-1)) + x(2m - 6 + (2u-1)))

  y(m) = sat(rnd(w(m), 15), 14)

so output m uses inputs 2m - 13 to 2m + 1 and is formed when input 2m + 1
is available. The sum is exact (at most 33 bits). The input of stage 1 is the
mixer output, indexed by the converter sample index. The input of stage r+1
is the output of stage r. Stage r takes 2^(5-r) samples per input beat for
r <= 4 (16, 8, 4, 2), stage 5 takes one sample per input beat and stage 6
one sample every two input beats.

Gearbox and output scaling
--------------------------

With n = min(``dec_log2``, 6), the decimated sequence z is the output of
stage n, or the mixer output for n = 0. The gearbox scales it to 10 bits with
a gain of 2^floor(n/2), which keeps the power of white noise at the output
near its input value, and with the level gain L(k) described below:

  o(m) = sat(rnd(z(m) * L(k), 14 - floor(n/2)), 10)

where k is the input beat during which o(m) is formed. L = 2048 is unity, so
at n = 0, where L is held at 2048, the output is rnd(z(m), 3) as before.

Output beat j (j = 0, 1, ...) carries o(16j) to o(16j + 15) as sample 0 to
15 on each stream. Sample o(16j) is formed during input beat b_j and the
last sample o(16j + 15) during input beat e_j:

  b_j = j * D + o_n with o_n = 0 for n <= 4, 1 for n = 5, 3 for n = 6

  e_j = (j + 1) * D - 1.

Output level
------------

The nsy_ain AGC sets the power at the converter rate, where a narrow signal
is mostly noise. After decimation the noise falls by D and the signal does
not, so the fixed gain alone lifts the output of a clean signal at high
decimation well above the D = 1 level (at Es/N0 = 12 dB and 4 samples per
symbol at D = 64, about 2.1 times in amplitude). The rails then clip and the
detector gain of nsy_tr grows with the square of the level. A limiter loop
on the output beat power holds the level near the D = 1 level at the reset
nsy_ain target.

L is unsigned, 12 bits, 2048 after reset and flush, and held at 2048 for
n = 0. For n >= 1 it is updated once per output beat j from the power of
that beat after the limiter,

  B_L(j) = sum over the 16 samples and both streams of re^2 + im^2 of o,

with the limiter target T_L = 2^21:

==========================================  ==========================================
Condition (checked in this order)           New L
==========================================  ==========================================
output beat j faded (its ``fade`` bit)      L
B_L(j) > T_L                                max(L - max(1, L >> 6), 64)
B_L(j) < T_L                                min(L + max(1, L >> 9), 2048)
B_L(j) = T_L                                L
==========================================  ==========================================

Sample o(m) is formed during input beat k(m) = floor(m * D / 16) + o_n, which
gives b_j and e_j for the first and last sample of output beat j. The
register is written when input beat e_j + 10 + 4n is accepted, the beat after
the one that presents the beat log entry of output beat j. The new value
applies to the samples formed during input beat e_j + 6 and later, which
reach the scaling step after that write, so L(k) is the value set by the
newest output beat j with e_j + 6 <= k. At D = 64 the value therefore
changes inside the next output beat.

Like the nsy_ain loop, the short attack and long decay follow the peaks, and
in steady state about 1/8 of the output beats exceed T_L. L never exceeds
unity, so the loop only attenuates, and a weak or noisy signal keeps the
fixed gain. The loop is held on faded beats. The beat log reports the power
before the limiter (see Beat log and power), so the limiter can neither open
a fade in the nsy_sup detector nor hide one from it.

T_L is the reset value of the nsy_ain target (``agc_target`` = 0x2000 times
256) and does not follow that register. With another ``agc_target`` the
decimated level differs from the D = 1 level by the ratio of the two targets.

Sideband and timing
-------------------

Output beat j is presented with ``ddc_pol_valid`` high for one cycle, the
cycle after input beat e_j + 6 + 4n is accepted. The latency, from the input
beat that completes an output beat to that output beat, is therefore 7 + 4n
beats (7 at D = 1, 31 at D = 64).

========  ============================================================================
Field     Value on output beat j
========  ============================================================================
didx      j mod 256
tag       tag of input beat b_j
marker    set when a ``freq_load`` arrived with an input beat k with b_(j-1) < k+1 <= b_j
fade      ``tag_in_fade(fade, tag)`` with the window arriving with beat e_j + 6 + 4n
========  ============================================================================

For j = 0 the marker condition is k + 1 <= b_0. Because the new frequency
applies from beat k+1, the marked output beat is the first whose sample 0 was
formed on or after the first input beat mixed with the new frequency. The
filter memory still holds samples mixed with the old frequency for up to
13 stage-n input samples.

Beat log and power
------------------

The power of output beat j is taken before the limiter, from the samples
with the fixed gain alone, o'(m) = sat(rnd(z(m), 3 - floor(n/2)), 10):

  B(j) = sum over the 16 samples and both streams of re^2 + im^2 of o'

At n = 0, and wherever L = 2048, o' equals o.

(at most 64 * 511^2 = 16,711,744). In the cycle after input beat
e_j + 9 + 4n is accepted, ``beat_valid`` is high for one cycle with
``beat_didx``, ``beat_tag`` and ``beat_power`` of output beat j. nsy_sup
keeps its 256-entry time log indexed by ``beat_didx`` and runs the fade
detector on ``beat_power``. At 28.125 MBaud a 10 dB fade changes the
converter-rate power by only 1.6 %, but at D = 64 it changes the power of
the decimated beat by most of the signal power.

Flush and reset
---------------

``flush`` acts in every cycle in which it is high, and the beat of that cycle
is dropped. It clears the phase accumulator, the filter histories, the
decimation phases, the gearbox, the output beat counter, the pending marker
and every valid bit, and sets L to 2048. Reset also clears F and its multiples
and ``beat_power``, which a flush leaves at the power of the last beat log
entry.

Latency and loops
-----------------

===================  ===========  ==============================================
Path                 Beats        Notes
===================  ===========  ==============================================
mixer                5
halfband stage       4 per stage  only the n used stages
gearbox              2
datapath             7 + 4n       from input beat e_j to output beat j
beat power status    10 + 4n      from input beat e_j to ``beat_valid``
level limiter loop   6            from input beat e_j to the first samples
                                  scaled with the new L (n >= 1)
===================  ===========  ==============================================

The level limiter is the only loop inside the unit. Its latency is 6
beats, from the input beat that completes output beat j to the first input
beat whose samples are scaled with the L that output beat j sets. The frequency
register is written by nsy_sup, which closes the front-NCO sweep loop
through nsy_pol's lag-one correlation.

Verification
------------

The directed testbench in dv/ddc compares every output beat and status entry
with an independent reference written from this chapter (a Python model of
the NCO, the halfband chain and the gearbox). The flush latency case checks
the output tags and the frequency status alone.

================================  =============================================================
Case                              Check
================================  =============================================================
D = 1, 2, 4, 8, 16, 32, 64        bit-exact output beats, sideband, latency and beat log for
                                  random input with random gaps between input beats
frequency change                  new F from the next beat, marker on the stated output beat
                                  (inside every D case)
``dec_log2`` = 7                  acts as 6
front NCO phase wrap              F = 0x2A000000 (16 F = 2.625 turns per clock) on a DC input,
                                  phase step between output samples within 0.02 rad of F
passband and stopband at D = 2    tone at 0.1 of the input rate within 0.1 dB, tone at 0.42
                                  rejected by more than 45 dB
flush                             didx and decimation phase restart
flush latency                     at D = 1 with a beat in every clock and the flush high at the
                                  port for three clocks, the frequency load of the beat of the
                                  first flush clock is taken and the first output after the
                                  flush comes from the second beat after the port flush falls
reset                             ``beat_power`` kept by a flush, zero in reset and after it
level limiter                     a clean tone at D = 16 and D = 64 that starts above T_L,
                                  every output sample and beat log entry against the
                                  reference through a faded span at D = 64, the lowest L
                                  below 1536 and the final sample power below half the
                                  first
level on target                   a constant of 233 at D = 16, with which L settles at 563,
                                  where every output sample is 256 and B_L = T_L, then a
                                  constant of 500, which takes L below 512, where the decay
                                  step is one, every output sample and beat log entry against
                                  the reference, at least 10 updates on T_L, 10 output beats
                                  of power 2^21 and one decay step of one
committed tables                  the generator output equals the committed packages
================================  =============================================================
