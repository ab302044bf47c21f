nsy_llr
=======

``nsy_llr`` turns the framed symbols from ``nsy_fsy`` into 6-bit LLRs, places
the payload LLRs of each frame by frame position, cuts them into codewords of
``N_cw`` LLRs and delivers whole codewords on a 192-bit AXI4-Stream through a
16,384-LLR store-and-forward FIFO. It also estimates the noise that scales the
LLRs and reports the SNR to ``nsy_eq`` and ``nsy_sup``.

The LLR path is a fixed-latency pipeline of valid-qualified beats. Its
registers advance only when ``fsy_llr_valid`` is high, and input beats are
numbered ``n = 0, 1, 2, ...`` from the first beat after reset or a flush. The
FIFO and the AXI4-Stream side run on every clock.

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
   * - ``csr_llr_mode``
     - in
     - ``mode_e``
     - Modulation and polarization mode.
   * - ``csr_llr_cfg``
     - in
     - ``llr_cfg_t``
     - Configuration, see below.
   * - ``sup_llr_ctl``
     - in
     - ``llr_ctl_t``
     - Flush and unlock window.
   * - ``fsy_llr_valid``
     - in
     - logic
     - Input beat valid.
   * - ``fsy_llr_beat``
     - in
     - ``frm_beat_t``
     - Framed beat.
   * - ``m_axis_tvalid``
     - out
     - logic
     - AXI4-Stream valid. Low in reset.
   * - ``m_axis_tready``
     - in
     - logic
     - AXI4-Stream ready.
   * - ``m_axis_tdata``
     - out
     - [191:0]
     - LLR ``i`` in bits ``6i+5`` to ``6i``. LLR 0 is first in the bit stream.
   * - ``m_axis_tuser``
     - out
     - [33:0]
     - Bit 0 codeword start, bit 1 erasure in this beat, bits 33 to 2 frame
       number.
   * - ``m_axis_tlast``
     - out
     - logic
     - Last beat of a codeword.
   * - ``llr_eq_snr``
     - out
     - [15:0]
     - SNR estimate, unsigned with 8 fractional bits.
   * - ``llr_sup_sts``
     - out
     - ``llr_sts_t``
     - Status and counters.

Configuration
-------------

The configuration is static between flushes, except ``noise_shift``, which
is a tunable and can change at a frame boundary under lock (`Noise
estimate`_ says which value a block takes). ``frame_len``, ``pilots_on``
and ``pilot_spacing`` must hold the same values as in ``nsy_fsy``.

``csr_llr_mode``, ``csr_llr_cfg`` and ``sup_llr_ctl`` are registered at the
unit input, so each acts from the clock after it reaches the port. In this
chapter the flush, the unlock window, the mode and the configuration of a
clock are those registered values. A flush therefore starts one clock after
``nsy_sup`` raises it, and the mode fields that ``nsy_csr`` keeps in the first
flush clock at the port are the ones the unit sees in its own first flush
clock. The registers take the reset values (SP-BPSK, zero configuration) in
reset, so the mode and configuration must be on the ports from the first clock
after reset, one clock before the first beat.

.. list-table:: ``llr_cfg_t``
   :header-rows: 1
   :widths: 18 8 12 62

   * - Field
     - Width
     - Reset
     - Meaning
   * - ``n_cw``
     - 15
     - 16,384
     - Codeword length ``N_cw`` in LLRs, a multiple of 32 from 32 to 16,384.
   * - ``noise_shift``
     - 4
     - 5
     - Scale exponent ``s``. One LLR step is ``2^(4-s)`` in natural-log
       units, so the reset value gives 0.5.
   * - ``pilots_on``
     - 1
     - 0
     - Pilots are present.
   * - ``pilot_spacing``
     - 13
     - 64
     - Pilot spacing ``P``, 16 to 4,096.
   * - ``frame_len``
     - 19
     - 1,024
     - Frame length ``F`` in symbols, 1,024 to 262,144.

``sup_llr_ctl.flush`` closes the open codeword with erasures (as for an early
frame end) in its first cycle, and while it is high holds the LLR path, the
noise estimate and the frame tracking at their reset values and drops input
beats. Input beat ``n`` is placed when beat ``n + 4`` is accepted, so the last
four beats accepted before a flush are never placed and the flush closes the
codeword as it stood. Codewords already committed to the FIFO and the
codeword closed by the flush are still delivered. The counters are cleared
only by reset.

The close completes the codeword to the ``N_cw`` seen in the first flush
clock. ``N_cw`` must therefore still hold the value with which the codeword
was opened in that clock, which ``nsy_csr`` ensures for a retune by keeping
the old mode fields in the first flush clock.

The open codeword can also be the frame's leftover past its last whole
codeword, which a normal frame end discards. The unit counts the LLRs placed
in the current frame (``k``, zero fills included) and compares them with the
payload LLRs of a whole frame,

.. code-block:: none

   K = B * (F - 64 - N_p)      N_p = ceil((F - 64) / P) with pilots on, else 0

In the first flush clock the open codeword is the leftover when
``k - i + N_cw > K``, with ``i`` the LLRs of the open codeword. The flush then
discards it as a normal frame end would, and its placed LLRs count in
``discard_count``. Otherwise the flush closes it with erasures as above.

``N_p`` comes from a restoring division of ``F - 64 + P - 1`` by ``P`` that
takes one quotient bit per clock. It starts again in every clock in which the
registered ``frame_len``, ``pilots_on`` or ``pilot_spacing`` differs from the
values it started with, and its result is valid from the 21st clock after the
start. In the block the configuration changes only in the first clocks of a
flush of at least 256 clocks, so the quotient is valid before the first beat
after it, with pilots on or off. While the quotient is not valid, and for
``frame_len`` of 64 or less or pilots on with ``pilot_spacing`` 0 (outside
the register ranges, ``frame_len`` 0 being the unit's reset value), the unit
keeps the ``k`` of the last frame that ended normally since the last reset or
flush (``k_end``) and uses it in place of ``K``. In the block this fallback
serves only the reset value, because a configuration change comes with a
flush, which clears ``k_end``. Without a valid
quotient and without such a frame end the flush closes the open codeword with
erasures.

``sup_llr_ctl.unlock`` is the unlock window of ``nsy_sup``, a window of
converter-beat tags in the form of a fade window. Each accepted input beat
is tested against the registered window with the tag test of the interface
chapter, using ``side.tag`` (the tag of symbol 0). A beat whose tag falls
inside is handled from then on as if all eight of its ``side.erase`` bits
were set, so all its symbols give zero LLRs that set the erasure bit of their
output beats, and the beat does not qualify for the noise estimate. Its lanes
are still placed by frame position, so its frame and codewords are delivered
as usual. ``nsy_sup`` keeps the window over the symbols taken while a loop
that they depend on was not locked. A beat that passed the input before the
window covered its tag keeps its LLRs.

Bits and rails
--------------

Each symbol gives ``B`` LLRs, one per rail, in this order:

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Mode
     - ``B``
     - Rails per symbol
   * - SP-BPSK
     - 1
     - X re
   * - SP-QPSK
     - 2
     - X re, X im
   * - DP-BPSK
     - 2
     - X re, Y re
   * - DP-QPSK
     - 4
     - X re, X im, Y re, Y im

A beat has ``R = 8B`` rail values ``y`` (10-bit signed).

Noise estimate
--------------

A beat *qualifies* when ``side.fade`` is clear and ``side.erase`` is all
zero (after the unlock window is applied). Every qualifying beat adds its ``R`` rail values to two sums,
``S1 = Σ|y|`` and ``S2 = Σy²``. After 64 qualifying beats the block holds
``N = 64R = 2^L`` values (``L`` is 9, 10, 10 or 11 by mode) and the estimate
is formed, then both sums restart from zero.

.. code-block:: none

   A4  = (S1 + 2^(L-5)) >> (L-4)          mean |y|, 4 fractional bits
   P8  = (S2 + 2^(L-9)) >> (L-8)          mean y², 8 fractional bits
   V8  = max(P8 - A4², 1)                 noise variance, 8 fractional bits

``V8`` is the mean squared decision error about the nearest of ``±A``. Its
reciprocal comes from a table. With ``k`` the index of the most significant
one of ``V8`` (0 to 26), the mantissa is ``m = V8 << (7-k)`` for ``k < 7``
and ``m = V8 >> (k-7)`` (truncated) otherwise, so ``m`` is 128 to 255, and

.. code-block:: none

   recip[m] = floor((2^15 + floor(m/2)) / m)     129 to 256, 9 bits
   Gm       = A4 * recip[m]                       22 bits
   kg       = index of the most significant one of Gm
   Gn       = Gm >> (kg - 11)  if kg >= 11, else Gm << (11 - kg)
   e        = k + 18 - kg - s, limited to 0..23
   snr      = (A4² * recip[m] + 2^(k-1)) >> k    (no rounding term for k = 0)

``Gn`` is a 12-bit mantissa (2,048 to 4,095). When ``Gm`` is 0 the gain is 0
and every LLR is 0. ``snr`` is ``A²/σ²`` with 8 fractional bits, limited to
65,535, and drives ``llr_eq_snr`` and ``llr_sup_sts.snr``.

A block whose 64th qualifying beat is input beat ``n`` loads the new gain and
SNR for input beats ``n + 12`` onward. Its ``s`` is the ``noise_shift`` of
the clock in which input beat ``n + 11`` is accepted, the beat with which the
gain is formed, so a change of ``noise_shift`` acts on a block that completed
up to 11 beats before it. Until the first block completes after reset or a
flush there is no estimate, every LLR is 0 and ``snr`` is 0.

LLR
---

For a rail value ``y`` and the current gain, ``x = y * Gn`` (22-bit signed)
and

.. code-block:: none

   e = 0:   llr = 0 if y = 0, else +31 or -31 by the sign of y
   e > 0:   llr = sat31((x + 2^(e-1)) >>> e)

where ``sat31`` limits to -31 to +31. This is ``2Ay/σ²`` scaled by
``2^(s-4)``. A symbol's LLRs are forced to 0 when its lane's ``side.erase``
bit is set, when ``side.fade`` is set, when its beat's tag was inside the
unlock window, or when there is no estimate. A slip
flag on a beat means that 8 symbols were lost before it, and ``nsy_fsy`` has
already advanced the beat's position over them, so the lost payload is filled
by the position rules below.

Frame placement
---------------

Only ``CLS_PAYLOAD`` symbols give LLRs. Lanes are taken in order. The
position of lane ``i`` is ``frm.pos + i`` and its frame is ``frm.fnum``, which
holds for every ``CLS_PILOT`` and ``CLS_PAYLOAD`` lane. A position ``x`` is a
payload position when ``x >= 64`` and not (``pilots_on`` and
``(x - 64) mod P == 0``).

The unit is in one of three modes: ``IDLE``, ``RUN`` (placing frame ``fc``)
or ``DISCARD`` (dropping the rest of frame ``fc``). In ``RUN`` it holds the
next expected position ``p_exp``, the index ``k`` of the next payload LLR of
the frame, and the flag ``pre`` that a preamble lane was seen. Each lane is
handled as follows.

* ``CLS_IDLE``: in ``RUN`` the frame ends early. In every mode, ``DISCARD``
  included, the mode becomes ``IDLE``.
* ``CLS_PREAMBLE``: sets ``pre``.
* ``CLS_PILOT`` or ``CLS_PAYLOAD`` of frame ``f``, when the mode is ``IDLE``
  or ``f`` differs from ``fc``: in ``RUN`` the frame ends, normally when
  ``pre`` is set and ``f = fc + 1``, and early otherwise. Frame ``f`` then
  starts with ``fc = f``, ``p_exp = 64``, ``k = 0``, ``pre`` clear and mode
  ``RUN``, and the lane is handled as below.
* ``CLS_PILOT`` or ``CLS_PAYLOAD`` of frame ``fc`` at position ``p``, in
  ``RUN``:

  * ``p < p_exp``: the position repeats and the lane is ignored.
  * ``p - p_exp > 16``: the open codeword is closed with erasures and the mode
    becomes ``DISCARD``. The lane's LLRs count as discarded.
  * otherwise a zero LLR is placed for each rail of every payload position
    from ``p_exp`` to ``p - 1``. A ``CLS_PAYLOAD`` lane then places its ``B``
    LLRs. ``p_exp`` becomes ``p + 1``.

* ``CLS_PAYLOAD`` of frame ``fc`` in ``DISCARD``: its ``B`` LLRs count as
  discarded.

Faded and erased lanes are placed like the others with zero LLRs, so a frame
lost whole in a fade is delivered as codewords of erasures under its own frame
number, as long as ``nsy_fsy`` keeps its flywheel through the fade.

Skips over a frame end
~~~~~~~~~~~~~~~~~~~~~~

A skip can cross the end of frame ``fc``. A slip can take the last symbols
of a frame together with the first symbols of the next, and the catch-up of
a coast (`Frames of an outage`_) can step over the frame end. The first beat
after the skip then holds frame ``fc + 1`` from lane 0 at a position below
16, so all its lanes are preamble lanes, and the rules above would end frame
``fc`` with its last positions never placed.

When lane 0 of a beat is of class ``CLS_PREAMBLE`` with ``frm.fnum = fc + 1``,
the mode is ``RUN`` and the skip ``F - p_exp + frm.pos`` is at most 16, a
zero LLR is placed for each rail of every payload position from ``p_exp`` to
``F - 1`` before the lanes are handled, and ``p_exp`` becomes ``F``. The rule
does not look at ``side.slip``. A codeword cut by the skip is thereby
completed with erasures and committed, and the LLRs past the frame's last
whole codeword remain the leftover that the frame end discards. A longer skip
over the frame end is not filled, and the frame ends normally at the first
pilot or payload lane of frame ``fc + 1``.

Frames of an outage
~~~~~~~~~~~~~~~~~~~

A restart that keeps the frame count (``nsy_sup`` chapter) does not flush
this unit. ``nsy_fsy`` tags every beat from the restart to the next
detection as a coast beat, with lanes classed by position and every
``side.erase`` bit set, also in real time while the units behind
``nsy_ain`` refill after the flush (``nsy_fsy`` chapter, Coast through a
kept flush). Its positions skip at most 16 symbols between beats,
the first coast beat after a flush included (``nsy_fsy`` chapter, Coast
through a kept flush). The rules above place these beats like any others and fill the
skips with zeros, within a frame and over its end,
so every frame of the outage and of the reacquisition leaves as whole
codewords of erasures under its own frame number, in order.

The detection that ends the coast is made only when the count is at the
signal or ahead of it (``nsy_fsy`` chapter, Numbering at a detection). The
detected frame is then the frame being coasted. Its lanes up to the coasted
position are repeats and are ignored, so the first payload positions of that
frame keep the erasures placed while coasting, and the frame is delivered
once and whole. When the count is behind, the coast runs on to the end of
the frame first.

The noise estimate, its partial sums and the placement state are not cleared
by such a restart. The LLRs stay zero for beats whose tag is inside the
unlock window and on coast beats, and the first symbols delivered after the
reacquisition are scaled with the estimate from before the outage until the
first new block of 64 qualifying beats completes. ``llr_eq_snr`` holds the
old estimate until then.

The RTL applies these rules a beat at a time and relies on the beats that
``nsy_fsy`` produces: a beat holds at most one frame change, its idle lanes
come before or after all of its pilot and payload lanes, and a preamble lane
never follows the first payload lane of a new frame in the same beat.

Codewords
---------

Placed LLRs take frame indices ``k = 0, 1, 2, ...``. Codeword ``c`` of the
frame is indices ``c*N_cw`` to ``(c+1)*N_cw - 1``, and a codeword is *open*
from its first placed LLR. An open codeword is committed when its last index
is placed. Every codeword starts a new beat and is ``N_cw / 32`` beats long,
with LLR ``k mod 32`` of a beat at ``tdata[6(k mod 32) +: 6]``.

* A normal frame end discards the open codeword, which is the frame's
  leftover. Its placed LLRs count in ``discard_count``. A codeword cut by a
  skip over the frame end has already been completed by its fill.
* An early frame end, a skip over 16 positions and a flush close the open
  codeword with erasures. Its missing LLRs are 0 and it is committed. A
  flush that meets the frame's leftover discards it instead, as described
  under the flush above.

The erasure bit of an output beat is set when any of its LLRs was forced to 0,
placed as a skip fill, or added when a codeword was closed. An LLR that rounds
to 0 from a small rail value does not set it.

FIFO
----

Committed codewords are held in a FIFO of 512 beats of 32 LLRs, an array of
512 words of 236 bits (192 LLR bits, the frame number, the codeword start,
last and erasure flags, and a 9-bit count of closing zero beats). The array
is built from four banks of ``nsy_ram_1r1w`` of 128 words, with word ``a``
in bank ``a mod 4``, so that four consecutive words can be written in one
clock. A write buffer of 8 beats sits ahead of the array. A codeword is
written as it arrives and becomes visible to the reader only when its last
beat is written. The beats added when a codeword is closed with erasures are
not stored. The word holding the last placed LLR carries their count and the
reader produces them.

The write buffer holds 8 beats of 32 LLRs, aligned to the codeword grid. A
placed beat opens the buffer beats that its LLRs reach. When the open beats
would bring the buffer above 8 (counting a partly filled beat), because the
array is full and the reader has not freed space, every codeword that the
beat's LLRs touch is dropped. Their beats leave the write buffer, the array
write pointer returns to the start of the open codeword if that codeword had
reached the array, and the LLRs up to the end of the last touched codeword
are not stored. Placement resumes with the codeword after it. A reader
therefore never sees a partial codeword and the datapath never waits.

A dropped codeword adds 1 to ``drop_count`` when its last index passes, or
when it is closed early. When a normal frame end cuts it, or a flush meets
it as the frame's leftover, its placed LLRs count in ``discard_count``
instead.

The cycle rules, which decide which codewords a stall drops, are these.
Edges are clock edges, and a value "before edge E" is the value registered on
an earlier edge.

* Input beat ``n`` is placed on the edge that accepts beat ``n + 4`` (the
  flush close on the first edge with flush high). The overflow test counts the
  write buffer as it stands before that edge, so a move into the array on the
  same edge is not counted.
* With ``u`` the words written before edge ``W``, less the reads issued
  before ``W`` and less one more if a read is issued on ``W``, the writer
  moves the ``m`` oldest complete buffer beats into the array on ``W``, where
  ``m`` is the smallest of 4, ``512 - u`` and the number of complete beats
  before ``W``. It moves no beat on an edge on which an open codeword (one
  that holds placed LLRs) is dropped or discarded, wherever its beats are
  (write buffer, array or both).
* A word with the last flag written on edge ``E`` commits its codeword, and
  the first read of it can be issued on edge ``E + 1``. The last flag is
  always set in the write buffer, before the word is moved: a close marks the
  partly filled beat, or, on a beat boundary, adds a zero beat that carries
  the flag. A beat completed or closed on edge ``P`` can be moved from edge
  ``P + 1`` on.
* The reader issues a read on edge ``R`` when a committed word is unread and
  the reads issued on edge ``R - 1`` plus the words waiting before ``R``
  number fewer than 3. A word that the output register takes on edge ``R``
  still counts as waiting for this test. The word of a read on edge ``R`` is waiting from edge
  ``R + 1`` on.
* The output register loads on every edge where it is empty or its beat is
  taken (``tvalid`` and ``tready`` before the edge). It loads the next closing
  zero beat if one is due, else the oldest word waiting before the edge, else
  it becomes empty. A codeword committed on edge ``E`` into an idle FIFO is
  therefore on the output after edge ``E + 3``.

The write buffer lets codewords of 16,384 LLRs run back to back at 32 LLRs per
clock with ``m_axis_tready`` held high. The reader starts on a committed
codeword while the next one fills the buffer.

One input beat places at most 96 LLRs (a skip of 16 positions and 8 lanes
in DP-QPSK), which complete at most three buffer beats, or five with the
closes of a frame end. The writer moves up to four beats per clock, so a
placement overflows the buffer only when the array has lacked room for the
complete buffer beats on one of the 8 edges before it.

The reader delivers one word of 32 LLRs per clock, which is the rate of
DP-QPSK at 3.6 GBaud, so at that rate only the pilots and preambles leave
room for more. With ``N_cw`` of 16,384 and ``m_axis_tready`` high the
array then holds the codeword being read beside the open one, and any word
placed above the read rate waits in the write buffer until the next
preamble or pilot gives the reader a free clock. A codeword is dropped once
the buffer overflows. ``nsy_fsy`` coasts through the flush of a restart in
real time, and the catch-up or lead left after it covers only the change of
the pipeline latency across the restart, so a restart places a few words
above the read rate (one word per beat of 8 symbols of catch-up or lead in
DP-QPSK), as a slip advance does. Without the real-time coast the catch-up
of the whole restart lag (about 2,650 symbols at 3.6 GBaud) would fill the
array and drop codewords with ``m_axis_tready`` high.

AXI4-Stream
-----------

``m_axis_tvalid`` is low in reset. Once raised it stays high, with
``tdata``, ``tuser`` and ``tlast`` stable, until the beat is taken with
``m_axis_tready`` high. ``tuser`` bit 0 is set on the first beat of a
codeword, ``tlast`` on its last beat, and bits 33 to 2 carry the codeword's
frame number on every beat.

Status
------

.. list-table:: ``llr_sts_t``
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Width
     - Meaning
   * - ``snr``
     - 16
     - Same as ``llr_eq_snr``.
   * - ``drop_count``
     - 32
     - Codewords dropped because the FIFO was full, modulo 2^32.
   * - ``discard_count``
     - 32
     - Payload LLRs discarded at normal frame ends, at a flush that meets a
       frame's leftover and in ``DISCARD``, modulo 2^32.
   * - ``cw_count``
     - 32
     - Codewords committed to the FIFO, modulo 2^32.
   * - ``erased_symbol_count``
     - 32
     - Erased payload symbols, modulo 2^32 (see below).
   * - ``erased_frame_count``
     - 32
     - Frames placed wholly as erasures, modulo 2^32 (see below).

``cw_count`` changes on the edge that commits. ``drop_count`` and
``discard_count`` change one edge after the placement edge of their event,
which for a flush is the first edge with ``flush`` high.

The erased counts run from reset and are not cleared by a flush.
``erased_symbol_count`` counts payload symbols of one stream, so a DP lane
counts two. It adds every payload position placed with LLRs forced to 0
(``side.erase``, ``side.fade``, the unlock window or no estimate) and
every payload position filled by a skip, within a frame or over its end. The
zeros that close a codeword at an early frame end, a skip over 16 positions
or a flush are not counted, and neither are discarded lanes.
``erased_frame_count`` adds one when the placement of a frame ends (a lane
of another frame starts one, an idle lane ends it, or a flush closes it),
if at least one payload position of the frame was placed and every placed
one was forced to 0 or filled. Both change one edge after the placement
edge of their beat, and a frame closed by a flush counts one edge after the
first edge with ``flush`` high.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Path
     - Beats or cycles
   * - Input beat ``n`` to placement of its LLRs
     - 4 beats
   * - Block end to gain use
     - 12 beats
   * - Placement of the last LLR to the first beat of the codeword on the AXI
     - at least 4 cycles with an empty FIFO (write, read, buffer, output
       register)

The noise estimate has no feedback. The placement state (fill position, codeword
position and write buffer pointers) closes its loop in one beat.

Verification
------------

The testbench in ``dv/llr`` drives framed beats as ``nsy_fsy`` tags them and
computes the expected codewords with its own reference of the noise estimate,
the LLR scaling, the placement and the cutting, written from this chapter.
Delivered codewords must be the reference sequence in order with whole
codewords missing, and the missing count must equal the change of
``drop_count``. The reference also counts erased symbols and frames, and
each scenario compares them with the change of the two erased counts. The checker ``dv/checkers/nsy_llr_chk.sv`` asserts that no
transfer is offered in reset, that ``tvalid``, ``tdata``, ``tuser`` and
``tlast`` hold while stalled, that only a codeword's first beat carries the
start flag, that the writer moves only complete buffer beats and only into
free words, that the write buffer overflows only within 8 edges of an edge on
which the array lacked room, and the write buffer and FIFO pointer bounds.
The testbench
stops with a failed check after 250,000 clock cycles.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Checks
   * - N_cw = 16,384, DP-QPSK, F = 262,144, one beat per clock, tready high
     - The 63 codewords of a frame back to back with no drops, every codeword
       equal to the reference, leftover counted.
   * - SP-QPSK, F = 1,027, pilots at 16, erasures, one symbol step forward and
       one back, a slip
     - Zero LLRs for skipped payload, repeats ignored, no drops.
   * - SP-BPSK, pilots at 32, N_cw = 256, idle beats after two frames
     - Leftover discarded and counted, early end closed with erasures.
   * - SP-BPSK, F = 1,024, N_cw = 960, a slip over the last 5 symbols of
       the first frame, and SP-QPSK, F = 1,027, pilots at 16, N_cw = 64, a
       slip over the last 8 symbols
     - The codeword cut at the frame end is completed with erasures and
       delivered, the leftover discarded and counted.
   * - SP-BPSK, N_cw = 256, an unlock window open over the first frame, and
       a second one over 15 beats of the third frame that reaches the unit
       after 5 of them and ends 3 beats late
     - Erased codewords delivered whole with their frame numbers, the 5
       beats that passed before the window with their LLRs and the 3 that
       passed before its end as erasures, the noise estimate taken from the
       other beats.
   * - SP-BPSK, N_cw = 256, a fade of 150 beats over a whole frame with
       unresolved symbols 20 beats past it
     - Every frame delivered with its three codewords and continuous frame
       numbers, the frame inside the fade as erasures.
   * - DP-QPSK, N_cw = 1,024, tready low in about one cycle of four
     - Drops counted exactly, delivered codewords intact.
   * - DP-QPSK, F = 1,536, N_cw = 512, tready high, coast beats with a
       catch-up of 8 symbols (64 LLRs a beat) for 300 beats at 0.69 beats
       per clock and for 300 at one beat per clock, then 150 at one beat per
       clock with a slip on every fourth (96 LLRs)
     - No drops, every codeword equal to the reference, the frames inside the
       catch-ups delivered with their 11 codewords.
   * - SP-BPSK, F = 1,024, N_cw = 192, and SP-QPSK, F = 1,088, pilots at
       64, N_cw = 224, coast beats with a catch-up of 8 symbols over six
       frame ends, each skipping the last 4 positions of its frame, no slip
     - The skipped positions are filled, every frame leaves with all its
       codewords (5 and 9), and nothing is discarded.
   * - DP-QPSK, N_cw = 2,048, tready low for 2,500 cycles
     - Whole codewords dropped and counted, no partial codeword.
   * - DP-BPSK, N_cw = 256, flush inside a whole codeword
     - The open codeword completes with erasures and is delivered.
   * - DP-BPSK, N_cw = 4,096, longer than the 3,968 LLRs of a frame, flush
       after a normal frame end
     - The open codeword is the frame's leftover, it is discarded and
       counted, and nothing is delivered.
   * - DP-BPSK, N_cw = 4,096, F = 2,048, flush 100 beats into the first
       frame after a flush, and SP-QPSK, pilots at 16, F = 1,027,
       N_cw = 512, flush in the first frame after its three whole codewords
     - The leftover of the first frame is discarded and counted, nothing of
       it is delivered, and the whole codewords before it are delivered.
   * - SP-BPSK, F = 1,088, pilots at 64, N_cw = 256, flush in the fourth
       codeword of the first frame after a flush, and flush in its third
     - ``K`` is 1,008, so the fourth codeword is the leftover. It is
       discarded and counted, and the three codewords before it are
       delivered. The flush in the third codeword closes it with erasures
       and delivers it. A payload count without the pilots (1,024) would
       close the fourth codeword instead. ``cmp-llr`` makes the same two
       flushes in the first whole frame after reset against the model
       (cases ``flush_in_leftover_pilots`` and ``flush_in_codeword_pilots``)
       and checks that the model takes the intended path.
   * - SP-BPSK, F = 1,024, N_cw = 256, flush in a frame's leftover with
       ``frame_len`` 2,048 and ``n_cw`` 512 from the second flush clock,
       after a normal frame end, in the first frame after a flush, and in
       the first frame after a flush with pilots at 64
     - The leftover is judged with the old frame length, discarded and
       counted, the three whole codewords before it are delivered, and the
       frames of 2,048 symbols after the flush are placed with the new
       settings.

``cmp-llr`` runs the unit beside the model of ``dv/model``, with the FIFO
modelled at cycle level. Its cases ``coast_catch_up_dp_qpsk`` (0.69 beats
per clock, lags of 1,500 to 2,500 symbols) and ``coast_catch_up_full_rate``
(one beat per clock, pilots, a slip on about one catch-up beat in five) also
require that nothing is dropped, and ``coast_frame_ends_0`` and
``coast_frame_ends_1`` (SP-BPSK and SP-QPSK, coasts over frame ends with a
whole number of codewords in every frame) that nothing is dropped or
discarded.
