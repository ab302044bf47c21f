nsy_cpe
=======

nsy_cpe removes the carrier phase left after nsy_cfe. For each stream a
Viterbi-Viterbi estimator raises every symbol to the M-th power (M = 2 for
BPSK, M = 4 for QPSK) and sums a window of N symbols centred on the symbol,
where N is programmable from 8 to 128. The window sums come from running prefix
sums formed once per beat, so no serial loop over symbols exists. The angle of
each sum, divided by M, is unwrapped by multiples of 2π/M, and each symbol is
derotated by its own estimate. A final stage resolves the M-fold ambiguity
from the preamble quadrant handed over by nsy_fsy and from the pilot reports
of nsy_fsy, corrects cycle slips from the pilots, and marks symbols
unresolved until the phase is known. A causal estimate over the newest
symbols is sent to nsy_eq.

Both streams are processed alike. In SP modes stream Y carries zeros, and only
stream X contributes to the slip status. In DP modes every state of a stream
follows its polarization when nsy_eq exchanges its output streams, because
the exchange is undone at the input of this unit and applied again at its
output on the same beat.

Ports
-----

====================  =========  ======================  ================================================
Port                  Direction  Type                    Meaning
====================  =========  ======================  ================================================
``clk``               in         logic                   450 MHz clock
``rst_n``             in         logic                   asynchronous reset, active low
``csr_cpe_mode``      in         ``mode_e``              SP/DP BPSK/QPSK mode
``csr_cpe_cfg``       in         ``cpe_cfg_t``           window length, pilot settings
``sup_cpe_ctl``       in         ``cpe_ctl_t``           flush
``sup_cpe_fade``      in         ``fade_t``              fade window as converter-beat tags
``cfe_cpe_valid``     in         logic                   input beat valid
``cfe_cpe_beat``      in         ``sym_beat_t``          8 symbols per stream
``cfe_cpe_exchange``  in         logic                   stream exchange mark of the input beat
``cfe_cpe_reload``    in         logic                   Y row reload mark of the input beat
``fsy_cpe_amb``       in         ``fsy_cpe_amb_t``       ambiguity hand-over from nsy_fsy
``fsy_cpe_timing``    in         ``fsy_cpe_timing_t``    frame position of the beat in the final stage
``fsy_cpe_ref``       in         ``fsy_cpe_ref_t``       pilot reports
``cpe_fsy_valid``     out        logic                   output beat valid
``cpe_fsy_beat``      out        ``sym_beat_t``          8 derotated symbols per stream
``cpe_fsy_exchange``  out        logic                   stream exchange mark of the output beat
``cpe_fsy_reload``    out        logic                   Y row reload mark of the output beat
``cpe_eq_phase``      out        ``cpe_eq_phase_t``      causal phase estimate per stream
``cpe_sup_sts``       out        ``cpe_sts_t``           estimator magnitude, slip, resolution
====================  =========  ======================  ================================================

Fields
------

==================================  =====  ==========================================================
Field                               Width  Meaning
==================================  =====  ==========================================================
``cpe_cfg_t.win_len``               8      window length N = min(max(win_len, 8), 128) symbols,
                                           sampled with every accepted beat
``cpe_cfg_t.pilots_on``             1      pilot reports are taken only while set
``cpe_cfg_t.pilot_spacing``         13     not used, nsy_fsy places the pilots
``cpe_ctl_t.flush``                 1      clear datapath and estimator state while asserted
``cpe_sts_t.vv_mag``                16     window magnitude of output stream X, symbol 0 of the output beat
``cpe_sts_t.slip``                  1      the output beat carries the slip flag
``cpe_sts_t.resolved``              1      the output beat is resolved
``cpe_sts_t.slip_count``            16     beats flagged as a slip since the flush, wraps
``cpe_eq_phase_t.valid``            1      a new causal estimate
``cpe_eq_phase_t.phase``            2x16   causal estimate per stream, 2^16 = 2π
``fsy_cpe_amb_t.valid``             1      hand-over pulse (driven by nsy_fsy)
``fsy_cpe_amb_t.quadrant``          2x2    rotation per stream in units of π/2 (driven by nsy_fsy)
``fsy_cpe_timing_t``                51     locked, frame number, position (driven by nsy_fsy)
``fsy_cpe_ref_t.pilot``             1      a pilot report (driven by nsy_fsy)
``fsy_cpe_ref_t.map``               1      not used, the exchange mark gives the boundary
``fsy_cpe_ref_t.realign``           1      nsy_fsy stepped its position after a pilot check
``fsy_cpe_ref_t.prod[s].present``   1      stream s has a pilot in the reported beat
``fsy_cpe_ref_t.prod[s].re, im``    2x11   pilot times conjugate reference, stream s
==================================  =====  ==========================================================

``sup_cpe_ctl.flush`` is registered at the unit input. A flush therefore acts
from the clock after it reaches the port and ends one clock after it falls
there, and in this chapter the flush of a clock is the registered value. The
slip count of the status is the exception described under `Status`_.

Number formats
--------------

Values are two's complement unless marked unsigned. ``>>``, ``rnd(v, k)``,
``sat(v, W)`` and ``wrapB(v)`` are as defined in the nsy_cfe chapter: floor
shift, round half up, symmetric saturation, and reduction modulo 2^B into
[-2^(B-1), 2^(B-1)).

=======================  ===================  =================================================
Quantity                 Format               Notes
=======================  ===================  =================================================
input symbol             10 bits per rail     -512 is accepted
output symbol            10 bits per rail     saturated to ±511
power w                  16 bits per rail     nominal modulus 4,096 for input modulus 256
prefix sum P             23 bits per rail     wraps, differences are exact
window sum S             23 bits per rail     exact, each rail below 2^22 in magnitude
CORDIC angle             16 bits              2^16 = 2π
estimate θ               16 bits              in [-2^15/M, 2^15/M]
unwrapped phase φ        16 bits unsigned     wraps, 2^16 = 2π
derotator phase          10 bits unsigned     2^10 = 2π
sine table               12 bits              amplitude 2047
=======================  ===================  =================================================

Beats
-----

A beat is accepted in a clock cycle in which ``cfe_cpe_valid`` is asserted and
``sup_cpe_ctl.flush`` is low. Accepted beats are numbered n = 0, 1, 2, ... from
the first accepted beat after the last flush or reset, and every register
advances only on accepted beats. Symbol k of beat n has symbol index
m = 8n + k. The fade flag of beat n is
``side.fade | tag_in_fade(sup_cpe_fade, side.tag)``, evaluated with
``sup_cpe_fade`` as it is in the cycle beat n is accepted.

Stream exchange
---------------

The unit works on two lanes. Each accepted beat n has a crossing bit c[n],
with c[n] = c[n - 1] XOR e[n], where e[n] is ``cfe_cpe_exchange`` as it is in
the cycle beat n is accepted and c[-1] = 0. Lane 0 of beat n holds input
stream X when c[n] = 0 and input stream Y when c[n] = 1, and lane 1 holds
the other stream. In SP modes e is taken as zero, so c stays 0. Every
per-stream quantity of the following sections (w, P, S, θ, φ, the slip flag
of a stream, q, the pilot windows and the decisions) belongs to a lane, and
"stream s" there means lane s.

nsy_eq sets the mark on the first beat whose output streams are exchanged
against the beat before it (the nsy_eq chapter). A lane therefore carries one
polarization across any number of exchanges, and its window sums, unwrap and
rotation run on without a break. The output undoes the crossing, so output
stream t of beat n is lane t XOR c[n]. ``cpe_fsy_exchange`` is high with
output beat n in DP modes when c[n] differs from c[n - 1], so the mark leaves
with the beat it came with. The same mapping is used for the
causal estimate, the status, the hand-over and the pilot reports, as given in
their sections. An exchange changes neither resolved nor anchored, clears no
pilot window and does not count as a slip.

Y row reload
------------

When nsy_eq reloads its Y row after a degenerate convergence, the lane fed
by that row changes polarization, so its phase, unwrap and rotation no longer
describe its symbols. nsy_eq marks the first output beat computed with the
reloaded row, and the mark reaches this unit as ``cfe_cpe_reload`` with its
beat. In DP modes a beat n with the mark is treated in the final stage as a
faded beat is: resolved is cleared, a pending hand-over is discarded, the
pilot windows are cleared and ``since`` becomes 0 (`Ambiguity and
resolution`_ and `Pilot-aided correction`_). Its fade flag, its erase bits as
input and the unwrap are not changed. Both lanes are then erased from output
beat n on until the next hand-over, or until the first pilot report taken 10
or more beats after beat n, which decides alone while the unit is
unresolved. The unit keeps one resolved flag, so the lane that did not
change is erased with the other. In SP modes the mark is ignored.

``cpe_fsy_reload`` is high with output beat n in DP modes when input beat n
carried the mark, so the mark leaves with its beat as the exchange mark does.
nsy_fsy reports no pilot from the marked beat on and hands over at its next
preamble hit whose step comes after the one that tags the marked beat (the
nsy_fsy chapter). A hand-over of an earlier hit that reaches this unit within
9 beats after the mark is discarded (`Ambiguity and resolution`_). After every
reload, whether nsy_sup or the detector of nsy_eq raised it, the streams are
therefore resolved by a hand-over measured after the reload, with pilots on
as with pilots off.

The lane windows span the reload for up to N symbols, so the unwrap of the
reloaded lane can flag a slip on the beats after the mark. Such a flag counts
in ``slip_count`` like any other, and the beats carry no LLRs because they are
unresolved.

A change of ``delay_x`` or ``delay_y`` in nsy_eq repeats or drops up to three
symbols of a stream. The lane takes them like any other symbols, so its
unwrap stays continuous within the phase walk of two symbols and no
realignment is needed.

Estimator
---------

For every symbol z = (a, b) of each stream, the power w is formed exactly as in
nsy_cfe::

  qr = a*a - b*b
  qi = 2*a*b
  BPSK:  w = (rnd(qr, 4), rnd(qi, 4))
  QPSK:  u = (rnd(qr, 7), rnd(qi, 7))
         w = (sat(rnd(ur*ur - ui*ui, 6), 16), sat(rnd(2*ur*ui, 6), 16))

w[m] is taken as zero for m < 0. With h = floor(N/2), the window of symbol m
covers symbols m - h to m + N - 1 - h, and its sum is::

  S[m] = w[m - h] + ... + w[m + N - 1 - h]

computed exactly per component. For even N the window is centred half a symbol
before symbol m. The hardware forms the 23-bit prefix sum P of each stream once
per beat (the within-beat prefix of 8 values added to the sum at the end of the
previous beat) and takes S as the difference of two prefix values read from a
delay line of 32 beats, so the result equals the direct sum.

Window length. ``win_len`` can change while beats flow (the register chapter
applies it at a frame start). ``csr_cpe_cfg`` is registered at the unit
input, and the registered value is sampled in every cycle in which a beat is
accepted, so the length sampled with beat j is the one on the port in the
clock before beat j is accepted. Let N_j be the length sampled with beat j. The centred windows of
the symbols of beat n use N_(n+16). When N_(n+16) differs from N_(n+15), the
prefix values read for beat n belong to two lengths, so S is taken as zero for
every symbol of beat n in both streams, and the unwrap treats beat n as a
faded beat (below). The fade flag, the erase bits and resolved of the beat
are not changed by this, and its vv_mag is 0. From beat n + 1 on every window
has the new length. The unwrap stays continuous because both lengths estimate
the same phase.

Angle. With L the bit length of ``max(ca, ci)``, where ca = Sr if Sr >= 0 and
-Sr - 1 otherwise (ci likewise from Si, and L = 0 when both are zero), and
sh = max(0, L - 15), the CORDIC input is x0 = Sr >> sh, y0 = Si >> sh. The
CORDIC runs in vectoring mode with 16-bit angles:

1. If x0 < 0 then x = -x0, y = -y0, z = 2^15, else x = x0, y = y0, z = 0.
2. For i = 0 to 13, from the values of the previous step: if y >= 0 then
   x += y >> i, y -= x >> i, z += T_i, else x -= y >> i, y += x >> i,
   z -= T_i.
3. The angle is wrap16(z). It is 0 when x0 = y0 = 0.

T_i = floor(2^16 * atan(2^-i) / (2π) + 0.5), which gives T_0 to T_13 = 8192,
4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. No intermediate value
overflows 19 bits.

The estimate of symbol m is θ[m] = (g + 1) >> 1 for BPSK and (g + 2) >> 2
for QPSK, where g is the angle taken as signed for BPSK, and
wrap16(angle + 2^15) for QPSK, because the fourth power of a QPSK point on the
diagonals has angle π.

Unwrapping
----------

Let B = 15 for BPSK and B = 14 for QPSK, so 2^B is the step 2π/M. Per stream,
with θ[-1] = 0 and φ[-1] = 0::

  δ[m] = wrapB(θ[m] - θ[p(m)])           (0 when beat of m is faded)
  φ[m] = (φ[m - 1] + δ[m]) mod 2^16

where p(m) is the last symbol before m that lies in a beat that is not
faded (m - 1 unless the beat of m - 1 is faded, and -1 when there is none).
In this section a beat held for a change of the window length counts as
faded.
A faded beat holds φ, and its θ values are not used. The first symbol after
a fade therefore takes the step from the last estimate before the fade, and
φ stays congruent to θ modulo 2π/M across the fade. The phase walk over the
fade is left as a multiple of 2π/M, which the next hand-over or pilot
decision resolves. The only recurrence is the sum at the end of each beat,
one add per beat, and the within-beat values come from a prefix sum of the
8 δ values.

A slip is flagged for beat n of a stream when the unwrapped phase of symbol 7
moves by π/M or more from the previous beat::

  D = δ[8n] + ... + δ[8n + 7]            (exact)
  slip = |D| >= 2^(B-1)

The first beat that is not faded after a faded beat can be flagged, because
its first step bridges the fade. The flag is kept there so that the unwrapped
phase never moves by π/M or more between beats without one.

The beat's slip flag is that of stream X, ORed with stream Y in DP modes.

Derotation
----------

Each symbol (a, b) is rotated by -φ[m]. The derotator phase is
p = ((φ + 2^5) mod 2^16) >> 6, and c, s and the output follow the nsy_cfe
chapter (same quadrant table and the same 257-entry sine table
S[i] = floor(2047 * sin(π i / 512) + 0.5))::

  a' = sat(rnd(a*c + b*s, 11), 10)
  b' = sat(rnd(b*c - a*s, 11), 10)

Ambiguity and resolution
------------------------

Output beat n carries the rotated symbols of beat n and the sideband of input
beat n, with ``fade`` replaced by the fade flag of beat n and ``erase`` as
given below. It is formed in the cycle beat n + 34 is accepted and emitted
(``cpe_fsy_valid`` high) in the next cycle.

The final stage holds a rotation q (2 bits per stream), a resolved flag and a
pending hand-over, all zero after reset and flush. A hand-over starts in the
first cycle t of a pulse on ``fsy_cpe_amb.valid`` (the bit is high in t and
was low in t - 1), with the quadrants present in t. It applies to the second
beat that nsy_cpe emits in cycle t or later, and to every later beat. The
first of these beats is the one on the output in cycle t when
``cpe_fsy_valid`` is high in t, and otherwise the next beat emitted. The
length of the pulse does not matter, and a new hand-over that starts while one
is pending replaces it.

When output beat n is formed:

- If beat n is faded or carries the reload mark in a DP mode, resolved is
  cleared and a pending hand-over is discarded.
- A hand-over that applies to beat n is also discarded, and acts as if it
  had not been made, when one of the beats n - 9 to n - 1 carried the reload
  mark in a DP mode, because its quadrant was measured on a preamble before
  the reload.
- Otherwise, if the report taken with beat n has ``realign`` set and no
  hand-over applies to beat n, resolved is cleared.
- Otherwise, if a hand-over applies to beat n,
  q[s] = (h[s] + quadrant[s XOR c[n - 16]]) mod 4 for both lanes, where h
  is the rotation used for output beat n - 16 and c[n - 16] its crossing bit
  (both zero when fewer than 16 beats have been formed since the flush), and
  resolved is set. quadrant[u] belongs to input stream u of nsy_fsy, which is
  output stream u of this unit, so lane s takes the quadrant of the output
  stream it formed in beat n - 16.

Beat n then uses the updated q and resolved. The rotation of beat n - 16 is
taken because the quadrant was measured on a preamble that lay in that beat or
around it. A pilot correction applied after the preamble is thereby
superseded and not counted twice. The pilot section below extends this list
with the pilot decisions. Each symbol (a', b') of lane s is rotated by
-q[s]·π/2, and the lanes are then placed on the output streams by c[n]:

=====  ==================
q      output
=====  ==================
0      (a', b')
1      (b', -a')
2      (-a', -b')
3      (-b', a')
=====  ==================

The erase bits of the output beat are the input erase bits ORed with all ones
when resolved is clear. Symbols are therefore unresolved after reset, after a
flush and from every faded beat on, until the next hand-over.

The quadrant is the residual rotation that nsy_fsy measured on the symbols it
received, which already carry the rotation q, so q accumulates. After a flush
q is zero and the first hand-over sets it directly. For BPSK nsy_fsy reports
0 or 2 (the preamble sign).

For a hand-over decided at nsy_fsy step s, beat n - 16 is beat s - 8. It
holds preamble symbols for every preamble hit with W up to 15 and for every
detection in search. nsy_fsy also rotates its own output beats s - 1 to
s + 7 by the quadrant. A pilot correction applied to one of the beats s - 7
to s + 7 would therefore be counted twice on those beats, and nsy_fsy sends
no report that could lead to one (the report zone in the nsy_fsy chapter).

Hand-over with nsy_fsy
----------------------

nsy_fsy finds the preamble only after its last symbol (frame position 63) has
passed nsy_cpe. It holds the beats it receives until its preamble decision,
rotates the held symbols from frame position 64 on by the detected quadrant
itself, and then hands the quadrant over. nsy_fsy raises
``fsy_cpe_amb.valid`` after the edge on which it accepts its input beat s + 6
and holds it until the edge on which it accepts beat s + 7. The beat emitted
in the first cycle of the pulse, or else the next one, is then s + 7, so
nsy_cpe rotates and resolves beat s + 8 and every later beat, and nsy_fsy
rotates its output beats s - 1 to s + 7. No symbol is rotated by both units,
at every rate of valid beats. The same rule applies to a hand-over after a
fade. In the cold-start case with F = 4,096 and P = 4,096 (QPSK), the pilot at
frame position 64 is among the beats held and rotated by nsy_fsy, so the
first frame is not lost.

nsy_cpe resolves only on a hand-over. nsy_fsy therefore makes one at every
detection in search and at the first preamble hit after a fade, with all
quadrants zero when no rotation is needed. A hand-over with zero quadrants
leaves q unchanged and only sets resolved.

The beats that nsy_fsy rotates itself arrive with the unresolved marking in
their erase bits, and nsy_fsy clears it for the symbols it corrects. Erase
bits are zero at the input of nsy_cpe in this chain (nsy_tr emits zero and
nsy_eq and nsy_cfe pass them unchanged), so clearing them loses no earlier
erasure, and faded beats stay marked by their fade bit.

Pilot-aided correction
----------------------

Pilots sit at frame positions 64 + kP with the PRBS of the interface
chapter. nsy_fsy tags them, and for every tagged pilot beat it sends a report
with the product of the received pilot symbol and the conjugate of its
reference, per stream, as seen on the output of this unit. nsy_cpe turns the
reports into quadrant decisions. The same rule serves both cases: while the
stream is unresolved a single report decides, and while it is resolved a
slip is corrected only from the sum of the last four reports, so one noisy
pilot cannot rotate an interval.

Report timing. ``fsy_cpe_ref`` is read in every cycle in which
``cpe_fsy_valid`` is high, and a report read with output beat n - 1 is
*taken with* beat n, the next beat formed. nsy_fsy shows the report of its
input beat b from the edge on which it accepts beat b + 8 to the edge on which
it accepts beat b + 9, so the report of output beat b is taken with beat
n = b + 10.

Product. With σ = +1 for pilot bit 0 and -1 for bit 1, and (a, b) the
symbol of lane i of output beat b, nsy_fsy reports
p = (σ·a, σ·b) for BPSK and p = (σ·(a + b), σ·(b - a)) for QPSK, which is the
symbol times the conjugate of (1 + j)σ. Values are 11 bits, saturated by
nsy_fsy to -1,023 to 1,023. nsy_cpe accepts -1,024 as well, and every
negation in its compensation saturates, so -(-1,024) gives 1,023.

Sector. For a vector v = (vr, vi), sector(v) is, for QPSK, 1 if vi > \|vr\|,
2 if -vr > \|vi\|, 3 if -vi > \|vr\|, and 0 otherwise (ties give 0). For BPSK it
is 2 if vr < 0 and 0 otherwise. A sector d means that the stream is rotated
by d·π/2 too little, and the decision adds d to q.

State. Besides q and resolved, the final stage holds per stream a window of
at most four compensated products and the sector e of its last evaluation, a
flag anchored (set while the unit has been resolved since the last flush),
a decision d per stream with a valid bit, the count since of beats since the
last barrier (saturating at 10), and the rotations and crossing bits used for
the last 16 output beats. The crossing bit of every beat travels with the beat
from the input to the final stage. All of these are zero after reset and
flush, and clearing the windows also sets e to zero.

Every output beat n is formed in this order, after the fade and hand-over
rules above:

1. A faded beat n, one with the reload mark in a DP mode, or one whose
   report has ``realign`` set, also clears the windows.
2. A hand-over applied to beat n also clears the windows.
3. Otherwise, if the decision is valid, q[s] = (q[s] + d[s]) mod 4 for
   each stream, resolved is set, and the windows are cleared.

The decision is then cleared in every case, so it lives for one beat.
since becomes 0 on a faded beat, on a beat with the reload mark in a DP
mode and on a beat whose report has ``realign`` set, and otherwise
min(since + 1, 10). The slip
flag of beat n is set when anchored was set before beat n and q changed on beat n in either
stream, or when the unwrap flags the beat (see Unwrapping). anchored is then
set if resolved is set.

A report taken with beat n is used when ``pilots_on`` is set, beat n is
not faded, since = 10 after the steps of beat n, and the report carries a
pilot for stream X (and for stream Y in DP modes). Lane s takes the product
p of output stream s XOR c[n - 10], the stream it formed in the reported
beat, and compensates it for the rotations applied since then,
p' = p · j^-(q[s] - q_(n-10)[s]), where q is the rotation of beat n and
q_(n-10) the rotation used for beat n - 10. The report is then held for one
beat and dropped if beat n + 1 clears the windows (steps 1 to 3). Otherwise,
with resolved as it was for beat n:

- While resolved was clear, d[s] = sector(p'[s]) for every stream and the
  decision is made valid. It applies to beat n + 2, which resolves the
  streams even when d is zero.
- While resolved was set, p' is appended to the window of each stream, and
  the oldest entry is dropped when the window already holds four. When the
  window holds four entries it is evaluated: the new sector is
  e'[s] = sector(sum of the window). A stream whose e'[s] is nonzero and equal
  to the e[s] of the previous evaluation is confirmed. The decision is made
  valid when a stream is confirmed, with d[s] = e'[s] for confirmed streams
  and 0 for the others, and it applies to beat n + 2. Then e = e'.

A decision is discarded when beat n + 2 is faded or takes a hand-over. The correcting beat n + 2 carries the slip flag when the
stream was anchored and counts in ``slip_count``. No beat is erased by a pilot
correction. The symbols between a slip and its correction keep the wrong
rotation, and the symbols from a fade to the next resolution are erased as
unresolved.

Barriers. A report of a beat before the last faded beat is dropped (since < 10), and so is any report in the first 10 beats after a
flush.

Realign. nsy_fsy sets ``realign`` when its pilot alignment check has moved
the frame position by a symbol after a fade. Until then its pilot tags sat
on data symbols, and the report that resolved the streams after the fade may
have set a wrong rotation. The beat taken with that report therefore returns
to unresolved, and the reports taken with the next 9 beats are dropped
(since becomes 0). The streams are erased until the next hand-over or
the next report that decides while unresolved. A hand-over that applies to
the same beat still resolves. Reports of beats before a hand-over or a pilot correction are kept and
compensated, because the reported symbols carry a known rotation.

Correction delay. The report of beat b is taken with beat b + 10, evaluated
with beat b + 11, and its correction applies to beat b + 12. Without noise a
phase jump of π (BPSK) or of π/2 or π (QPSK) after a resolved interval moves
the sum of four reports out of sector 0 with the third report after the
jump and keeps it in the same sector with the fourth, so the correction
applies with the fourth pilot after the jump at the latest, 12 beats after
its beat. The second report gives a tie (a sum near zero for π, on the
diagonal for π/2) whose sector is left to noise, and confirmation keeps that
sector from acting alone. One wrong pilot among four leaves the sum in
sector 0 for every jump size.

Pilot spacing. At P = 16 a report arrives every second beat (every beat
after a slip drop of nsy_tr) and four pilots span 48 symbols. At P = 4,096 a
frame of F symbols carries floor((F - 65) / 4,096) + 1 pilots, so four pilots
span at least 12,288 symbols and may cross frames. nsy_fsy reports only the
pilots outside its report zone (the last 72 symbols of a frame, and the
pilot at 64 when its beat starts below 56 + W). A preamble hit with a
nonzero quadrant (the nsy_fsy chapter) then usually corrects a slip first,
and the hand-over clears the windows. With pilots off nsy_fsy sends no
report, and the phase is resolved and slips are corrected only by hand-overs:
at every detection, and at every preamble hit with a nonzero quadrant or
after a fade.

``fsy_cpe_timing`` gives the frame position of symbol 0 of the second beat
that nsy_cpe emits in the same cycle or later. It is not used by the final
stage, because nsy_fsy places the pilots itself.

Causal estimate
---------------

``cpe_eq_phase`` carries, per stream, an estimate that uses no symbol after the
end of its window, for the decision-directed update in nsy_eq. With
K = ceil(N/8) beats, with N the length sampled with beat n + 7, the window
of beat n is the 8K symbols of beats n - K + 1
to n (w = 0 before beat 0)::

  Sc[n] = w[8(n - K + 1)] + ... + w[8n + 7]

Its angle is taken with the normalization and CORDIC above and rounded to the
estimate θc exactly as θ. ``phase[t]`` is θc of lane t XOR c[n] mod 2^16,
wrapped to [-π/M, π/M] and not unwrapped, which a decision-directed error
does not need. It therefore follows the output streams of nsy_eq in beat n.
nsy_eq takes the estimate of a row with the map of a later window (the nsy_eq
chapter), so for the windows that follow an exchange within the age of the
estimate a row outside the DD setting is loaded with the estimate of the
other stream. The DD tracker settles from there, and a DD update is held
after every map change, so no lasting error follows.

``cpe_eq_phase.valid`` is asserted in the cycle after beat n + 18 is accepted
and then carries the estimate of beat n. The newest symbol used (symbol 7 of
beat n) is 144 symbols older than symbol 7 of the newest accepted beat, and the
window centre lies a further 4K - 0.5 symbols back.

Status
------

``cpe_sup_sts`` changes with each output beat and describes that beat:
``vv_mag = min(65535, (|Sr| + |Si|) >> 7)`` for symbol 0 of output stream X
(lane c[n]),
``slip`` is the slip flag of the beat, ``slip_count`` counts beats with the
slip flag set since the flush (modulo 2^16, the beat included), and
``resolved`` is the flag used for the beat. All fields are zero after reset
and flush. ``slip_count`` is also cleared in every clock in which
``sup_cpe_ctl.flush`` is high at the port, one clock ahead of the rest of the
unit, because nsy_sup takes the previous slip count as zero after exactly
those clocks (nsy_sup chapter, Statistics). An output beat that leaves in the
clock after the flush reaches the port is therefore not counted.

The slip flag of a beat is set when the unwrap flags it or when a hand-over
or a pilot decision changes q on it while the stream is anchored. The output
phase of a lane, Φ = φ[8n + 7] + q·2^14 (16 bits), therefore moves by less
than π/M from one resolved beat to the next unless the later beat carries the
slip flag. A beat with resolved clear has no defined output phase. The phase
of an output stream can jump on a beat where the lanes change places, and
that beat carries no slip flag, because each lane keeps its polarization.

Control timing
--------------

=====================  =========================================================
Input                  Takes effect
=====================  =========================================================
``csr_cpe_mode``       change only with a flush
``win_len``            centred windows of beat n with the value sampled with beat n+16,
                       causal window of beat n with the value sampled with beat n+7
``pilots_on``          change only with a flush
``pilot_spacing``      no effect
``flush``              every cycle, level, one clock after the port
``sup_cpe_fade``       fade flag of beat n, sampled with beat n
``cfe_cpe_exchange``   crossing bit of beat n, sampled with beat n
``cfe_cpe_reload``     reload mark of beat n, sampled with beat n
``fsy_cpe_amb``        second beat emitted in or after the first cycle of a pulse
``fsy_cpe_timing``     no effect
``fsy_cpe_ref``        read with each output beat, taken with the next beat formed
=====================  =========================================================

While ``flush`` is high no beat is accepted, and the prefix sums, the delay
line fill, θ and φ history, the crossing bits of the pipeline and of the
output history, q, resolved, anchored, the pending hand-over, the pilot
windows, the decision, since, the rotation history, the slip count and the
pipeline valid bits return to zero, and the sampled window lengths take the
current ``win_len``, so no beat after a flush is held for a length change. A
mark presented in a flush cycle is not taken, which agrees with nsy_eq comparing its first beat after a flush with
swap clear. The CSR configuration is not
touched.

Latency
-------

==================================  ==============================================
Path                                Latency
==================================  ==============================================
input beat n to output beat n       34 beats (emitted after beat n+34 is accepted)
causal estimate of beat n           18 beats (after beat n+18 is accepted)
unwrap recurrence                   1 beat
hand-over pulse to output           second beat emitted in or after the first pulse cycle
pilot report of beat b              taken with beat b + 10, applied to beat b + 12
exchange mark of input beat n       output beat n
reload mark of input beat n         output beat n
==================================  ==============================================

The window of symbol m reaches at most 63 symbols ahead, and the symbols wait
9 beats behind the prefix sums, so the latency does not depend on N. Besides the
unwrap recurrence, the pilot reports close a loop through nsy_fsy of 11
beats, from output beat b to the correction on beat b + 12, 12 beats in all.
It has no gain. The reports are compensated for every rotation applied within
those beats,
so the latency causes no double correction. Each pipeline stage
holds at most one 16x16 multiply or two adder levels up to 23 bits. The CORDIC
runs two iterations per stage, and there are 16 CORDICs for the centred
estimates and two for the causal ones. The delay lines of prefix sums and of
symbols use ``nsy_ram_1r1w`` (32 entries).

The M-th power, derotator, CORDIC, unwrap and prefix submodules (the last
with the ASAP7 register-file macros behind ``nsy_ram_1r1w``) were synthesized
alone with the ASAP7 flow at the slow corner, without placement. Their
register-to-register paths, including those through the macros, close at
2.22 ns with at least 0.75 ns of slack. The unit as a whole has not been
synthesized.

Verification
------------

The Y row reload mark is driven by the model comparison ``cmp-cpe`` (cases
``reload_random``, every mode, with exchanges, hand-overs, reports and
flushes) and at the top by ``test-top-dp-degenerate``. The testbench below
ties it low. ``realign`` is set on about one report in a hundred in every
random-report case of ``cmp-cpe``, and ``cpe_fsy_exchange`` and
``cpe_fsy_reload`` are compared with the model on every output beat there.
The testbench below drives neither.

The SystemVerilog testbench in ``dv/cpe`` (run with Verilator and
``--assert``) drives the unit from a fixed-seed generator with valid applied
with gaps, and plays the part of nsy_fsy with one-cycle hand-over pulses whose
quadrant it derives from the true carrier phase. Expected values come from
the transmitted symbols and phases in floating point. Symbols have modulus
256, and the phase error of an output block is the angle of the mean of
out·conj(data) over 64 symbols. The bound checker ``nsy_cpe_chk`` runs in
every case.

=================  ====================================================================
Case               Checks
=================  ====================================================================
fixed_phase        SP-QPSK at 1.2 rad, noise 40 LSB, N = 64: first output after 35
                   beats, beats before the hand-over erased and rotated by 90
                   degrees, resolved from the second beat emitted after the pulse,
                   then every block within 0.05 rad, fewer than 10 symbol errors,
                   no slip
phase_ramp         DP-QPSK, 2·10^-4 cycles per symbol (8 turns over 40,000 symbols),
                   noise 30 LSB: both streams within 0.05 rad per block, fewer than
                   10 symbol errors, no slip
bpsk_phase         SP-BPSK at 2.0 rad, noise 40 LSB, sign hand-over (quadrant 2):
                   within 0.05 rad, fewer than 10 symbol errors
quadrant           quadrants 0 to 3, pulses on a valid beat and in a gap: rotation
                   applied from the second beat emitted after the pulse, resolved
                   from that beat
fade               a faded beat clears resolved and sets all erase bits from that
                   beat on, and carries the fade bit
window             phase step of 0.4 rad without noise, N = 8, 37 and 128: output
                   against the centred estimate computed from its definition, within
                   0.02 rad over 400 symbols around the step
fast_phase         SP-QPSK without noise at 0.02 cycles per symbol, N = 9: every beat
                   flagged as a slip (the phase moves 1.0 rad per beat), the unwrapped
                   phase still follows within 0.05 rad per block
causal             DP-QPSK at 0.3 and -0.6 rad: first estimate after 19 beats, one per
                   beat, within 0.05 rad of the true phase modulo π/2
flush              a flush returns the status and resolved to zero
pilot_jump         SP-BPSK (jump of π), SP-QPSK (jumps of π/2 and π) and DP-QPSK (π/2
                   on stream Y only), resolved by the first report, pilots at P = 16 with
                   reports formed by the testbench from the output symbols as
                   nsy_fsy forms them: the correction applies 12 beats after the beat
                   of the third or of the fourth pilot after the jump, on a beat with
                   the slip flag, the slip count rises by one, and the blocks after it
                   are within 0.05 rad
pilot_noisy        SP-QPSK at P = 16 with one report rotated by π/2 and one by π, and
                   SP-BPSK with two reports rotated by π (five reports apart): no
                   correction, no slip flag
pilot_resolve      SP-QPSK at P = 64, a fade, a jump of π/2 inside the fade, then the
                   first report after the fade resolves the stream with its own
                   quadrant 12 beats after the pilot, erased until then, and the
                   resolving beat carries the slip flag
pilot_spacing      SP-BPSK jump of π with pilots off (no report, no correction,
                   until a hand-over corrects it on a flagged beat), P = 4,096 (one
                   report every 512 beats, corrected after the fourth), and P = 16
                   with pilots_on clear in nsy_cpe (reports ignored)
fade_walk          SP-QPSK at P = 64, a fade of 6 beats that carries noise only, with a
                   phase step of 1 rad inside it: the first report after the fade
                   resolves the stream 12 beats after its pilot, and from there the
                   blocks are within 0.05 rad and fewer than 10 symbols are wrong
laser_noise        SP-QPSK at Es/N0 12 dB (noise 45.5 LSB) with a Wiener phase walk of
                   0.0388 rad per symbol (two 300 kHz lasers at 2.5 GBaud), N = 32,
                   pilots at 64, 5,000 beats: fewer than 40 symbol errors after beat
                   300, no slip, blocks within 0.15 rad
exchange           DP-QPSK with X and Y 1.0 rad apart, noise 30 LSB, N = 128, pilots at
                   P = 64 with reports formed as nsy_fsy forms them: the testbench
                   exchanges the input streams from a beat with the mark, twice, once
                   together with a one-symbol delay of the new stream X. The output
                   streams are exchanged from output beat n of the mark on, stay
                   resolved without an erased symbol, and every block of each output
                   stream is within 0.05 rad of its own carrier. A quarter turn of the
                   stream on lane 1 while it is output X is corrected from its own
                   reports (one slip), and the reports of beats 296 and 696 are taken
                   after the exchange. The causal estimates follow the output streams
                   within 0.1 rad modulo π/2
exchange_handover  DP-QPSK with quadrants 1 and 2 on X and Y, an exchange at beat 200
                   and a hand-over whose preamble beat lies before it and whose first
                   rotated beat after it: both output streams within 0.05 rad, no slip
exchange_flush     a flush with a mark in the pipeline, then DP-QPSK without a mark:
                   the output streams are not exchanged
exchange_close     DP-QPSK, N = 128, pilots at P = 64, a mark on a faded beat and a
                   second mark five beats later: the first report after the fade,
                   from a beat between the marks, resolves both streams, and every
                   later block of both streams is within 0.05 rad
win_change         DP-QPSK, win_len changed without a flush from 32 to 64 before beat
                   300 and to 9 before beat 600: exactly beats 284 and 584 are held,
                   no slip, every block of both streams within 0.05 rad. The beat from
                   which the causal window takes the new length is not checked
=================  ====================================================================

A third testbench (target ``test-cpe-fsy``) runs nsy_cpe and nsy_fsy back to
back on SP-BPSK and SP-QPSK frames of 1,024 symbols with pilots at P = 16 and
with pilots off, valid with gaps. The carrier jumps by π (BPSK) or π/2
(QPSK) inside a four-beat fade that ends 10 to 13 or 30 beats before the end
of the fifth preamble. It requires that no payload symbol leaves nsy_fsy
with a wrong sign unless it is erased, that the last frame is resolved again,
and that the slip is counted once.

The testbench computes the expected beat of every decision from this chapter
(report of beat b applied to beat b + 12) and the expected quadrant from the
true phase it applied, not from the unit.

A second testbench in the same folder (target ``test-carrier``) runs nsy_cfe
and nsy_cpe back to back on SP-QPSK with a carrier offset of 0.03 cycles per
symbol, a random-walk phase noise of 0.01 rad per symbol and Gaussian noise of
30 LSB per rail, with the nsy_cfe gears switched at beat 3,000 and a hand-over
at beat 5,000. From output beat 5,100 on it requires fewer than 10 symbol
errors in about 55,000 symbols and no erased symbol.

Checker assertions:

- ``cpe_fsy_valid`` is only asserted in the cycle after an accepted beat.
- Output symbols lie within ±511.
- The unwrapped phase of symbol 7 of each lane moves by less than π/M
  between consecutive beats unless the slip flag of that lane is set.
  ``make formal-cpe`` proves this for ``nsy_cpe_unwrap`` with any estimates
  and fade flags, for M = 2 and 4.
- At the output, Φ = φ[8n + 7] + q·2^14 of lane 0 (and of lane 1 in DP
  modes) moves by less than π/M between consecutive resolved beats unless the
  later beat carries the slip flag.
- The erase bits of an output beat are all set while resolved is clear.
- The crossing bit of the newest input beat changes only on an accepted beat
  whose mark is set.
- In DP modes, a map boundary shown by nsy_fsy with output beat n - 1 falls
  on a beat n whose crossing bit differs from that of beat n - 1.
