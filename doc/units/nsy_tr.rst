nsy_tr timing recovery
======================

nsy_tr resamples the polarization combiner output at two samples per symbol
with a Gardner timing loop. A 9-tap symmetric low-pass (the anti-alias
filter) first removes the noise that the resampling would fold onto the
signal band. A 32-bit NCO advances once per input beat, and the
position and fractional delay (mu) of every T/2 output of the beat are derived
from it feed-forward. Seventeen cubic Lagrange interpolators per stream compute
the outputs, the Gardner detector turns them into one error per beat, and a
proportional-integral loop filter closes the loop on the NCO advance. A slip
gate and a lossless repacker turn the 7 to 17 outputs of each input beat into
exact 16-sample T/2 beats (8 symbols) that start on a symbol centre.

Both streams share one timing. In DP modes the detector sums the errors of both
streams. In SP modes stream Y is forced to zero at the input, so it contributes
nothing and leaves as zeros.

A long-window frequency measured while the loop is locked is kept for
holdover. When nsy_sup asserts holdover, the integrator is loaded with it and
the proportional path is switched off.

Anti-alias filter
-----------------

The input arrives at 2 to 4 samples per symbol and leaves at two. Without a
filter, the noise between (2 - (1 + 0.25) / 2) Rs = 1.375 Rs and the input
Nyquist frequency folds onto the signal band (roll-off 0.25, ±0.625 Rs).
That band is empty at 2.75 samples per symbol and below, and at 4 samples per
symbol it spans 1.375 Rs to 2 Rs. The filter runs at the input sample
rate on every rail of both streams with one coefficient set, chosen by the
band of the nominal samples per symbol.

For input sample s of one rail x (10-bit signed, absolute sample s as under
`Beats and windows`_, x[s] = 0 before the first sample after reset or flush):

.. code-block:: text

   v[s] = sat(rshift(c0 * x[s] + c1 * (x[s-1] + x[s+1]) + c2 * (x[s-2] + x[s+2])
                     + c3 * (x[s-3] + x[s+3]) + c4 * (x[s-4] + x[s+4]), 8), 10)

The filter is centred on s, so v[s] has no delay against x[s] and every
position, stamp and sample index below refers to the same instant as the
input sample of that index. In SP modes stream Y is zero at the filter input
and stays zero.

No multiplier is built. Every coefficient is written in canonical signed
digits, at most four for c0 and c1, three for c2 and two for c3 and c4, so
each output sample is the sum of 15 terms. Each term is a pair sum
x[s-k] + x[s+k] (x[s] for c0) shifted and signed as the band selects, or zero
where the band needs fewer digits. The pair sums need 11 bits and the sum 19.

The band is taken from ``step_nominal``, which is round(2^32 / sps):

.. list-table::
   :header-rows: 1
   :widths: 8 22 34 36

   * - Band
     - Samples per symbol
     - ``step_nominal``
     - c0, c1, c2, c3, c4
   * - 0
     - below 2.6
     - above 1,651,910,498
     - 256, 0, 0, 0, 0
   * - 1
     - 2.6 to below 3.1
     - 1,385,473,322 to 1,651,910,498
     - 162, 69, -26, -3, 7
   * - 2
     - 3.1 to below 3.55
     - 1,209,849,944 to 1,385,473,321
     - 150, 74, -19, -10, 8
   * - 3
     - 3.55 and above
     - 1,209,849,943 and below
     - 138, 77, -6, -15, 3

Every set has a DC gain of exactly one (c0 + 2(c1 + c2 + c3 + c4) = 256), and
band 0 passes the input unchanged, since nothing folds onto the signal band
below 2.75 samples per symbol. Bands 1 to 3 are weighted least-squares fits
that pass 0 to 0.625 Rs at the lowest rate of the band and stop 1.375 Rs to
the input Nyquist frequency at the highest rate (with 200 ppm of margin).
Over those edges, in cycles per input sample:

.. list-table::
   :header-rows: 1
   :widths: 10 20 25 20 25

   * - Band
     - Passband
     - Passband gain
     - Stopband
     - Stopband rejection
   * - 1
     - 0 to 0.2404
     - -0.68 to +0.04 dB
     - 0.4435 to 0.5
     - 30.1 dB
   * - 2
     - 0 to 0.2016
     - -0.32 to 0.00 dB
     - 0.3872 to 0.5
     - 32.4 dB
   * - 3
     - 0 to 0.1761
     - -0.49 to +0.25 dB
     - 0.3437 to 0.5
     - 20.8 dB

Without the filter the folded noise was the cause of the decision errors that
``test-top-chain``, ``test-top-range-wrap``, ``test-top-range-retune`` and
``test-top-range-dec2`` and ``-dec4`` made at Es/N0 12 dB. The stage
figures of ``range-dec 0`` (D = 1, seed 3, eight frames, the
``NSY_RANGE_STAGE_SNR`` and ``NSY_RANGE_SPS`` diagnostics) locate the loss
at the nsy_tr output, from where every later stage carries it:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Samples per symbol
     - nsy_tr centres, no filter
     - nsy_tr centres, filter
     - nsy_eq output, no filter
     - nsy_eq output, filter
   * - 2.88 (band 1)
     - 11.70 dB
     - 12.58 dB
     - 12.54 dB
     - 13.91 dB
   * - 4 (band 3)
     - 10.74 dB
     - 12.23 dB
     - 11.73 dB
     - 13.38 dB

The figures are the magnitude SNR of the X samples in ``SUP_TRACK``. At
4 samples per symbol the run without the filter made 3 wrong decisions of
6,012 and the run with it none of 6,179. Near the BER 10^-3 point (Es/N0
7.7 dB, 2.88 samples per symbol) the BPSK decision SNR at the nsy_cpe
output rose from 5.69 dB to 6.70 dB and the wrong decisions fell from 40 of
5,780 to 12 of 5,974. The floating-point receiver of ``make accept``
(``dv/accept/nsy_float_rx.py``) applies an RRC filter ahead of its Gardner
interpolator, so its resampling folds no noise, and this is the stage at
which the bit-accurate chain departed from it. That comparison was made
from the stage figures above and the receiver's text, not sample by sample
on the same channel samples. The passband droop is a smooth
tilt that the equalizer removes with the rest of the channel response.
20.8 dB of rejection leaves under 1 % of the folded noise, less than
0.04 dB of SNR at 4 samples per symbol. The table is
generated with its RTL package ``rtl/nsy_tr_aaf_pkg.sv`` by
``dv/scripts/gen_tr_aaf.py``, which also prints these figures
(``--report``).

Because the filter looks four samples ahead, filtered beat b (samples 16b to
16b+15) needs input beat b+1. Input beats b+1 and b and the last four samples
of input beat b-1 are held in registers, and filtered beat b is formed from
them in one step on the clock that accepts input beat b+2, which is when it
enters the timing loop. Filtered beat b keeps the tag, index, marker
and fade bit of input beat b. The first two input beats after reset or flush
complete no filtered beat.

The filter lies ahead of the interpolators and outside the timing loop. The
NCO places its outputs on the filtered samples, and the loop is closed on
them, so its latency stays at 20 beats. The filter adds two input beats to
the path from the nsy_tr input to its output and none to any feedback loop.
The samples within four of a faded beat mix faded and unfaded input, which
the fade bit, taken from the beat's own input beat, does not mark.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 20 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - logic
     - 450 MHz clock
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset, active low
   * - ``csr_tr_mode``
     - in
     - ``mode_e``
     - modulation and polarization mode
   * - ``csr_tr_cfg``
     - in
     - ``tr_cfg_t``
     - configuration, see below
   * - ``sup_tr_ctl``
     - in
     - ``tr_ctl_t``
     - flush, gear shift and holdover from nsy_sup
   * - ``sup_tr_fade``
     - in
     - ``fade_t``
     - fade window as converter-beat tags
   * - ``pol_tr_valid``
     - in
     - logic
     - input beat valid
   * - ``pol_tr_beat``
     - in
     - ``smp_beat_t``
     - 16 samples per stream at 2 to 4 samples per symbol
   * - ``tr_eq_valid``
     - out
     - logic
     - output beat valid, one clock after an input valid at most
   * - ``tr_eq_beat``
     - out
     - ``t2_beat_t``
     - 16 T/2 samples per stream, sample 0 on a symbol centre
   * - ``tr_sup_sts``
     - out
     - ``tr_sts_t``
     - status, see below

Configuration and control
-------------------------

.. list-table:: ``tr_cfg_t``
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``step_nominal``
     - 32
     - nominal NCO step per input sample, round(2^32 / sps), where sps is the
       nominal number of input samples per symbol (2 to 4), which also
       selects the anti-alias filter band
   * - ``step_recip``
     - 19
     - round(2^48 / ``step_nominal``), computed by software
   * - ``kp_acq``, ``ki_acq``
     - 5 each
     - proportional and integral shifts while ``track`` is low
   * - ``kp_trk``, ``ki_trk``
     - 5 each
     - proportional and integral shifts while ``track`` is high
   * - ``lw_shift``
     - 5
     - log2 of the long-window length in input beats, 10 to 20 (other values
       act as the nearer limit)

.. list-table:: ``tr_ctl_t``
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``flush``
     - while high, every state word, pipeline valid and counter is held at its
       reset value and input beats are ignored
   * - ``track``
     - moves the loop gains in steps to the tracking gains (gear shift) and
       enables the long window
   * - ``holdover``
     - loads the long-window frequency into the integrator on its rising
       edge, then holds the integrator and zeroes the proportional path

The four gain shifts are tunables. They are sampled with every input beat and
take effect through the gear steps described under `Gear steps`_, so a write
that reaches the port under frame lock is applied from a defined beat. The
other fields are static while the unit runs. Software changes them only while
``flush`` is high or through a retune, which flushes the unit. The unit copies
them into a register every clock, so they must be stable from the clock
before the first beat after reset or flush. The mode is sampled with every
input beat and applies to that beat.

``flush`` is registered at the unit input. A flush therefore acts from the
clock after it reaches the port and ends one clock after it falls there, and
in this chapter the flush of a clock is the registered value. ``track`` and
``holdover`` act in the clock in which they reach the port.

Beats and windows
-----------------

Input beats are numbered in order of acceptance after reset or the end of a
flush, and absolute input sample s is lane s mod 16 of input beat
floor(s / 16). In SP modes (``MODE_SP_BPSK``, ``MODE_SP_QPSK``) all Y samples
of an input beat are replaced by zero, with the mode sampled with that beat.

The timing loop works on filtered beats. From here on, beat b is filtered
beat b, and it is accepted on the clock that accepts input beat b+2. "Sampled
with beat b" means the value of an input on that clock. Sample s below is
filtered sample v[s]. At acceptance, each beat gets a fade flag

  fin(b) = ``side.fade`` or tag_in_fade(``sup_tr_fade``, ``side.tag``)

with the side fields of input beat b and ``sup_tr_fade`` sampled with
beat b. ``sup_tr_fade`` is registered at the unit input, so the window sampled
with beat b is the one that was on the port in the clock before.

Window w (w >= 0) consists of filtered beats w and w+1, 32 filtered samples
indexed 0 to 31 (beat w lanes 0 to 15, then beat w+1 lanes 0 to 15). It is
complete when filtered beat w+1 is accepted, on the clock of input beat
w+3. Window w owns the T/2 outputs whose position lies in
absolute samples [16w+1, 16w+17). The cubic interpolator needs one sample
before and two after the base sample, so every output of window w is computed
from window w alone.

NCO and loop filter
-------------------

The NCO phase Θ is unsigned 32 bits and counts symbols, 2^32 being one symbol.
A T/2 output occurs wherever the phase, advancing at the rate of the input
samples, crosses a multiple of 2^31. A crossing of a multiple of 2^32 is a
symbol centre and a crossing of an odd multiple of 2^31 is a transition sample.
Θ_w is the phase at window sample 1 (absolute sample 16w+1).

The loop state is the integrator I (26-bit signed, in units of the NCO step)
and the advance A (unsigned, 36 bits, NCO units per window). For every b >= 0,
with E_j = 0 and hold(j) = 0 for j < 0:

.. code-block:: text

   g(b)   = (kp(b), ki(b)), the gear of beat b (see Gear steps)
   hold(b)= holdover sampled with beat b
   dI(b)  = rshift(E[b-20] * 2^16, ki)
   P(b)   = hold(b-1) ? 0 : sat(rshift(E[b-20] * 2^16, kp), 30)

   I(b) = load(b)                  if hold(b-1) and not hold(b-2) and a long
                                   result is usable at beat b
        = I(b-1)                   else if hold(b-1)
        = sat(I(b-1) + dI(b), 26)  otherwise
   I(-1) = 0

   A(b)   = clamp(16*step_nominal + 16*I(b) + P(b), 0, 17 * 2^31)
   Θ(0)   = 0
   Θ(b+1) = (Θ(b) + A(b)) mod 2^32

rshift(x, k) is the project rounding, (x + 2^(k-1)) >> k with an arithmetic
shift for k >= 1, and x for k = 0. sat(x, n) saturates symmetrically to
±(2^(n-1) - 1). clamp limits to the closed range. The products E * 2^16 need 43
bits and A is formed exactly in at least 38 signed bits before the clamp.
load(b) is defined under holdover below. The NCO recurrence is one 32-bit add
per input beat.

E_w is the Gardner error of window w, so the loop latency is 20 beats: the
error of window w changes A(w+20) and hence Θ(w+21). The gear of A(b) is
formed from the gains and ``track`` sampled with beat b-1, and ``holdover`` is
sampled with beats b-1 and b-2. The per-sample step in use is step(b) =
step_nominal + I(b).

Gear steps
^^^^^^^^^^

The gear is a pair of shifts (kp(b), ki(b)) held with a dwell count c(b). In
acquisition it equals the acquisition shifts. When ``track`` rises, the loop
stays one dwell at the acquisition gear, then kp moves one and ki two toward
their tracking values, and every further step follows after a dwell at the
current ki. After reset or flush kp(0) = ki(0) = c(0) = 0, which no error
reaches. For every b >= 1, with the four shifts, ``track`` and ``holdover``
sampled with beat b-1:

.. code-block:: text

   dwell  = 2^max(((ki(b-1) + 1) >> 1) - 2, 0)
   if not track:
     kp(b) = kp_acq; ki(b) = ki_acq; c(b) = 0
   else if c(b-1) == dwell:
     kp(b) = toward(kp(b-1), kp_trk, 1)
     ki(b) = toward(ki(b-1), ki_trk, 2)
     c(b)  = (kp(b), ki(b)) == (kp_trk, ki_trk) ? 0 : 1
   else:
     kp(b) = kp(b-1); ki(b) = ki(b-1)
     c(b)  = 0          if (kp(b-1), ki(b-1)) == (kp_trk, ki_trk)
           = c(b-1)     else if holdover or window b-20 was faded
           = c(b-1) + 1 otherwise

toward(x, t, d) is min(x + d, t) when x < t, max(x - d, t) when x > t and x
otherwise. The dwell exponent is formed in 6 bits and c in 15 bits, so the
longest dwell is 2^14 beats (ki 31). The dwell is about four time constants
of the loop at that gear at 2 samples per symbol, and it waits while the loop
is open (holdover or a faded error).

With the reset shifts the gear goes through (10, 23) and (11, 25) and reaches
(12, 27) after dwells of 512, 1,024 and 2,048 beats, 3,584 beats after the
rise of ``track``. That is 28,672 symbols at 2 samples per symbol, 19,911 at
2.88 and 14,336 at 4. Frames are delivered during the steps, and nsy_sup does
not wait for them. Moving kp by one and ki by two keeps the damping while
both shifts still have steps to go, which holds for tracking shifts with kp -
ki / 2 equal to that of the acquisition shifts, as with the reset values.

The steps are needed because ``track`` rises on the timing flag of nsy_sup,
which judges the detector level only. At that point the integrator still
carries the frequency kick of the phase pull-in, up to (h / g) × 0.5 symbol
per beat. With a direct change to the tracking gear about 250 ppm of it was
left on the nsy_tr output beats of ``make test-top-stamp-d64-narrow``
(28.125 MBaud, D = 64), and the tracking loop then moved the sampling instant
by most of a symbol before it caught up. The first dwell at the acquisition
gear lets that kick decay at the widest bandwidth.

A tracking shift written under lock is taken one dwell after the first beat
that samples it, toward wider or narrower gains alike. The acquisition shifts
apply from the beat after they are sampled while ``track`` is low, so a write
under lock changes nothing until the next flush.

Output positions
----------------

For window w with phase Θ = Θ(w) and advance A = A(w):

.. code-block:: text

   eta  = (2^31 - (Θ mod 2^31)) mod 2^31      distance to the first crossing
   n    = A > eta ? min(17, ((A - eta - 1) >> 31) + 1) : 0
   c0   = bit 31 of ((Θ + eta) mod 2^32) == 0  output 0 is a symbol centre
   etah = eta >> 13                           18 bits
   Q    = etah * step_recip                   37 bits
   p[k] = min(((Q >> 18) + k * step_recip) >> 1, 2^20 - 1)   k = 0..16
   base[k] = p[k] >> 16                       0..15
   mu[k]   = p[k] mod 2^16

Output k of the window exists for k < n. It is a symbol centre when c0 is set
and k is even or c0 is clear and k is odd. Its position is window sample
base[k] + 1 plus mu[k] / 2^16 samples, that is, absolute sample
16w + 1 + base[k] plus the fraction. Output order is stream order: all outputs
of window w precede those of window w+1, and k increases within a window.

The count n is exact in phase arithmetic, so the stream never loses or repeats
a crossing between windows. The positions use ``step_recip``, the reciprocal
of the nominal step rather than of step(b), which moves an output by at most
17 × abs(step(b) / step_nominal - 1) samples (about 0.0034 samples at 200 ppm).
The clamp keeps such an output inside its window with mu = 2^16 - 1.

Interpolator
------------

Every output and stream and rail (re, im) uses the window samples
x_m = s[base + 0], x_0 = s[base + 1], x_1 = s[base + 2], x_2 = s[base + 3] (10-bit
signed) and mu (16-bit unsigned) in a Farrow form of the cubic Lagrange
interpolator:

.. code-block:: text

   d3 = -x_m + 3*x_0 - 3*x_1 + x_2
   d2 = 3*x_m - 6*x_0 + 3*x_1
   d1 = -2*x_m - 3*x_0 + 6*x_1 - x_2
   h3 = rshift(d3 * mu, 16)
   h2 = rshift((d2 + h3) * mu, 16)
   h1 = rshift((d1 + h2) * mu, 16)
   y  = sat(x_0 + rshift(h1 * 10923, 16), 10)

10923 is round(2^16 / 6). A cubic polynomial input is reproduced within one
LSB before saturation.

Timing error detector
---------------------

Let u[k] be the interpolated outputs of window w (both streams), and let u[-1]
and u[-2] be the last and second-to-last outputs of the stream before window w,
taken over every earlier window (zero after reset or flush). For every k < n
where u[k] is a symbol centre, and for each stream:

.. code-block:: text

   t[k] = (re u[k] - re u[k-2]) * re u[k-1] + (im u[k] - im u[k-2]) * im u[k-1]

E_w is the sum of t[k] over those k and both streams, 27-bit signed. It is
positive when the samples are taken late. E_w is forced to zero when fin(w) or
fin(w+1) is set, so the loop holds on faded beats. The history u[-1], u[-2]
advances over faded windows as usual.

Defaults and stability
^^^^^^^^^^^^^^^^^^^^^^

The detector gain, measured on an RRC (roll-off 0.25) QPSK signal with 128 LSB
RMS per rail, is K_d ≈ 6 × 10^4 per symbol of timing error per symbol and
stream. With N_s symbols per beat, the proportional gain per beat is
g = N_s K_d 2^(-16-kp) (symbols per symbol of error) and the integral gain is
h = N_s K_d 2^(-12-ki).

.. list-table:: default shifts (SP, 2 to 2.9 sps, 128 LSB RMS)
   :header-rows: 1

   * - Gear
     - kp
     - ki
     - g
     - h
     - phase margin at 20 beats
     - gain margin
   * - acquisition
     - 9
     - 21
     - 2^-6
     - 2^-14
     - 57°
     - 13 dB
   * - tracking
     - 12
     - 27
     - 2^-9
     - 2^-20
     - 74°
     - 32 dB

The margins come from the open loop (g + h z / (z - 1)) z^-20 / (z - 1). For 4 sps subtract one from each
shift, for DP modes add one. The intermediate gears (10, 23) and (11, 25) lie
between the two rows in bandwidth and damping. The acquisition gear
pulls in ±100 ppm (a steady-state I of about ±2.1 × 10^5) with a peak phase
excursion of about 0.1 symbol.

Output samples
--------------

Every existing output of window w becomes a slot that carries its X and Y
samples and the following fields.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Value
   * - ``centre``
     - output is a symbol centre
   * - ``didx``, ``tag``
     - of the input beat holding the base sample, beat w+1 if base[k] = 15 and
       beat w otherwise
   * - ``sidx``
     - (base[k] + 1) mod 16
   * - ``mu``
     - mu[k]
   * - ``fade``
     - fin of that input beat
   * - ``marker``
     - set on the first output in stream order whose base sample lies in a
       marked input beat
   * - ``slip``
     - set by the slip gate

Concretely, output k of window w carries the marker when k = 0, base[0] <= 14,
beat w is marked and window w-1 has no output with base 15, or when
base[k] = 15, k is the first such output of the window and beat w+1 is marked.
With 2 to 4 samples per symbol every input beat holds an output, so no marker
is lost.

Slip gate and repacker
----------------------

The gate and the repacker run once per input beat on the slots of one window,
gate on window w at beat w+14 and repacker on the gate's output at beat w+15.
The slots arrive as a list in stream order, lanes 0 to n-1. On the first 14
beats after reset or flush the gate has no window and n = 0, and on the first
15 the repacker receives no slots.

.. code-block:: text

   gate state: armed = 0, remaining = 0, cool = 0,
               phase = 0 (4 bits), pend_slip = 0, pend_marker = 0

   per beat, with full = repacker full flag after the previous beat:
     lo = 0; cnt = 0; start = 0; done = 0
     if remaining > 0:
       cnt = min(remaining, n); remaining -= cnt
       done = remaining == 0
     else if armed:
       lo = (16 - phase) mod 16
       if lo < n:
         cnt = min(16, n - lo); remaining = 16 - cnt; start = 1; armed = 0
         done = remaining == 0
     if not armed and remaining == 0 and not start and not done and not cool
        and full:
       armed = 1
     cool = done
     survivors: lanes [0, lo) then lanes [lo + cnt, n), m = n - cnt
     pend_marker |= OR of the markers of lanes [lo, lo + cnt)
     if done: pend_slip = 1
     if pend_slip and m > lo:
       survivor lo gets slip = 1 and marker |= pend_marker
       pend_slip = 0; pend_marker = 0
     phase = (phase + m) mod 16

A slip drop always starts at a stream position that is a multiple of 16, so
the survivor after the gap is sample 0 of an output beat. Because Θ(0) = 0,
the first output after a flush is a symbol centre at absolute sample 1 with
mu = 0. The stream therefore starts on a centre, and since every slip removes
16 samples, every output beat starts on a centre. ``slip_count`` counts slip
drops when they start.

The repacker holds up to DEPTH = 48 slots and never discards one.

.. code-block:: text

   repacker state: fill = 0, buf[0..47]
   per beat, with the gate's m slots lane[0..m-1]:
     comb[j] = j < fill ? buf[j] : lane[j - fill]      for j < fill + m
     if fill + m >= 16:
       emit an output beat of comb[0..15]
       buf[j] = comb[j + 16]; fill = fill + m - 16
     else:
       buf = comb; fill = fill + m
     full = fill >= 24

fill + m never exceeds 48, because the gate arms at fill 24 and the fill grows
by at most one slot per beat while the repacker emits. Each output beat is
formed as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``x[i]``, ``y[i]``
     - samples of comb[i], i = 0 to 15
   * - ``didx``, ``sidx``, ``mu``, ``tag``
     - of comb[0]
   * - ``slip``
     - slip of comb[0], the only slot that can carry one
   * - ``marker``
     - OR of marker over comb[0..15]
   * - ``fade``
     - OR of fade over comb[0..15], or tag_in_fade(``sup_tr_fade``, tag of
       comb[0]) with the fade sampled with the emitting beat
   * - ``erase``
     - zero

An output beat emitted by the repacker step at beat x leaves with
``tr_eq_valid`` high on the clock after beat x is accepted.

Capacity limit
^^^^^^^^^^^^^^

The chain takes one 8-symbol beat per clock. Above 16 T/2 outputs per input
beat on average, which happens only at D = 1 above 3.6 GBaud as seen by the
receiver clock, the fill grows and the gate discards 16 samples whenever the
repacker reaches 24 slots. At 3.6 GBaud with +50 ppm this is one slip in about
20,000 beats, or 5 × 10^-5 of the symbols. The decimation must be chosen so
that the nominal rate is above 2 × (1 + 10^-4) samples per symbol at every D
above 1, taking 4 sps rather than 2 at an exact band edge, so that slips occur
only at the top rate. When the frame is locked a slip must not start inside
the preamble. nsy_tr has no frame position, so nsy_fsy computes it and raises
``fsy_tr_defer`` while the beat that nsy_tr emits lies in a zone around the
preamble (the nsy_fsy chapter gives the zone).

The gate keeps a copy ``fill_c`` of the repacker fill, updated on every beat
from the gate's survivors of the previous beat exactly as the repacker
updates ``fill``, so ``full`` equals ``fill_c >= 24``. In the armed branch of
the gate a drop starts only when ``lo < n`` and not
(``fsy_tr_defer`` and ``fill_c <= 28``), with ``fsy_tr_defer`` as it is in the
cycle of the gate's beat. While the flag is high, ``armed`` stays set and the
drop waits. The fill grows by at most one slot per beat, so a drop that was
deferred starts at ``fill_c`` of at most 30 and ``fill + m`` stays within 47,
and the repacker still loses nothing. At 3.6 GBaud and +50 ppm the fill
grows by one slot in about 1,250 beats, so the 32-beat zone is always left
before the bound is reached. A faster fill overrides the deferral, and the
drop then lands in the zone as before. The deferral is checked by ``make
test-gate-defer``, whose cases the nsy_fsy chapter lists.

Long-window frequency and holdover
----------------------------------

A long window is 2^lw_shift consecutive qualifying advances. A(b) qualifies
when ``track`` was high and ``holdover`` low sampled with beat b-1, and window
b-20 was not faded. Accumulation is done at beat b+2:

.. code-block:: text

   state: S = 2^(lw_shift+3), count = 0, R0, R1 (value, end tag, valid)
   if A(b) does not qualify: S = 2^(lw_shift+3); count = 0
   else:
     S = S + A(b); count += 1
     if count == 2^lw_shift:
       result = (S >> (lw_shift + 4)) mod 2^32, end tag = tag of beat b-19
       S = 2^(lw_shift+3); count = 0

The preset of S rounds the mean. A result completed at beat b+2 moves into R1
(the old R1 moving into R0) at beat b+3 and is usable for I(b') with b' >= b+4.
The end tag is the tag of the newest input beat whose error reached A(b).

A result is usable at beat b' when it is valid and not (``fade.active`` and
tag_after(end tag, ``fade.onset``)), with the fade sampled with beat b'.
load(b') is sat(R - step_nominal, 26) for the newest usable result R, R1 before
R0. If neither is usable, I is held without a load. While holdover is high, P
is zero and I is held, so the NCO runs on step_nominal + I.

Holdover depends only on ``holdover``. The fade bits depend on
tag_after, which orders tags within 32,768 converter beats, so a longer fade
is no longer flagged by tag once its onset is that far behind.

The window length is chosen so that it spans at least 2^17 symbols, that is
the smallest lw_shift with 2^lw_shift × 16 / sps >= 2^17 (14 at 2 sps, 15 at
2.88 and 4 sps). The result resolution is 2^-32 symbol per sample, far below
the 0.5 ppm that holds the drift under a quarter symbol over a 200 µs fade at
2.5 GBaud. Its error is dominated by the timing jitter at the two ends of the
window divided by the window length.

Status
------

.. list-table:: ``tr_sts_t``
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``step``
     - 32
     - step(b-1) = step_nominal + I(b-1) after beat b, the step of the
       newest registered advance A(b-1)
   * - ``step_long``
     - 32
     - value of R1
   * - ``step_long_valid``
     - 1
     - R1 valid
   * - ``ted_power``
     - 16
     - mean absolute detector output, see below
   * - ``slip``
     - 1
     - high with the output beat that carries ``slip``
   * - ``slip_count``
     - 32
     - slip drops since reset or flush, wrapping
   * - ``full``
     - 1
     - repacker fill at or above 24

``ted_power`` is updated with every window that is not faded, at the beat
where E_w enters the loop filter: v = min(abs(E_w) >> 10, 65535), then
ted_power = ted_power + rshift(v - ted_power, 4). Status fields are registered
and valid from the clock after the beat that sets them.

Pipeline and latency
--------------------

.. list-table:: processing of window w
   :header-rows: 1
   :widths: 18 82

   * - Beat
     - Step
   * - w+1
     - window complete, Θ(w) and A(w) registered
   * - w+2
     - eta, n, c0
   * - w+3
     - Q
   * - w+4
     - p[k]
   * - w+5
     - tap select
   * - w+6 to w+13
     - interpolator, eight stages
   * - w+14
     - slip gate, detector differences and history
   * - w+15
     - repacker and output register
   * - w+15 to w+18
     - detector products and sum, E_w
   * - w+19
     - gains, ted_power
   * - w+20
     - integrator I(w+20)
   * - w+21
     - advance A(w+20)

The beats of the table are filtered beats, so step w+1 takes place on the
clock of input beat w+3, after the filter steps on input beats w+2 and w+3.
Every register advances only on an input beat, so the latencies are counted
in input beats at every decimation. Each submodule (interpolator, positions,
detector, loop filter, long window, slip gate and the repacker with its full
88-bit slots) was synthesized alone with Yosys and the ABC speed script on the
ASAP7 RVT cells at the slow corner and timed with OpenSTA before placement at
2,222 ps. The worst register-to-register slack was 759 ps (detector). The
logic of nsy_tr itself, timed with the submodules removed and 30 % of the
period as input and output delay, had 1,084 ps slack (output beat). That run
dropped the tap select, which only feeds the interpolators, so the tap select
and the placed design have not been timed. The gear steps of the loop filter
were added after these runs and have not been synthesized. Their path runs
from ``track``, ``holdover`` and the gain shifts through the step and dwell
compare into the two error shifters in one beat. A T/2 sample leaves at the earliest with the
repacker step at beat w+15, 14 beats after the newest input beat it depends
on, and later by the beats it waits in the repacker (at most two). Counted
from the input, that is 16 input beats after the newest input beat it
depends on. The Gardner loop latency is 20 beats. The anti-alias filter was
synthesized and timed alone before placement, with the port budget on its own
ports (implementation chapter).

Verification
------------

The unit testbench in dv/tr (``make test-tr``) drives nsy_tr through a thin
wrapper with Verilator, assertions on, and computes its expected values
independently of the design. Open-loop cases run with ``holdover`` high and no
long result, so the NCO advances by 16 × step_nominal per beat and output m
lies exactly at absolute sample 1 + m × 2^31 / step_nominal. The NCO wraps at
every symbol, four to eight times per beat, in every case.
Every expected sample is computed from the input filtered by the testbench's
own copy of the table under `Anti-alias filter`_.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Stimulus and check
   * - positions
     - tones at 2 sps (valid every clock), 2.88 sps (every second clock) and
       4 sps (every fourth clock), DP. Every output sample is compared with a
       direct Lagrange evaluation at the exact crossing time within 2 LSB, and
       the didx, sidx and mu of symbol 0 of every beat with the exact crossing
       within 4 LSB of mu. Symbol 0 must be a centre, didx must match the tag
       and beats must follow without gaps.
   * - ppm
     - as positions at 2 and 4 sps with step_nominal 100 ppm above and below
   * - filter
     - random samples up to full scale at exactly 4 sps (band 3), where every
       output lies on a filtered sample with mu = 0 and must equal v[s]
       exactly, saturation included, and positions at 3.3 sps (band 2)
   * - seventeen
     - 2 sps at -100 ppm over 2,000 beats, which has 17-output windows and
       two crossings inside one input sample interval
   * - poly
     - one cubic per 128 samples at 2.5 sps (filter band 0), outputs away from the seams
       within 1 LSB of the exact Lagrange value and within 2 LSB of the
       polynomial
   * - slip
     - a counting pattern at 17 × 2^27 (1.88 sps), where every window yields
       17 outputs. Every sample is checked in order as above, each slipped
       beat must follow its predecessor by exactly 32 samples, and the slip
       rate, ``slip_count`` and the ``slip`` status pulses must agree.
   * - sideband
     - markers on seven input beats and input fade bits on six, at 2.88 sps.
       The marker must appear exactly on the output beats holding the first
       output based in a marked beat, and ``fade`` exactly on the output beats
       holding an output based in a faded beat.
   * - flush
     - a flush after 77 beats, after which the output equals that of a fresh
       run
   * - loop
     - closed loop on noise-free RRC (roll-off 0.25) QPSK, 3,000 beats in
       acquisition and 4,000 in tracking, past the last gear step, at 2.88
       sps with ±100 ppm, 2 sps with +100 ppm, 4 sps with -100 ppm (shifts
       one lower) and DP at 2.88 sps with +100 ppm (shifts one higher). The mean step over the next
       1,000 beats must be within 2 ppm of the true rate and 99.5 % of the
       centre samples must exceed 60 LSB. A run at 2 sps with -100 ppm tracks
       for 12,000 beats, above the chain capacity, and must slip at least once
       with the centres still open afterwards.
   * - holdover
     - lock at 2.88 sps and +50 ppm with lw_shift 15 (2^15 beats, 182,000
       symbols). The long result must be within 0.5 ppm of the true rate. A
       fade by tag and then holdover load it into the integrator exactly, every
       output beat from the onset tag on carries ``fade`` and the step holds
       through a 500,000-symbol fade of zero input (200 µs at 2.5 GBaud). The
       symbol 0 timing of the last beats must be within a quarter symbol of
       the transmitted grid, relative to the offset before the fade.
   * - history
     - two fades whose onset lies 10 beats after and 10 beats before the end
       tag of the newest long result, which must load the newest and the
       previous result respectively
   * - latency
     - zero input followed by tones from input beat B. Window B-1 and the
       first move after beat B+20 are counted in filtered beats, so the step
       must first move on the clock of input beat B+22 (or B+23 when window
       B-1 gives a zero error).
   * - gear
     - closed loop at 2.88 sps and +100 ppm through 1,000 input beats of
       acquisition, 13,000 of tracking, writes of the tracking shifts to
       (13, 28) and then ki to 26 under lock, 4,200 beats apart, and a fall
       and rise of ``track``. The testbench reads the detector output at the loop filter
       and rebuilds the gear and the integrator from this chapter from the first loop beat on. The
       reported step must equal step_nominal + I(b-1) after every beat b,
       and exactly seven gear steps must occur while ``track`` is high.

The bound checker (dv/checkers/nsy_tr_chk.sv) asserts in every case that the
repacker output equals a shadow queue of its input slots, that the position
(tag, sidx, mu) rises strictly from sample to sample through and across output
beats, which makes every slot distinct, so no slot is lost, duplicated or
reordered, that the fill equals
the queue length and never exceeds 48, that only sample 0 of a beat carries
``slip``, that sample 0 is a centre, that each slip drop removes exactly 16
slots, that positions rise within a window and n <= 17 wherever the
positions are live (the counts ahead of them have no reset), that
A <= 17 × 2^31, that ``tr_eq_valid`` follows an input valid, that the dwell count never
exceeds the dwell of its gear and that the gear holds while the count is
above 1.

``make test-tr-random-state`` runs every case again from random initial
state (``+verilator+rand+reset+2``, seeds 1, 3 and 5), with the bound checker
on. The testbench hands the arguments to the context of every harness and
ties ``fsy_tr_defer`` low, so no initial value reaches a result.

``make formal-tr`` proves the repacker at four lanes (12 slots) with
SymbiYosys by k-induction of depth 8, which is an unbounded proof. Every input
word carries its sequence number, and the proof shows that every output word
equals the next expected number (no loss, duplicate or reorder), that the fill
equals the words held, that a beat is emitted exactly when 16 (here 4) words
are available and that the held words are the next ones in order. The
environment assumes at most five words per beat and no overflow, which the
slip gate guarantees. A second run checks that guarantee: the slip gate and
the repacker together, at four lanes with any count of up to five outputs per
beat, never offer the repacker more than its 12 slots. That check is a bounded
model check of 40 beats from reset (the largest reachable fill, 8, is reached
within 8 beats); k-induction did not close without further invariants.
