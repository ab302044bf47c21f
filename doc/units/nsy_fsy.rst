nsy_fsy
=======

``nsy_fsy`` finds the preamble in the symbol stream from ``nsy_cpe``, runs a
frame flywheel over frames of any length from 1,024 to 262,144 symbols, and
tags every symbol with its frame number, position and class before passing it
to ``nsy_llr``. It also reports the preamble's phase ambiguity, the pilots and the
stream-map boundary to ``nsy_cpe``, the stream map to ``nsy_eq``, the
preamble zone to the slip gate of ``nsy_tr``, and frame starts to
``nsy_sup``.

The unit is a fixed-latency pipeline of valid-qualified beats. Every register
advances only when ``cpe_fsy_valid`` is high, so all timing below is counted
in input beats. The one exception is the coast through a flush that keeps the
frame count, which runs on the converter beats of ``nsy_ain`` (`Coast
through a kept flush`_). Input beats are numbered ``n = 0, 1, 2, ...`` from the first
beat accepted after reset or after a flush. The global index of lane ``i`` of
beat ``n`` is ``g = 8n + i``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 20 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - logic
     - Clock.
   * - ``rst_n``
     - in
     - logic
     - Asynchronous active-low reset.
   * - ``csr_fsy_mode``
     - in
     - ``mode_e``
     - Modulation and polarization mode.
   * - ``csr_fsy_cfg``
     - in
     - ``fsy_cfg_t``
     - Configuration, see below.
   * - ``sup_fsy_ctl``
     - in
     - ``fsy_ctl_t``
     - Flush and hold.
   * - ``sup_fsy_fade``
     - in
     - ``fade_t``
     - Fade window as converter-beat tags.
   * - ``ain_fsy_valid``
     - in
     - logic
     - A converter beat left ``nsy_ain``, for the coast through a kept flush.
   * - ``cpe_fsy_valid``
     - in
     - logic
     - Input beat valid.
   * - ``cpe_fsy_beat``
     - in
     - ``sym_beat_t``
     - 8 symbols per stream with the symbol sideband.
   * - ``cpe_fsy_exchange``
     - in
     - logic
     - Stream exchange mark of the input beat, DP modes only.
   * - ``cpe_fsy_reload``
     - in
     - logic
     - Y row reload mark of the input beat, DP modes only.
   * - ``fsy_llr_valid``
     - out
     - logic
     - Output beat valid, high for one cycle per beat.
   * - ``fsy_llr_beat``
     - out
     - ``frm_beat_t``
     - Framed beat.
   * - ``fsy_cpe_amb``
     - out
     - ``fsy_cpe_amb_t``
     - Quadrant hand-over to ``nsy_cpe``.
   * - ``fsy_cpe_timing``
     - out
     - ``fsy_cpe_timing_t``
     - Frame timing for the final stage of ``nsy_cpe``.
   * - ``fsy_cpe_ref``
     - out
     - ``fsy_cpe_ref_t``
     - Pilot reports and stream-map boundary to ``nsy_cpe``.
   * - ``fsy_tr_defer``
     - out
     - logic
     - Preamble zone ahead, the slip gate of ``nsy_tr`` defers a drop.
   * - ``fsy_eq_map``
     - out
     - ``eq_map_t``
     - Stream map request to ``nsy_eq``.
   * - ``fsy_sup_sts``
     - out
     - ``fsy_sts_t``
     - Status and frame-start events.

Configuration and control
-------------------------

The configuration fields and the coast fields of ``sup_fsy_ctl``
(``coast_rate`` and ``coast_shift``) are registered at the unit input and
used from the clock after they reach the port, on every beat. Software
changes the configuration only while ``sup_fsy_ctl.flush`` is held, and
``nsy_sup`` changes the coast fields only in clocks in which it holds the
flush, and it holds them through a restart that keeps the count, so the free
coast sees one ``coast_rate``. The model treats both as constant between
flushes. ``coast_shift``
is used first with the sixth beat accepted after the flush, where the gap of
the first step is formed a beat early, and ``coast_rate`` in the step of the
seventh, so the register adds no delay that the model can see.
``flush`` and ``keep`` are registered at the unit input as well. A flush
therefore acts from the clock after it reaches the port and ends one clock
after it falls there, and in this chapter the flush and ``keep`` of a clock
are the registered values. ``hold`` acts in the clock in which it reaches the
port.

.. list-table:: ``fsy_cfg_t``
   :header-rows: 1
   :widths: 18 8 12 62

   * - Field
     - Width
     - Reset
     - Meaning
   * - ``frame_len``
     - 19
     - 1,024
     - Frame length ``F`` in symbols, 1,024 to 262,144.
   * - ``thresh_mult``
     - 8
     - 0x60
     - Detection threshold ``K`` as a multiple of the noise estimate,
       unsigned with 4 fractional bits (0x60 is 6.0).
   * - ``verify_win``
     - 4
     - 2
     - Window half-width ``W`` in symbols for checking a preamble around
       its expected position.
   * - ``pattern_a``
     - 64
     - ``PATTERN_A_RESET``
     - Preamble pattern A.
   * - ``pattern_b``
     - 64
     - ``PATTERN_B_RESET``
     - Preamble pattern B.
   * - ``pilots_on``
     - 1
     - 0
     - Pilots are present.
   * - ``pilot_spacing``
     - 13
     - 64
     - Pilot spacing ``P``, 16 to 4,096.
   * - ``miss_limit``
     - 4
     - 4
     - Consecutive missed preambles that return the flywheel to search. A
       value of 0 acts as 1.
   * - ``map_lead``
     - 6
     - 48
     - ``L_map``, the number of beats from the beat on which
       ``fsy_eq_map.valid`` rises to the first beat at this unit's input that
       carries the new map, used only for a request without an exchange. It
       follows from the pipeline latencies of ``nsy_eq``, ``nsy_cfe`` and
       ``nsy_cpe`` (6, 9 and 34 beats) and from ``nsy_eq`` applying a request
       from the fifth beat it accepts after the cycle three cycles before the
       rise, which gives 48. A request with an exchange ends on the exchange
       mark and does not use it.

.. list-table:: ``fsy_ctl_t``
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Meaning
   * - ``flush``
     - 1
     - While high, every state of the unit is held at its reset value and
       input beats are dropped. Beat numbering restarts at 0 with the first
       beat after the flush. With ``keep`` high a numbered frame count
       survives the flush (see `Numbered count`_).
   * - ``keep``
     - 1
     - Sampled in every flush clock. High in the flush of a restart that
       ``nsy_sup`` makes on its own once a frame has been numbered, low
       after reset, a retune or a clear of ``CTRL.ACQ_EN``.
   * - ``coast_rate``
     - 32
     - Nominal symbols per converter beat x 2^28, unsigned. ``nsy_sup``
       drives ``tr.step_nominal >> min(dec_log2, 6)``.
   * - ``coast_shift``
     - 3
     - ``min(dec_log2, 6)``, the converter samples per DDC-output sample as
       a power of two.
   * - ``hold``
     - 1
     - Sampled with each input beat. A beat accepted while ``hold`` is high is
       quiet (see below), so preamble checks and searches that include it are
       skipped while the flywheel keeps counting.

Beat flags
----------

Each input beat ``n`` is given two flags on acceptance.

* ``fade(n)`` is ``side.fade`` OR ``tag_in_fade(sup_fsy_fade, side.tag)``,
  evaluated with the value of ``sup_fsy_fade`` in the accepting cycle. The
  output beat carries this value in ``side.fade``.
* ``quiet(n)`` is ``fade(n)`` OR ``side.slip`` OR ``sup_fsy_ctl.hold``.

``run(n)`` is the number of consecutive non-quiet beats ending with beat
``n``, counted from the flush (a quiet beat sets it to 0). Step ``s`` is
*clean* when ``run(s) >= 11``, so that no beat of the correlation windows of
that step is quiet.

Correlators
-----------

The correlators use the sign bits of the raw input symbols. For stream ``u``
and global index ``g``, ``hr_u(g)`` is 1 when the real part is negative and
``hi_u(g)`` is 1 when the imaginary part is negative. The correlation with a
64-bit pattern ``Π`` of the window ending at index ``e`` is

.. code-block:: none

   cr = 64 - 2 * popcount_k( hr_u(e - 63 + k) XOR Π[k] ),   k = 0..63
   ci = 64 - 2 * popcount_k( hi_u(e - 63 + k) XOR Π[k] )

so ``cr`` and ``ci`` lie in -64 to 64. The metric and quadrant do not depend
on an inversion or a rotation of the preamble by a multiple of 90 degrees.

.. list-table::
   :header-rows: 1
   :widths: 16 30 24 30

   * - Mode
     - Metric ``M``
     - ``M_min``
     - Quadrant ``q``
   * - BPSK
     - ``|cr|``, 0 to 64
     - 32
     - 2 if ``cr < 0``, else 0
   * - QPSK
     - ``|cr| + |ci|``, 0 to 128
     - 64
     - ``(cr<0, ci<0)``: (0,0) gives 0, (1,0) gives 1, (1,1) gives 2,
       (0,1) gives 3

Quadrant ``q`` means that the received preamble is the transmitted one
multiplied by ``j^q``. It is undone by a multiplication by ``j^-q``.

Step ``s`` is the processing of input beat ``s``. It evaluates the windows
that end in the previous beat, at ``e_j = 8(s-1) + j`` for ``j = 0..7``, and
tags beat ``b = s - 1``. For each lane ``j``:

* ``MAX(j)`` is the pattern A metric on stream X at ``e_j``, and in DP modes
  ``MAY(j)`` is the pattern A metric on stream Y at ``e_j``.
* In DP modes, the metrics of both patterns on both streams are formed at
  ``e_j + d`` for ``d = -3..3``. Beat ``s`` is used for ``d > 0``.
  ``MBX(j)`` and ``MBY(j)`` are the pattern B metrics on streams X and Y at
  ``e_j``.

Noise estimate and detection
----------------------------

The noise estimate ``acc`` is an unsigned 15-bit value, reset to 0. With
``S_s`` the sum of ``MAX(j)`` over the 8 lanes of step ``s`` (0 to 1,024), a
clean step updates it as

.. code-block:: none

   d       = 16 * S_s - acc                       (signed)
   acc_s   = acc_(s-1) + ((d + 8) >>> 4)

and a step that is not clean keeps ``acc_s = acc_(s-1)``. ``acc`` is about
128 times the mean lane metric. The loop latency is one beat. The threshold
used by step ``s`` is formed four steps back, ``T_s = acc_(s-4) * K``, with
``acc`` taken as 0 before step 0. Step ``s`` is *warm* when at least 64 of the
steps 0 to ``s`` were clean.

A metric ``M`` of step ``s`` detects when the step is clean and warm,
``M >= M_min`` and ``M * 2048 > T_s``. Stream ``u`` detects a pattern at an
end when the metric of that pattern on ``u`` at that end detects.

In SP modes the candidate of lane ``j`` is the stream X pattern A result. In
DP modes the pattern A candidate has stream Y when ``MAY(j) > MAX(j)`` and X
otherwise, and it detects when that stream detects pattern A at ``e_j``.
When it does not detect, the lane's candidate is the pattern B candidate
instead. Its stream is Y when ``MBY(j) > MBX(j)`` and X otherwise, its metric
is the B metric of that stream at ``e_j``, and it detects only when that
stream detects pattern B at ``e_j`` and the other stream detects pattern B at
one of the ends ``e_j + d``, ``d = -3..3``. A pattern B candidate is
therefore always a pair on the polarization of pattern B.

In DP modes the lane is *degenerate* when the other stream detects the
candidate's own pattern at one of the ends ``e_j + d``, ``d = -3..3``. Both
rows of ``nsy_eq`` then carry one polarization, X for pattern A and Y for
pattern B, at most three symbols apart.

The best candidate of a set of lanes is the detecting lane with the largest
metric. Ties go to the lowest lane in the step and, across steps, to the
earlier step.

Pattern B check (DP)
--------------------

For a chosen candidate on stream ``a`` at ``e``, pattern B is looked for on
the other stream ``o`` at ``e + d``. The offsets are tried in the order 0,
-1, +1, -2, +2, -3, +3, and the first with the largest B metric wins. B is
*found* when that metric is at least ``M_min``. The quadrant of stream ``o``
is the quadrant of that B correlation. When B is not found the quadrant of
stream ``o`` is reported as 0. The check is the same for a pattern B
candidate, whose B is always found. The 7 T/2-spaced taps of ``nsy_eq``
mostly leave its rows within three symbols of each other, which the offsets
cover. Rows that end further apart give unpaired preambles, and their
streams stay erased (known issues).

A chosen candidate in a DP mode is *unpaired* when it is not degenerate and
its B is not found. The unit then knows the polarization, timing and rotation
of stream ``a`` only, and stream ``o`` can carry the other polarization at a
delay beyond the check, the same polarization as ``a``, or noise. An unpaired
detection or hit therefore resolves nothing (`Unpaired preamble`_). A
candidate in an SP mode is never unpaired.

The relative map is ``swap = (a is Y)`` and offset ``d``. Stream ``o``'s
preamble ends ``d`` symbols after stream ``a``'s. The map that aligns them
delays the A stream by ``max(d, 0)`` and the B stream by ``max(-d, 0)``. The
relative map is the identity when ``swap`` is 0 and ``d`` is 0.

The *map step* ``σ`` of a candidate is ``d`` when the candidate requests a map
with ``d > 0`` (a DP mode, B found, not degenerate) and 0 otherwise. Such a
map delays stream ``a`` by ``d``, and this unit delays it by ``d`` itself
from the tagged beat on (`Output correction`_), so the frame of the aligned
streams ends its preamble ``σ`` symbols after the end that stream ``a``
shows. The flywheel counts that frame: a detection or hit places the
preamble end at ``e + σ``. Without it the frame would be tagged ``σ``
symbols early until the next hit, and an offset of 3 would fall outside a
window of ``W = 2``.

Flywheel
--------

The flywheel has the states ``FSY_SEARCH``, ``FSY_VERIFY``, ``FSY_LOCK`` and
``FSY_HOLD``. Outside search, and in search once the count is numbered, it
holds ``P``, the position in the frame of lane 0 of the next beat to tag, and
``fnum``, its frame number. ``fnum`` resets to 0xFFFF_FFFF so that the first
frame is numbered 0.

Position counting
~~~~~~~~~~~~~~~~~

Step ``s`` tags beat ``b = s - 1`` at ``P`` and then advances ``P`` by
``8 + Δ``, where ``Δ`` is a position step from this step (0 unless stated
below). When input beat ``s`` has ``side.slip`` set, the same advance adds 8,
because 8 symbols were dropped ahead of that beat. ``P`` after step ``s`` is
therefore the position of beat ``s`` including its own slip advance. A
detection step is clean, so its input beat carries no slip, and it sets ``P``
as stated below. Every advance that reaches ``F`` wraps by subtracting ``F``
once and increments ``fnum``. Positions are counted by addition only, so the
flywheel wraps exactly once per ``F`` symbols whether a signal is present or
not.

Tags
~~~~

Lane ``i`` of a beat tagged at position ``P`` has position ``q_i = P + i``,
or ``P + i - F`` when that reaches ``F`` (the lane then belongs to frame
``fnum + 1``). Its class is

* ``CLS_PREAMBLE`` for ``q_i < 64``,
* ``CLS_PILOT`` when ``pilots_on`` is set and ``(q_i - 64) mod P_s == 0``
  with ``q_i >= 64``, where ``P_s`` is ``pilot_spacing``,
* ``CLS_PAYLOAD`` otherwise.

The beat's ``frm.pos`` is ``P`` and ``frm.fnum`` is the frame number of lane
0. ``frm.tentative`` is set when the state at the start of the step is
``FSY_VERIFY`` or the step makes a detection in search. In search without a
numbered count every lane is ``CLS_IDLE``, ``frm.pos`` is 0 and ``frm.fnum``
is the current ``fnum``. In search with a numbered count the beat is a coast
beat (see `Numbered count`_).

Search
~~~~~~

In ``FSY_SEARCH`` the best candidate of the 8 lanes is taken. When it exists
at lane ``j`` the unit delivers the frame at once, unless the count is
numbered and the candidate is held back or turned into lag as stated in
`Numbering at a detection`_.

* ``fnum`` increments, or takes the value of `Numbering at a detection`_
  when the count is numbered, and the state becomes ``FSY_VERIFY``.
* Beat ``b`` is tagged with ``frm.pos = 63 - j - σ`` and the new ``fnum``,
  with ``σ`` the map step of the candidate. Lanes 0 to ``j`` are
  ``CLS_IDLE`` (``CLS_PREAMBLE`` when the count is numbered), and lanes
  ``j + 1`` to 7 are classed by position, so lane ``j + 1 + σ`` is position
  64 when it lies in the beat.
* ``P`` for the next beat is ``71 - j - σ``.
* The preamble of this frame counts as checked.
* A hand-over of quadrant and map follows, as below.

Numbered count
~~~~~~~~~~~~~~

The count is numbered from the first detection after reset or after a flush
with ``keep`` low. From then on ``P`` and ``fnum`` advance on every step in
every state, search included, by the rules of `Position counting`_, so the
flywheel counts frame periods on when the preamble is lost and the state
returns to search. A flush with ``keep`` high clears the unit as usual
except for the count. The beat tagged in the last step before the flush
never leaves the unit, so the count resumes from the step before that one.
The last step before a flush is step ``n - 7`` when ``n`` beats were
accepted since the flush before, because step ``s`` runs with beat
``s + 6``. The unit therefore keeps the following as they were after step
``n - 8``, or as they stand when ``n`` is below 8 (the state that the flush
before left, moved on by the free steps since it): ``P``,
``fnum``, the remaining symbols of the frame, the distance to the next
pilot, the PRBS registers, the numbered mark, the lag ``Λ``, the free-coast
symbols ``E`` (`Coast through a kept flush`_), the coasted count ``C``, the drift sum and its pending mark, ``fsy_sup_sts.fnum``,
``fsy_sup_sts.renumbered``, and the time ``τ_l`` and advance ``a_l`` of
that step (the time of symbol 0 of the beat tagged in it, below, and the
advance ``8 + Δ`` with any slip advance, without the catch-up, which moves
the tags and not the count). The count is kept only when the numbered mark
of that state is set. Otherwise, and with ``keep`` low, the flush clears
all of these.

A coast beat is a beat tagged in search with a numbered count. It is tagged
at ``P`` with the classes of `Tags`_, ``frm.tentative`` is set, and the unit
sets all eight ``side.erase`` bits of the output beat, so ``nsy_llr``
delivers its frame as erased codewords under its frame number. ``P``,
``fnum``, the distance to the next pilot and the PRBS registers advance on a
coast beat as on a framed beat. A coast beat raises no frame start event and
gives no pilot report, and no preamble window or pilot check runs on it.

Coast through a kept flush
~~~~~~~~~~~~~~~~~~~~~~~~~~

The flush of a restart drops the beats in flight upstream, and no beat
reaches this unit until the units behind ``nsy_ain`` have filled again. The
unit therefore coasts on in real time through such a flush. ``nsy_ain`` is
not flushed by a restart that keeps the count (``nsy_sup`` chapter), and
``ain_fsy_valid`` is high in every clock in which a converter beat leaves
it. The port is registered at the unit input like ``flush``, and below it
means the registered value.

The *free coast* starts in the first clock of a flush with ``keep`` high
whose kept count is numbered, in which the unit resumes from the kept state
as stated above, and it ends in the clock of step 0 after the flush (the
first step, which tags no beat), or in a clock with a flush whose ``keep``
is low. While the free coast runs, a
further flush with ``keep`` high resumes nothing and clears none of the
kept values, so the count runs on from where the free coast has brought it.
An accumulator ``Q`` (34 bits, in units of 2^-28 symbols) is set to
32 x 2^28 in the first clock of the free coast. In each later clock of the free coast, with
``Q`` as it stood before the clock:

* A *free step* is made when ``Q >= 8 x 2^28`` and fewer than six input
  beats were accepted since the flush before the clock, so no step can run
  in it. It tags one beat as a coast beat at ``P`` and advances the count
  as a coast step without a slip, without catch-up and without changing
  ``Λ`` or ``C`` (the advance is exactly 8).
* ``Q`` becomes ``Q - 8 x 2^28`` after a free step, and ``R`` is added when
  ``ain_fsy_valid`` is high, with ``R = coast_rate``.

A converter beat holds 16 samples, so it adds ``R / 2^28`` symbols, which
is at most 8 at 3.6 GBaud. The free steps therefore follow the signal in
real time at one beat per clock at most. They start four beats ahead,
because the units behind ``nsy_ain`` refill with a latency a few beats
shorter than before the restart. With a lead of two beats the catch-up left
after step 1 was 0 to 24 symbols, mostly 14 to 19, at D = 1 in
``test-top-outage-dp-qpsk-reset-ncw``, ``-fast``, ``test-top-holdover-expiry``
and ``test-top-outage-frame-end``, so four beats leave the least catch-up
or lead. The beat of a free step leaves the
unit as an output beat in the next clock, with every symbol zero, every
``side.erase`` bit set, the other sideband fields zero, and the tags of the
step. It raises no frame start event and gives no pilot report, and it
counts as a coast beat in `Numbering at a detection`_. ``fsy_sup_sts.fnum``
follows it like any tagged beat, and the state stays ``FSY_SEARCH``. Its output clock never holds an output
beat of a step, because the first of those, the beat of step 1, leaves two
input beats after step 0.

``E`` counts the symbols of the free steps since the step that set ``τ_l``
(8 per free step, saturating at 2^20 - 1). It is cleared by every step that
tags a beat from an input beat and is kept with the count. Step 1 after a
kept flush (the first step that tags an input beat) measures the rest of
the gap. The time of symbol 0 of a beat, in converter samples x 16 modulo
2^24, is formed from its sideband, with ``n = coast_shift``
(``min(dec_log2, 6)``):

.. code-block:: none

   τ  = (tag << 8) + (((sidx << 4) | (mu >> 12)) << n)      mod 2^24
   G  = (τ - τ_l) mod 2^24                 gap, converter samples x 16
   A  = (G * R + 2^35) >> 36               symbols, R = coast_rate
   Λ' = Λ - c + max(A - a_l - E, 0)        in step 1

Because ``nsy_ain`` counts its tags on, ``G`` covers the flush and the
beats dropped in flight. ``G`` is taken modulo 2^24, so step 1 must come
within 65,536 converter beats (146 µs) of the beat of ``τ_l``. A free coast
that restarts over and over before step 0, with a step timeout shorter than
the refill of the units behind ``nsy_ain``, can exceed that, and the lag is
then lost while the numbering is still judged at the next detection. The time resolves a sixteenth of a converter
sample, so the measure is exact to a small fraction of a symbol, and ``E``
differs from ``A - a_l`` only by the change of the pipeline latency across
the restart, a few beats. When the free steps have run ahead of the signal
the count is ahead, which a detection resolves (`Numbering at a
detection`_). Otherwise the tag positions catch up with the count. Every
step in search adds ``c = min(Λ, 8)`` to its advance, with ``Λ`` taken
before the step, and lowers ``Λ`` by ``c``. The count's position of the
beat tagged at ``P`` is therefore ``P + Λ``. ``Λ`` saturates at 2^20 - 1.

A coast beat skips at most 16 symbols past the beat before it (a catch-up
of 8 and a slip advance in the step that tagged that beat). The first coast
beat after a kept flush follows the last beat that left the unit, so the
same bound holds there. ``nsy_llr`` fills skips of up to 16 symbols with
erasures. Resuming from the step after that of the lost beat would add 8
and the extra advance of a second step to this skip, up to 40 symbols,
which ``nsy_llr`` takes as a broken frame and cuts short.

The coasted count ``C`` bounds the error of the count. It is cleared by
every step that starts in ``FSY_LOCK``. Every coast step that tags an
input beat adds 8, or 16 with a slip advance, a free step adds nothing, and
step 1 after a kept flush adds ``A``
and a restart allowance of 4 x 2^13. ``C`` saturates at 2^32 - 1. The count
can drift from the signal by at most 2^-13 of the symbols it coasts (122 ppm,
beyond the ±100 ppm that ``nsy_tr`` pulls in) and by at most 4 symbols per
restart, so ``C / 2^13`` is a bound on its drift in symbols. Steps in
``FSY_HOLD`` do not add to ``C``, because ``nsy_tr`` holds its timing there
within 0.5 ppm (0.7 symbols over the reset ``holdover_max`` at 2.5 GBaud).

Numbering at a detection
~~~~~~~~~~~~~~~~~~~~~~~~

With a numbered count a preamble in search is taken only while ``Λ`` is 0,
so a detection waits until the coast positions have caught up, and the
count's position of beat ``b`` is ``P``. With ``e = 63 - j - σ`` the position
that the preamble gives beat ``b``, the drift of the count is ``d = e - P``.
``d`` lies between ``-F`` and 63.

* When ``2d > -F`` the count is at the signal or ahead of it. The detection
  is made, and the frame keeps the count's number ``fnum`` (the frame number
  of lane 0 of beat ``b``). ``P`` then follows the detection as in search.
* When ``2d <= -F`` the count is behind the signal by ``d + F`` symbols and
  the preamble belongs to the next frame of the count. No detection is made.
  The beat is a coast beat and ``Λ`` becomes ``d + F``, so the coast
  positions run through the rest of the frame, which ``nsy_llr`` delivers
  whole, and the next preamble is detected with a drift near 0.

Without a numbered count ``fnum`` increments as before. The first frame after
a reacquisition therefore carries the number of frame periods counted since
the count was numbered.

The numbering is exact while the drift stays below ``F/2``. A false
detection in noise moves the count as well, and the next true one moves it
back, so the drift is judged over the preambles taken since the last
verified one. Each preamble taken in either case above adds its drift
(``d``, or ``d + F`` for a lag) to a sum ``D``, which is then brought into
``(-F/2, F/2]`` by one addition or subtraction of ``F``. When the preamble
window of ``FSY_VERIFY`` hits, the numbering is *ambiguous* if a preamble was
taken since the last such hit and ``4|D| > F`` or ``C >= F x 2^11``, that is
when the measured drift or the bound on it has reached ``F/4``. ``D`` is then
cleared. An ambiguous numbering sets ``fsy_sup_sts.renumbered`` in that
step, and the bit stays set until a flush with ``keep`` low (a retune or a
clear of ``CTRL.ACQ_EN``). ``D`` and its mark are kept by a flush with
``keep`` high.
Because the flag follows the bound and not only the measured drift, a drift
that has aliased past ``3F/4`` is flagged as well, unless the symbol clock
is more than 122 ppm off or a restart misses by more than 4 symbols.

The count drifts at the rate error of the symbol clock that ``nsy_tr``
follows. In a fade ``nsy_tr`` holds the long-window frequency, within 0.5
ppm of the transmitter. After a flush ``nsy_tr`` starts again from
``tr.step_nominal``, so until timing lock the count drifts at the whole
clock offset ``e``, and the numbering stays exact for ``F / (2 e Rs)`` of
coasting. The flag comes after ``F x 2^11`` coasted symbols, less 2^15 per
restart. The time to the flag without restarts, and the time at which a
drift of ``F/4`` is reached at ``e``, are:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - ``F``
     - Rate
     - Flag
     - ``F/4`` at 50 ppm
     - ``F/4`` at 100 ppm
   * - 1,024
     - 3.6 GBaud
     - 0.58 ms
     - 1.42 ms
     - 0.71 ms
   * - 1,024
     - 2.5 GBaud
     - 0.84 ms
     - 2.05 ms
     - 1.02 ms
   * - 1,024
     - 28.125 MBaud
     - 74.6 ms
     - 182 ms
     - 91 ms
   * - 262,144
     - 2.5 GBaud
     - 215 ms
     - 524 ms
     - 262 ms

In a complete loss the sequencer restarts on every step timeout, each
restart adding 2^15 to ``C``. Software reads ``FSY_STATUS.RENUMBERED`` at the
``LOCK`` interrupt that follows a reacquisition. When it is set, the frame
numbers from that reacquisition on can be one off, and software takes the
frame timing from the stamps.

Preamble checks
~~~~~~~~~~~~~~~

In the other states the preamble of each frame is checked in the window of
lanes whose position ``q_i`` (in the current frame) lies in
``63 - W`` to ``63 + W``. The best candidate over the window is kept. The
window is *blind* when any of its steps is not clean. The window closes in the
first step of the frame whose beat does not wrap and has ``P + 7 >= 63 + W``.
The outcome of a window that closes in step ``s_c`` is decided in step
``s_c + 3``, which is the *decision step*. The beats tagged in between keep
the old state and positions. The outcomes are:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - State
     - Hit
     - Miss
     - Blind
   * - ``FSY_VERIFY``
     - ``FSY_LOCK``
     - ``FSY_SEARCH``
     - no change
   * - ``FSY_LOCK``
     - ``FSY_LOCK``, misses = 0
     - ``FSY_HOLD``, misses = 1
     - no change
   * - ``FSY_HOLD``
     - ``FSY_LOCK``, misses = 0
     - misses + 1
     - no change

A miss in ``FSY_LOCK`` or ``FSY_HOLD`` that brings misses to ``miss_limit``
returns the state to ``FSY_SEARCH``. On a hit at position ``q`` the decision
step applies ``Δ = 63 - q - σ``, with ``σ`` the map step of the window's best
candidate. A hit can also make a hand-over, as below. The beat
tagged in the step that changes the state to search keeps its tags, and later
beats are ``CLS_IDLE``.

Pilot alignment check
~~~~~~~~~~~~~~~~~~~~~

With pilots on, a fade can leave the symbol timing one symbol off. In
``FSY_LOCK`` or ``FSY_HOLD`` a step whose beat ``b`` is not faded while beat
``b - 1`` was faded arms a check of the next 8 pilot lanes, starting with beat
``b``. For each pilot at global index ``g`` the expected pilot sign is
``a = +1`` for pilot bit 0 and ``-1`` for bit 1, and for ``o = -1, 0, +1``
the products ``a * sgn(re_X(g + o))`` and ``a * sgn(im_X(g + o))`` are taken
on the raw input symbols of stream X, with ``sgn(v) = +1`` for ``v >= 0`` and
-1 otherwise.

``nsy_cpe`` resolves its rotation after the fade from the first report, which
is the report of the first pilot of the check, in beat ``b_1``. Its decision
applies from input beat ``b_1 + 12`` (the ``nsy_cpe`` chapter), and the symbols
from that beat on can be turned by a quarter or a half turn against the
earlier ones. The products are therefore summed in two parts. Part A holds the
products whose symbol ``g + o`` lies in a beat before ``b_1 + 12``, and part B
the others, so a product at a neighbour offset can fall in the other part than
its pilot. The parts follow ``b_1`` also when that pilot gives no report
(`Pilot reports`_). With ``ur_A(o)``, ``ui_A(o)``, ``ur_B(o)`` and ``ui_B(o)`` the sums
of the real and imaginary products of each part, the metric adds magnitudes:

.. code-block:: none

   BPSK:  m(o) = |ur_A(o)| + |ur_B(o)|
   QPSK:  m(o) = |ur_A(o)| + |ui_A(o)| + |ur_B(o)| + |ui_B(o)|

A half turn negates the sums of a part, and a quarter turn exchanges its real
and imaginary sums with a sign, so the metric does not change when the rotation
turns between the parts.

After the step ``s_p`` that tags the 8th pilot, the better of ``o = -1`` and
``o = +1`` (-1 on a tie) is chosen. When its metric is larger than the metric
at ``o = 0`` and at least 8 (BPSK) or 14 (QPSK), step ``s_p + 4`` applies
``Δ = -o``. The check is dropped without effect when, in a step from the
arming step to ``s_p + 4``, the tagged beat is faded or slipped, a preamble
hit is decided, or the state returns to ``FSY_SEARCH``. A check stays busy up
to and including step ``s_p + 4`` (or the step that drops it), and a new check
can be armed from the following step.

With ``l`` the lane of the first pilot and ``P_s`` the spacing, part A holds
``ceil((96 - l) / P_s)`` of the 8 pilots: 6 at spacing 16, 3 at 32 and 40, 2
from 48 to 88 and 1 from 96 on. It is never below 1 or above 6, so part B
holds 2 to 7 pilots. At the offset of the pilots the metric is 8 (BPSK) or
16 (QPSK) without noise, whether or not the rotation turned. BPSK therefore
needs every pilot sign right at that offset, and QPSK allows one wrong sign.

The threshold is set by the chance of random signs, which a neighbour offset
sees on data symbols when the timing is right and every offset sees on noise
alone. Such signs reach a BPSK metric of 8 only when each part agrees within
itself, a chance of 1 in 64 for every split. A single sum over the 8 pilots
with a threshold of 6, which a turn between its pilots can pull under the
threshold, is reached by random signs with a chance of 7.0%, and the two parts
with that threshold would be reached with 12.5% to 14.1%. With the timing
right and every pilot sign right, offset 0 has the largest possible metric
and no neighbour can exceed it, so a wrong step needs wrong pilot signs as
well. The odds of the check follow from enumeration of the sums
(``make fsy-pil-odds``):

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Case
     - BPSK
     - QPSK
   * - Random signs reach the threshold at one offset
     - 1.6%
     - 0.37% to 0.42%
   * - Noise alone makes a step
     - 3.1%
     - 0.73% to 0.83%
   * - Timing right, pilot sign error rate 1%, a step is made
     - 0.21% to 0.24%
     - 0.012% to 0.016%
   * - Timing one symbol off, pilot sign error rate 1%, the step is made
     - 91% to 92%
     - 98.8% to 99.1%

The pilot bits come from a PRBS-15 register ``r[14:0]`` (stage 1 is bit 0,
stage 15 is bit 14). The pilot bit is ``r[14]``, and after each ``CLS_PILOT``
lane tagged by the unit the register shifts as
``r = {r[13:0], r[14] ^ r[13]}``. In a step whose position advance wraps, the
register is loaded with ``PRBS_SEED_X`` after that beat's pilot shift. A
detection in search loads the seed before tagging its beat.

Frame start events
~~~~~~~~~~~~~~~~~~

``fsy_sup_sts.frame_start`` is raised for the step that tags the beat holding
symbol 0 of a frame.

* After a detection in search, symbol 0 is at ``8b + j + σ - 63``, which is
  lane ``j + 1 + σ`` of beat ``b - 8`` when ``j + 1 + σ < 8``, and lane
  ``j + σ - 7`` of beat ``b - 7`` otherwise.
* Outside search, it is lane ``F - P`` of a beat with ``P + 7 >= F``, and lane
  0 of a beat whose lane 0 has a new frame number when the previous tagged
  beat did not raise the event (this covers ``P = 0`` and a slip advance over
  the frame boundary).

``start_lane`` is that lane and ``start_tag``, ``start_didx``, ``start_sidx``
and ``start_mu`` are the sideband of the beat holding it. ``nsy_sup`` adds the
lane offset to the timing of symbol 0 of that beat.

Quadrant and map hand-over
--------------------------

On cold start the preamble is known only after symbol 63, so the first pilot
has passed ``nsy_cpe`` unresolved. The unit therefore applies the correction
itself to the delayed symbols and hands it over to ``nsy_cpe`` and ``nsy_eq``
a fixed number of beats later.

A hand-over is made at every detection in search that is not unpaired
(`Unpaired preamble`_), and at a preamble hit that is not unpaired,
decided at step ``s``, when a quadrant is nonzero, when a beat tagged since
the previous hand-over was faded, when the reload flag (`Y row reload`_) is
set before the step, or when ``fsy_sup_sts.degenerate`` or the unpaired flag
is set from the previous detection or hit. ``nsy_cpe`` resolves its streams only on a
hand-over, so one is made even when every quadrant is zero. ``nsy_cpe``
erases its streams from a Y row reload of ``nsy_eq`` on, so the next hit
must resolve them even when no rotation is needed. A stream exchange
needs none, because ``nsy_cpe`` keeps the state of each stream across it. It
reports a quadrant per stream (the quadrant of the candidate's own correlation
for its stream, the quadrant of the pattern B check for the other stream in DP
modes, 0 for stream Y in SP modes and 0 when B is not found, which in a
hand-over of a DP mode happens only for a degenerate candidate). For a hand-over
decided at step ``s``:

* ``fsy_cpe_amb.valid`` is high for one beat, from the edge that accepts
  input beat ``s + 6`` to the edge that accepts beat ``s + 7``, with
  ``quadrant[u]`` for stream ``u``. ``nsy_cpe`` applies ``j^-q`` to every
  beat that reaches this unit's input as beat ``s + 8`` or later, and to no
  earlier beat. This is the beat described by ``fsy_cpe_timing`` in the same
  cycle.
* This unit applies the same correction to its output beats ``s - 1`` to
  ``s + 7`` and clears their ``side.erase`` bits, because ``nsy_cpe`` marked
  those symbols unresolved.

In DP modes, at every detection or hit where B is found, the lane is not
degenerate and the relative map is not the identity:

* ``fsy_eq_map`` is loaded with the new absolute map, ``valid`` is high for
  the same beat as above, and the map fields hold their value afterwards.
  ``nsy_eq`` swaps its output streams when ``swap`` is set and then delays
  output stream X by ``delay_x`` and Y by ``delay_y`` symbols. It applies the
  map to every beat that reaches this unit's input as beat ``s + 6 + L_map``
  or later.
* This unit applies the relative map to its output beats from ``s - 1`` on.
  At a hit with a map step ``σ`` the beat ``s - 1`` keeps the tags from
  before the step, so its lanes of stream ``a`` are ``σ`` symbols late
  against them. That beat therefore leaves with every ``side.erase`` bit
  set, whatever the hand-over clears.
  When ``swap`` is set in the relative map the last corrected beat is the one
  before the first beat from ``s - 1`` on that arrived with
  ``cpe_fsy_exchange``, and at the latest beat ``s + 68``, the end for the
  largest ``L_map`` of 63. When ``swap`` is clear no mark follows, and the last
  corrected beat is ``s + 5 + L_map``.

With an exchange the correction therefore ends on the beat where the streams
change places at this unit's input, whatever the value of ``L_map``. A map
request without an exchange only changes the delays, and a wrong ``L_map``
then leaves up to ``|L_map - 48|`` beats with one stream shifted against the
other by the relative delay. The latest end of ``s + 68`` only acts when
``nsy_eq`` never applies the request, which does not happen without a flush.

The absolute map is composed from the map last requested (identity after
reset or flush). With the current map ``(sw, dx, dy)`` and a relative map
``(swap, d)``, the new swap is ``sw XOR swap``. The new A stream (output X)
gets the current delay of the stream on which A was seen plus ``max(d, 0)``,
and the new B stream (output Y) the current delay of the other stream plus
``max(-d, 0)``. The smaller of the two is then subtracted from both, and each
is limited to 3. When the current map is the identity, as after every flush,
the new map delays the streams exactly as the relative map does. Otherwise the
subtraction or the limit can leave both streams moved by a common number of
symbols where ``nsy_eq`` applies the map, and the next hit steps the position
by that number.

Unpaired preamble
~~~~~~~~~~~~~~~~~

An unpaired detection or hit (`Pattern B check (DP)`_) makes no hand-over and
requests no map. ``fsy_cpe_amb.valid`` and ``fsy_eq_map.valid`` stay low,
the unit applies no quadrant or map correction to its output beats and keeps
their erase bits, and ``nsy_cpe`` and ``nsy_eq`` keep the state they had. In
every other respect the step acts as a detection or hit: the state, tags,
numbering, position step and frame start are those stated in `Flywheel`_.
Because no hand-over is made, the flag of a faded beat and the reload flag
stay set through the step.

The unpaired flag takes the unpaired value of the chosen candidate at every
detection and hit, also at a hit that would make no hand-over for other
reasons, and holds it until the next one. It is cleared by every flush and
stays clear in SP modes. While it is set no pilot is reported (`Pilot
reports`_), because a report would resolve ``nsy_cpe`` from the symbols of
stream ``o`` as they are. The next hit that is not unpaired makes a
hand-over, and when B is found at a relative map that is not the identity it
requests the map that orders and aligns the streams.

``nsy_cpe`` is unresolved after a flush, from a faded beat, from a reload
mark and from a realign, and it erases both streams while it is. An unpaired
preamble leaves it so, and the streams leave ``nsy_llr`` as erasures until a
hit finds B and hands over. With ``nsy_cpe`` resolved, an unpaired hit (B
missed in noise in tracking) leaves the rotations of ``nsy_cpe`` and the map
of ``nsy_eq`` as they are, because nothing shows that they are wrong. A
nonzero quadrant of such a hit is not applied, and the pilot reports stop
until the next hit, which hands over.

Output correction
~~~~~~~~~~~~~~~~~

For output beat ``b`` and output stream ``t`` (0 is X), when the map
correction is active the source stream is ``u = swap ? 1 - t : t`` and the
source index is ``g = 8b + i - dly_t``, with ``dly_0 = max(d, 0)`` and
``dly_1 = max(-d, 0)``. A source index in beat ``b - 1`` takes that beat's raw
symbol. Otherwise ``u = t`` and ``g = 8b + i``. When the quadrant correction
is active the source symbol of stream ``u`` is multiplied by ``j^-q_u``:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``q``
     - re out
     - im out
   * - 0
     - re
     - im
   * - 1
     - im
     - -re
   * - 2
     - -re
     - -im
   * - 3
     - -im
     - re

Negation saturates, so -(-512) gives 511. Output ``side.erase[i]`` is the OR
of the erase bits of the two source symbols of lane ``i``. All 8 bits are set
when ``b`` is one of the 9 beats after a beat whose report has ``realign``
set (`Pilot reports`_). All erase bits are 0 while the quadrant correction is
active, except on a beat from the first beat of the correction on that
arrived with ``cpe_fsy_reload``, and on every later beat of the same
correction, which take their erase bits as above. All other sideband
fields are those of beat ``b``, with ``fade`` as defined above.

Map boundary to nsy_cpe
~~~~~~~~~~~~~~~~~~~~~~~

``nsy_cpe`` passes the exchange mark that ``nsy_eq`` sets on the boundary
beat on to this unit as ``cpe_fsy_exchange``, with the beat. In DP modes
``fsy_cpe_ref.map`` is high with the report of output beat ``b`` when input
beat ``b + 1`` arrived with the mark, that is from the edge that accepts input
beat ``b + 8`` to the edge that accepts beat ``b + 9``. In SP modes the mark
and ``map`` are ignored and zero. The bound checker of ``nsy_cpe`` requires
that every boundary shown here falls on a beat where its lanes change places,
which checks the path of the mark through this unit.

Y row reload
~~~~~~~~~~~~

``nsy_cpe`` passes the reload mark that ``nsy_eq`` sets on the first beat
computed with a reloaded Y row on to this unit as ``cpe_fsy_reload``, with
the beat. The reload flag is set by every step that tags a beat that arrived
with the mark, also one that makes a hand-over. It is cleared by a step that
makes a hand-over and tags no marked beat, and by a flush. In SP modes the
mark is ignored and the flag stays clear.

A reload changes the polarization of the stream fed by the Y row and can
leave the streams exchanged or one of them shifted against the frame, and
``nsy_cpe`` is unresolved from the marked beat on. While the flag is set no
pilot is reported (`Pilot reports`_), and the next preamble hit makes a
hand-over and requests the map that orders and aligns the streams, as after
a degenerate report (`DP degenerate equalizer`_). This holds for a reload
that ``nsy_sup`` makes after a degenerate report and for one that the
detector of ``nsy_eq`` makes on its own in the CMA setting.

A mark on a beat tagged by the step of a hit or later is left for the next
hit, because the flag before the step decides the hand-over. When the hit at
step ``s`` hands over and one of the beats ``s - 1`` to ``s + 7`` carries the
mark, ``nsy_cpe`` discards that hand-over, and this unit keeps the erase bits
that ``nsy_cpe`` set from the marked beat on in its own correction (`Output
correction`_), so no beat after the reload leaves with a quadrant measured
before it. A hit whose preamble spans an earlier mark (beats ``s - 8`` to
``s - 2``) can measure the reloaded stream wrongly. That hit still hands
over, and the next hit finds a nonzero quadrant or a map that is not the
identity and corrects it.

Pilot reports
~~~~~~~~~~~~~

A second PRBS register ``r_y`` runs exactly like ``r`` but is loaded with
``PRBS_SEED_Y``. The pilot bit of a lane is the register's last stage at the
time the lane is tagged (the seed's last stage for the pilot of a detection
beat).

The report of input beat ``b`` is formed with output beat ``b`` and shown on
``fsy_cpe_ref`` from the edge that accepts input beat ``b + 8`` to the edge
that accepts beat ``b + 9``. ``pilot`` is set when the tags of ``b`` are not
tentative, a lane ``i`` of ``b`` is ``CLS_PILOT``, ``fade(b)`` is clear,
the map correction is not active for output beat ``b``, the pilot bits are
trusted, ``frm.pos`` of ``b`` lies outside the report zone, the report is not
withheld by a pilot alignment check, ``realign`` is clear, and
``fsy_sup_sts.degenerate``, the unpaired flag and the reload flag are clear
after the step that tags ``b``. Otherwise
``pilot`` and ``prod`` are zero.

Report zone. With ``p = frm.pos``, the zone is ``p >= F - 72`` or
``p < 56 + W``. ``nsy_cpe`` applies a correction from the report of beat
``b`` to beat ``b + 12``. From a beat in the zone that could be one of the
beats ``s - 7`` to ``s + 7`` of a hand-over made at the next preamble, which
this unit rotates itself and ``nsy_cpe`` measured from beat ``s - 8``, so the
correction would be applied twice. Pilots in the last 72 symbols of a frame
are therefore never reported, and neither is the pilot at position 64 when
its beat starts below ``56 + W``.

Trusted bits. ``r`` and ``r_y`` shift once per tagged pilot lane. A slip
advance or a position step ``Δ`` of a preamble hit can pass a pilot position
without tagging it, or tag one twice, so after any step with a slip advance
or a nonzero ``Δ`` of a hit the bits are not trusted until the registers
reload at a frame wrap or detection. A wrap in the advance of that same step
reloads them, so the bits stay trusted. The first beat tagged after that step
is the first without trust. For a slip advance this is the slipped beat
itself, because the 8 dropped symbols ahead of it can hold a pilot for which
the registers did not shift.

The step of the pilot alignment check keeps the bits trusted, because it
moves by one symbol and the unit knows the position it passes. When
``Δ = +1`` and position ``P + 8`` of the step (the first lane of the next
beat before the step) is a pilot position, ``r`` and ``r_y`` shift once more
in that step, for the pilot that is never tagged. When ``Δ = -1`` and lane 7
of the tagged beat is ``CLS_PILOT``, they do not shift for that lane,
because the next beat tags the same position again. A wrap in the same
advance reloads them as above.
For stream X, and for stream Y in DP modes, ``present`` is
set and, with ``(a, c)`` the input symbol of lane ``i`` as received from
``nsy_cpe`` (before this unit's own correction) and ``σ = +1`` for pilot bit
0 and -1 for bit 1:

.. code-block:: none

   BPSK:  re = σ·a,        im = σ·c
   QPSK:  re = σ·(a + c),  im = σ·(c - a)

each saturated to -1,023 to 1,023. Stream Y uses ``r_y``. In SP modes stream
Y is not present. ``map`` is independent of ``pilot`` and both can be set.

Reports during an alignment check. A fade can leave the symbol timing one
symbol off, and the pilot tags then sit on a data symbol until the alignment
check steps the position. A report from such a tag would resolve ``nsy_cpe``
at random after the fade. Holding every report until the check has decided
would delay the resolution after every fade by 8 pilot intervals, so the
reports are gated by the running sums of the check instead.

The check gate disagrees for beat ``b`` when the step that tags ``b`` lies in
a busy check (from its arming step up to and including step ``s_p + 4``, and
not a step that drops it) and, with ``S`` the sums of both parts over the
check's pilots in beats up to and including ``b``, the metric ``m(o)`` of
``S`` at ``o = -1`` or at ``o = +1`` is larger than the metric at ``o = 0``.
After the 8th pilot ``S`` keeps the final sums. The report of a
beat for which the gate disagrees is withheld. The beats themselves are not
erased, because erasing them delayed the resume after a 10 dB fade that did
not shift the timing.

One pilot does not tell the offsets apart, because every offset gives the
same metric. The first report after a fade is therefore always sent, so a
fade that did not shift the timing resumes with the first pilot. From the
second pilot on a report is sent only while the offset 0 is at least as
likely as either neighbour. With a true shift of one symbol the neighbour
metric grows by 1 with every pilot while the metric at 0 walks at random,
so later reports are mostly withheld, and the reports that are sent agree
with the first one.

Realign. When the check applies a nonzero ``Δ`` in step ``s_p + 4``, the
report of the beat tagged by that step has ``realign`` set and carries no
pilot. ``nsy_cpe`` takes that report with its output beat ``b_r + 10``, where
``b_r`` is the realign beat, and returns to unresolved from that beat on (the
``nsy_cpe`` chapter). The beats ``b_r + 1`` to ``b_r + 9`` have already left
``nsy_cpe`` with the rotation of the first report, so this unit erases them
itself. A rotation taken from a report on a data symbol therefore leaves no
beat with corrected tags unerased. The pilot bits stay trusted through the
step (Trusted bits), and ``nsy_cpe`` drops the reports of the 9 beats after
``b_r``, so the first report of a beat from ``b_r + 10`` on resolves the
streams again.

A check that a slip drops leaves no realign. The slip also withdraws the
trust of the pilot bits, so no report follows until the frame wraps, and the
preamble hit at the wrap steps the position and hands over.

Preamble zone to nsy_tr
~~~~~~~~~~~~~~~~~~~~~~~

``fsy_tr_defer`` changes on each step. After the edge of step ``s`` it is
high when the state after the step is ``FSY_LOCK`` or ``FSY_HOLD`` and the
position ``z = P + 456`` (``z - F`` when that reaches ``F``), with ``P`` the
position after the step, lies in ``F - 128`` to ``F - 1`` or in 0 to 127.
``P`` includes the slip advance of beat ``s``, as in the position counting.
456 symbols are the 57 beats by which the beat that ``nsy_tr`` emits in the
same cycle leads beat ``s``: 49 beats through ``nsy_eq``, ``nsy_cfe`` and
``nsy_cpe``, 7 in this unit and one register. The zone covers the preamble,
the verification window and the 11 beats of clean run that the window needs,
with 3 beats of margin for the repacker fill between the drop and the beat
that carries ``slip``. The slip gate defers the start of a drop while the
flag is high, within the bound stated in the ``nsy_tr`` chapter. The zone
does not include the position steps of steps not yet decided.

The flag closes a loop of 57 beats: a drop moves ``P`` by 8 when its beat
reaches this unit, and ``P`` forms the flag. The loop has no gain and acts
only on the start of a drop. A drop in flight shifts the zone by 8 symbols
against a margin of about 35 symbols on each side. It is over the 24-cycle
limit for feedback loops, which the known-issues list records.

DP degenerate equalizer
~~~~~~~~~~~~~~~~~~~~~~~

``fsy_sup_sts.degenerate`` takes the degenerate flag of the chosen lane at
every detection and hit, also at a hit that makes no hand-over, and holds it
until the next one. When it is set no map is requested, no pilot is reported
(`Pilot reports`_), and the next hit makes a hand-over.

A pair of rows on polarization X shows pattern A on both streams, and a pair
on Y shows pattern B on both streams and no pattern A at all. The pattern B
candidate lets such a pair give a detection in search and a hit in a preamble
check, so the unit reports a pair on either polarization, up to three symbols
apart, at the first detection in acquisition and at the next preamble check
in tracking.

``nsy_sup`` answers the rise of the flag with ``ortho``, which reloads the Y
row of ``nsy_eq`` as the para-unitary complement of the X row. The X row
keeps the polarization of the pair and the reloaded row carries the other
one, so after a reload of a pair on Y the streams are exchanged. The reload
also mirrors the taps of the X row, which shifts the reloaded stream against
the frame by ``3 - k`` symbols when ``k`` is the main tap of the X row. A
pilot report between the reload and the next hit could therefore come from
the wrong polarization or from a data symbol, and ``nsy_cpe``, which is
unresolved from the reload on, would take it as deciding. With the reports
withheld, first by the degenerate report and then by the reload flag,
``nsy_cpe`` stays unresolved until the hand-over of the next hit, which
finds pattern A on one stream and pattern B on the other and requests the
map that orders and aligns them, with pilots on as with pilots off.

Timing to nsy_cpe
-----------------

``fsy_cpe_timing`` changes on each accepted beat. After the edge that accepts
input beat ``t`` it describes beat ``t + 2``, the beat in ``nsy_cpe``'s final
stage. ``nsy_cpe`` places its final stage so that exactly 2 valid beats lie
between it and this unit's input. The value is formed from the flywheel state
after step ``t - 7``, whose ``P`` and ``fnum`` belong to beat ``t - 7`` and
include the slip advance of beat ``t - 7`` itself. The reported position is
``P + 72``, wrapped once at ``F`` with ``fnum`` incremented on a wrap, and it
does not include slips of later beats or steps not yet decided.
``locked`` is high when that state is not ``FSY_SEARCH``. In search ``pos``
and ``fnum`` are 0.

Status
------

.. list-table:: ``fsy_sts_t``
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Meaning
   * - ``state``
     - 2
     - Flywheel state after the latest step.
   * - ``locked``
     - 1
     - State is ``FSY_LOCK`` or ``FSY_HOLD``.
   * - ``fnum``
     - 32
     - Frame number of lane 0 of the latest tagged beat. Step 0 after a
       flush, which tags no beat, sets the frame number of ``P``.
   * - ``frame_start``
     - 1
     - High for one beat, from the edge of the step that tags the beat
       holding symbol 0.
   * - ``start_tag``, ``start_didx``, ``start_sidx``, ``start_mu``
     - 16, 8, 4, 16
     - Sideband of the beat holding symbol 0.
   * - ``start_lane``
     - 3
     - Lane of symbol 0 in that beat.
   * - ``degenerate``
     - 1
     - The other stream carried the candidate's pattern at the last detection
       or hit (`Noise estimate and detection`_).
   * - ``renumbered``
     - 1
     - A preamble taken with a numbered count was ambiguous since the last
       flush with ``keep`` low.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Beats
   * - Input beat ``b`` to output beat ``b``
     - 8 (presented after the edge accepting beat ``b + 8``)
   * - Input beat ``s`` to step ``s`` (tags, events, status)
     - 6
   * - Noise estimate loop
     - 1
   * - Estimate to threshold use
     - 4 (``T_s`` uses ``acc_(s-4)``)
   * - Flywheel loop
     - 1
   * - ``fsy_cpe_timing`` lead over the input
     - 2
   * - Input beat ``b`` to its pilot report
     - 8 (shown after the edge accepting beat ``b + 8``)
   * - Pilot loop through ``nsy_cpe`` (report of beat ``b`` to its correction)
     - 12
   * - Preamble zone loop through ``nsy_tr`` (drop to ``P`` to the flag)
     - 57

The first 8 beats after reset or a flush produce no output, apart from the
beats of free steps. Events of step
``s`` appear after the edge that accepts input beat ``s + 6``.

Verification
------------

The testbench in ``dv/fsy`` drives symbol beats built from the frame format,
with its own reference of positions, classes, frame numbers and transmitted
signs. The testbench plays the part of ``nsy_cpe`` and ``nsy_eq``: it applies
a reported quadrant from beat ``s + 8`` and a requested map 48 beats after
the pulse, with the exchange mark on the first beat that carries it.
The checker ``dv/checkers/nsy_fsy_chk.sv`` asserts that the flywheel wraps
every ``F`` symbols while it runs without steps or slips, that positions stay
inside the frame, that search tags nothing but coast beats, which are
tentative, that the count ``P + Λ`` of a numbered count advances by 8 per
coast step plus 8 for a slip (step 1 after a kept flush excepted), that the
state moves only on steps and that hand-over pulses last one beat. It also keeps its own count of the
symbols from the last detection, 8 per step plus 8 for a slip plus ``Δ``,
wrapped once at ``F``, and asserts that ``P`` and ``fnum`` equal it outside
search, that each frame start reports the next frame number, on the beat
that holds symbol 0 and at its lane, and that no map is requested while
``fsy_sup_sts.degenerate`` is set, and that a free step tags a tentative
coast beat in search and moves the count by exactly 8. It also asserts that
an unpaired detection or hit makes neither a hand-over nor a map request.
The checker of the report path, ``dv/checkers/nsy_fsy_chk_rep.sv``, asserts
that a beat withheld by the pilot alignment check or tagged while the
degenerate report, the unpaired flag or the reload flag is set gives no
pilot report. ``make formal-fsy`` proves the same
count and frame starts for every input sequence and every ``F`` from 1,024 to
262,144 (see the verification chapter). The testbench stops with a failed
check after 400,000 clock cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - F = 1,024, SP-BPSK with noise
     - Detection within two frames, first frame tentative and later frames
       not, tags and frame numbers of every framed lane, payload signs, every
       frame start on a true frame boundary, and the number of frame starts
       equal to the frame boundaries passed.
   * - F = 1,027, pilots at spacing 16, valid in about two of three cycles
     - As above with a frame length that is not a multiple of 8, pilot classes
       and gaps between beats.
   * - F = 262,144, three frames
     - Acquisition and wrap at the longest frame.
   * - Signal removed after lock
     - Holdover keeps the tags and wraps on the true boundaries, then the
       flywheel returns to search and tags more than 100 coast beats, every
       one wholly erased, at the true positions and frame numbers.
   * - Signal stepped back by 461 symbols in lock and again in verification,
       F = 1,024, and the same with steps of 300 symbols
     - Two detections with a numbered count, each with a drift of minus the
       step, and the tags and frame numbers of the transmitted frames after
       the next hit. ``fsy_sup_sts.renumbered`` equals the value the
       testbench computes from its steps with the rule of `Numbering at a
       detection`_. It stays clear for 461, whose drift sum of -922 wraps
       to 102, and is set for 300, whose sum of -600 wraps to 424.
   * - Inverted SP-BPSK preamble, SP-QPSK rotated by 90 degrees
     - Quadrant 2 and 1 reported on ``fsy_cpe_amb``, payload signs right from
       the first delivered frame on.
   * - A symbol lost in a fade, pilots at spacing 16, SP-BPSK and SP-QPSK
     - The pilot alignment check steps the position and the tags agree with
       the transmitted frame again after 40 beats.
   * - DP-QPSK with the two streams crossed, pilots at spacing 32
     - One map request with ``swap`` set and no delay, applied by the
       testbench ``L_map`` beats after the pulse, and both output streams
       carry the right signs from the first delivered frame on.
   * - Pilot reports, SP-BPSK, SP-QPSK and DP-QPSK, pilots at spacing 16 and
       4,096
     - Every non-tentative pilot lane outside the report zone gives exactly
       one report, on the beat stated above, with the product the testbench
       computes from the symbol it sent and its own PRBS for both streams. No
       report in search, while tentative, in the zone, on faded beats or with
       pilots off.
   * - Map boundary, DP-QPSK with the streams crossed
     - ``fsy_cpe_ref.map`` is shown with the beat before the boundary beat,
       and no preamble hit after the exchange makes a hand-over.
   * - Both rows on one polarization: DP-BPSK and DP-QPSK pairs on Y from
       cold (the Y row at the same symbol and one symbol late), and after
       lock a DP-BPSK pair on Y, a DP-QPSK pair on X one symbol apart, a
       DP-BPSK pair on X two symbols apart and, with pilots at spacing 16, a
       DP-QPSK pair on Y, a DP-BPSK pair on X with the channel crossed and a
       DP-QPSK pair on X whose reloaded row comes one symbol early. The
       testbench reloads the Y row 50 beats after the degenerate report
       rises, applies the map requests with their delays 48 beats after
       the pulse, and runs these cases with ``map_lead`` 48.
     - Detection and tags as above, exactly one degenerate report, no
       return to hold or search after the first detection, the map requests
       that leave ``swap`` set for a pair on Y and clear for a pair on X
       (one more for the early row), the report clear at the end, both
       streams with the transmitted signs from the hit after the reload, and
       every pilot report from the reload on with the transmitted sign on
       both streams.
   * - A Y row reload mark in lock without a degenerate report and with the
       streams left in order, DP-BPSK with pilots off and DP-QPSK with
       pilots at spacing 16
     - The hand-over of the hit that ends within 16 beats of the next
       preamble, no other hand-over after the mark, no degenerate report, no
       pilot report of a beat from the mark to that hand-over and reports
       with the transmitted sign after it.
   * - Rows three symbols apart: DP-BPSK with stream Y three symbols early,
       DP-QPSK with stream X three symbols early and pilots at spacing 16,
       and DP-BPSK with the streams crossed and stream X three symbols early
     - One map request with a delay of 3 on the early stream (and ``swap``
       set for the crossed streams), and from the hit after the request
       the tags of the transmitted frame and the transmitted signs on both
       streams. With stream Y early the tags and signs are right from the
       first delivered frame on.
   * - Pattern B absent from stream Y for the first frames, DP-QPSK with
       pilots at spacing 16, with the streams in order and crossed. The
       testbench sets every erase bit of its input beats until a hand-over
       applies, as ``nsy_cpe`` does while unresolved.
     - No hand-over, map request or pilot report while B is absent, every
       output payload beat before the hand-over erased, exactly one
       hand-over, at the first hit after B returns, one map request with
       ``swap`` set for the crossed streams, and the transmitted signs on
       both streams of every beat that is not erased.
   * - Pattern B absent from stream Y for one preamble in lock, DP-BPSK with
       pilots at spacing 16
     - No hand-over at that hit, one at the next hit, no pilot report of a
       beat tagged between the two, and the transmitted signs on both
       streams throughout.
   * - ``map_lead`` of 16 and 60 against a pipeline of 48, DP-QPSK with the
       streams crossed
     - Both output streams carry the right signs from the first delivered
       frame on, because the correction ends on the exchange mark.
   * - Pilot reports after a fade, SP-BPSK and SP-QPSK, pilots at spacing 16,
       with and without a symbol lost in the fade
     - Without a shift the first pilot after the fade is reported, no
       report of the check is withheld and no beat is erased. With a shift
       the reports of the check are exactly those the testbench's own sums
       allow, the report of the step that applies the position step has
       ``realign`` set and no pilot, exactly the 9 beats after it are erased,
       and reports with the transmitted sign resume before the frame wraps.
   * - The same shift at pilot spacing 40 with frames on a beat boundary,
       and a repeated symbol at spacing 16 with every pilot in lane 7
     - The step passes a pilot position (``Δ = +1``) or tags the pilot of
       lane 7 again (``Δ = -1``), and the reports after it carry the
       transmitted sign before the frame wraps. The pilots after the step
       include those where the bits from ``PRBS_SEED_X`` change, so a shift
       too many or too few shows.
   * - A symbol lost in a fade at pilot spacing 64, without and with a half
       turn of the input from 16 beats after the fade
       (``make test-fsy-half-turn``, run alone with ``+half_turn``)
     - Both realign the position with no tag error afterwards. The half
       turn stands for ``nsy_cpe`` resolving the first report of the check
       the other way. The reports of the check and the realign follow the
       testbench's own sums in two parts.
   * - The same turn in SP-QPSK by a quarter and a half turn, with and without
       the lost symbol, and in SP-BPSK by a half turn without it
       (``test-fsy-half-turn``)
     - With the lost symbol the check realigns with no tag error, and with
       the timing kept it makes no step.
   * - Noise alone from the beat before the fade, SP-BPSK and SP-QPSK, pilots
       at spacing 64 (``test-fsy-half-turn``)
     - The reports follow the testbench's own sums, and the check makes no
       step.
   * - Preamble zone
     - ``fsy_tr_defer`` is high exactly while the position 57 beats ahead
       lies in the zone, against the testbench's own frame count.
   * - Slip gate deferral (``make test-gate-defer``, ``nsy_tr_gate`` with
       ``nsy_tr_repack``)
     - With slow fill growth and a 32-beat zone every 100 beats no drop
       starts in the zone. With fast growth and the zone always high, drops
       still start, and none while the fill copy is at most 28. In every run
       the samples leave in order with gaps of exactly one drop on a slip
       word, the gate's fill copy equals the repacker fill, and the fill
       stays at most 31.
