Interface
=========

Nisyros-DSP (``nsy_top``) is a single-clock receive chain. Converter words
enter ``nsy_ain`` and pass through ``nsy_ddc``, ``nsy_pol``, ``nsy_tr``,
``nsy_eq``, ``nsy_cfe``, ``nsy_cpe``, ``nsy_fsy`` and ``nsy_llr``, which
delivers 6-bit LLRs on an AXI4-Stream master. ``nsy_sup`` sequences
acquisition, fades and retunes. ``nsy_csr`` holds the APB4 registers and
interrupts. Each unit is specified in its own chapter under ``doc/units``.
The register map is in ``doc/registers.rst``.

Ports
-----

All ports are synchronous to the rising edge of ``clk`` (450 MHz nominal).

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Released internally through a
       two-stage synchronizer.
   * - ``adc_valid``
     - in
     - 1
     - All four lane words in ``adc_data`` are valid this cycle.
   * - ``adc_data``
     - in
     - 512
     - Lanes XI, XQ, YI and YQ (lane index 0 to 3), 16 samples each, two's
       complement. Lane ``L`` sample ``s`` is ``adc_data[128L + 8s +: 8]``.
       Sample 0 is the earliest.
   * - ``time_in``
     - in
     - 64
     - System time, sampled every cycle. Its units are the system's own.
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid.
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready.
   * - ``m_axis_tdata``
     - out
     - 192
     - 32 LLRs of 6 bits. LLR ``i`` is ``tdata[6i +: 6]``. LLR 0 is the first
       in the bit stream.
   * - ``m_axis_tuser``
     - out
     - 34
     - Bit 0 is codeword start, bit 1 is set when the beat holds at least one
       erased LLR, bits 33 to 2 are the frame number.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a codeword.
   * - ``paddr``
     - in
     - 16
     - APB4 byte address. Registers are 32-bit and word aligned.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write byte strobes.
   * - ``pprot``
     - in
     - 3
     - APB4 protection. Accepted and ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pready``
     - out
     - 1
     - APB4 ready. Low while the block is in reset.
   * - ``pslverr``
     - out
     - 1
     - APB4 error, on an unmapped address or an illegal access.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt causes.
   * - ``freq_report_valid``
     - out
     - 1
     - ``freq_report`` holds a new value.
   * - ``freq_report``
     - out
     - 32
     - Residual carrier offset, signed, in cycles per converter sample times
       2^32, for laser retuning. It is measured after the front NCO, so the
       carrier offset is ``NCO_FREQ`` plus ``SUP_SWEEP_OFFSET`` plus this
       value whenever ``SUP_STATE.HAND_BUSY`` is clear. Under lock
       ``nsy_sup`` moves the front NCO in steps of at most Rs/256 to keep this
       value small. ``SUP_STATE.FREQ_HELD`` is set while the value is held
       through a fade or a restart, and while it is extrapolated by the
       held rate of ``nsy_cfe`` in a fade at D = 16 to 64.
   * - ``stamp_valid``
     - out
     - 1
     - One pulse per frame start that nsy_fsy reports. Frames coasted
       through an outage are delivered without a stamp.
   * - ``stamp_frame``
     - out
     - 32
     - Frame number of the stamped frame.
   * - ``stamp_time``
     - out
     - 64
     - ``time_in`` of the DDC-output beat that held the frame's first symbol.
   * - ``stamp_frac``
     - out
     - 16
     - Fractional timing phase (mu) of the frame's first symbol, in units of
       2^-16 of a DDC-output sample.

Reset
-----

``rst_n`` is the only reset and resets the whole block, including every
register. It is asserted asynchronously and released two clock edges after
its rising edge. While the synchronized reset is asserted, no port accepts a
transfer: ``pready``, ``m_axis_tvalid``, ``irq``, ``freq_report_valid`` and
``stamp_valid`` are low, and ``adc_valid`` is ignored. A converter word and an
APB access presented in the first cycle after the synchronized reset is
released are both accepted. A reset in the middle of traffic discards every
beat in flight and every codeword in the output FIFO.

A flush, issued by ``nsy_sup`` on a retune or a loss of lock, clears datapath
and loop state in every unit without touching the registers. Codewords
already admitted to the output FIFO are still delivered after a flush. The
codeword open when the flush begins is completed with erasures to the length
it was opened with, even when the retune changes ``LLR_NCW``, and is delivered
with ``tlast``, unless it is being dropped at the output FIFO, in which case it
counts in the dropped codewords. A flush that meets the leftover of a frame
(the LLRs past its last whole codeword) discards it as a frame end would, and
its placed LLRs count in the discarded LLRs, also while it is being dropped
at the output FIFO. The nsy_llr chapter gives the rule.

Converter input
---------------

There is no backpressure at the input. A word is taken on each cycle with
``adc_valid`` high. The rate of valid words may be anything up to one per
cycle. Every unit advances only on valid beats, so the results do not depend
on the gaps between words.

AXI4-Stream output
------------------

The output follows AXI4-Stream. Once ``m_axis_tvalid`` is high it stays high
and ``tdata``, ``tuser`` and ``tlast`` stay stable until the beat is taken
with ``m_axis_tready`` high. Every codeword starts on a new beat with tuser
bit 0 set and ends on a beat with ``tlast`` set. A codeword of ``N_cw`` LLRs
is ``N_cw / 32`` beats.

The output FIFO holds 16,384 LLRs. A codeword becomes visible to the output
only when its last beat has been written. If the FIFO fills while a codeword
is being written, that whole codeword is dropped and counted, and the output
never carries a partial codeword. A stall of any length therefore never
stops the datapath.

APB4 slave
----------

Every access completes with zero wait states once reset has been released,
except a read of the equalizer tap window (``EQ_TAPS``), which takes one. A
transfer whose access phase is under way when reset is released takes one wait
state more.
An access to an unmapped address, a write to a read-only register or to the
capture window, a read of a write-only command register, a read of the
capture window while a capture is armed or triggered, and a write to the
equalizer tap window that leaves any of ``pstrb[2:0]`` low or meets a pending
load complete with ``pslverr`` high. A
failed write changes nothing and a failed read returns zero. ``pstrb``
selects the bytes written. ``pprot`` is ignored. Register classes and the
moment each setting takes effect are given in ``doc/registers.rst``.

When a register write and a hardware update meet on the same register in the
same cycle (for example clearing an interrupt status bit while its cause is
set again), the hardware update wins, so no event is lost.

A tunable register takes effect at a frame boundary: its new value reaches
the units in the cycle after the next rise of ``frame_start`` that ``nsy_fsy``
reports, or
two cycles after the write completes while ``nsy_fsy`` has no frame lock. A
tunable write that completes in the same cycle as a frame start is not taken
by that frame start. It stays pending, reads back at once, and takes effect at
the following frame start. Tunables written between two frame starts take
effect together. Mode registers wait for ``COMMAND.RETUNE``.

``COMMAND.SNAPSHOT`` copies the ten statistics counters of ``nsy_sup`` into
the ``STAT_*`` registers at the end of the cycle in which the write completes
and restarts the counters, so one snapshot is a consistent set, an event is
counted in exactly one snapshot, and the next read already returns the new
set.

Equalizer tap window
--------------------

nsy_eq offers the taps to the register file through ``csr_eq_tap``
(``eq_tap_req_t``) and ``eq_csr_tap`` (``eq_tap_rsp_t``). Reads come from a
snapshot of all 28 taps taken in one cycle, so a read is consistent while
adaptation runs. Writes go to a staging buffer, and a load copies all 28
staging entries into the taps with one beat. Where requests meet:

- A load and an adaptation update applied with the same beat: the load wins.
  That update and the updates still in flight from windows computed with the
  earlier taps (those queued for the next 8 beats, 9 in DP-BPSK) are
  discarded.
- A load and ``ortho``, or the Y row reload of the degenerate detector, with
  the same beat: the load wins for both rows. A load also clears the
  detector and the DP-BPSK separation statistic, so a reload noted before it
  never overwrites the loaded taps.
- A pending load and a flush: the flush sets the start taps and drops the
  load. The staging buffer keeps its content. A load requested in a flush
  cycle is ignored.
- A snapshot in a cycle that also accepts a beat or flushes: the snapshot
  takes the taps as they were before that beat or flush.
- A staging write in the cycle a load is applied: the load takes the entry
  before the write.

Software reaches the window through ``EQ_TAPS``, ``COMMAND.TAP_SNAP``,
``COMMAND.TAP_LOAD`` and ``EQ_TAP_STATUS`` (register chapter). A snapshot
command is taken in the clock after the write completes, so a read set up
after the command returns the new snapshot. A load command raises the request
in the clock after the write completes, and the load is applied with the first
beat that nsy_eq accepts after that clock. A retune or a loss of lock flushes
nsy_eq and drops a pending load, which sets ``EQ_TAP_STATUS.LOAD_DROPPED``.
Staging writes fail with ``pslverr`` while a load is pending, and so does a
staging write that leaves any of ``pstrb[2:0]`` low, at every index of the
window.

Capture taps
------------

The capture SRAM of ``nsy_csr`` takes its beats from five points of the chain,
selected by ``CAPTURE_CTRL.TAP``. Each tap is an existing beat between two
units, taken into ``nsy_csr`` without backpressure, with the valid of that
beat (``ain_csr_valid`` and so on). The capture keeps one stream
(``CAPTURE_CTRL.STREAM``) and drops the sideband. A row of the SRAM holds 16
entries, and ``CAPTURE_RAM`` word i is entry i.

.. list-table::
   :header-rows: 1
   :widths: 7 18 14 33 28

   * - TAP
     - ``nsy_csr`` port
     - Type
     - Beats
     - Row fill
   * - 0
     - ``ain_csr_beat``
     - ``smp_beat_t``
     - ``nsy_ain`` to ``nsy_ddc``, converter samples
     - one beat, 16 samples
   * - 1
     - ``ddc_csr_beat``
     - ``smp_beat_t``
     - ``nsy_ddc`` to ``nsy_pol``
     - one beat, 16 samples
   * - 2
     - ``pol_csr_beat``
     - ``smp_beat_t``
     - ``nsy_pol`` to ``nsy_tr``
     - one beat, 16 samples
   * - 3
     - ``tr_csr_beat``
     - ``t2_beat_t``
     - ``nsy_tr`` to ``nsy_eq``, T/2-spaced samples
     - one beat, 16 samples
   * - 4
     - ``cpe_csr_beat``
     - ``sym_beat_t``
     - ``nsy_cpe`` to ``nsy_fsy``, symbols after carrier recovery
     - two beats, 8 symbols each
   * - 5 to 7
     - none
     -
     - none
     - no row is written

At ``TAP`` 4 a row holds two symbol beats. Symbol j of the first beat is
entry j of the row and symbol j of the second beat is entry 8 + j, so entry
order is symbol order. The pairing restarts, and a pending half row is
discarded, in the clock in which an arm acts, in every clock of a flush of
the datapath, and in every clock in which ``TAP`` is not 4. A symbol beat
presented in such a clock fills the lower half of a new row. A half row that
is pending when the capture reaches done is discarded. The entries of a
capture are therefore consecutive ``nsy_cpe`` output symbols, except across a
flush. Two events inside the chain are not marked in the capture: a slip
drop of ``nsy_tr`` (8 symbols missing between two beats) and a change of the
``nsy_eq`` stream map (an exchange of the streams, or up to three symbols
repeated or dropped).

At taps 0 to 3 ``STREAM`` selects polarization X or Y, and Y carries zeros
from ``nsy_pol`` on in SP modes. At ``TAP`` 4 it selects output stream 0 or 1
of the ``nsy_eq`` stream map, which is zero on stream 1 in SP modes and
follows every change of the map during a capture.

Beats
-----

Beats travel between units as packed structs defined in ``nsy_pkg``. Inside a
beat, element 0 of every sample or symbol array is the earliest.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Beat
     - Type
     - Contents
   * - Sample beat
     - ``smp_beat_t``
     - 16 complex samples of 10 bits per rail for each of X and Y, with the
       sample sideband.
   * - T/2 beat
     - ``t2_beat_t``
     - 16 T/2-spaced samples per stream (8 symbols) from ``nsy_tr`` to
       ``nsy_eq``. Even elements are symbol centres.
   * - Symbol beat
     - ``sym_beat_t``
     - 8 complex symbols per stream, with the symbol sideband.
   * - Framed beat
     - ``frm_beat_t``
     - A symbol beat with frame number, symbol position of element 0 in the
       frame, a class per element and the tentative flag.

.. list-table:: Sample sideband ``smp_side_t``
   :header-rows: 1
   :widths: 15 10 75

   * - Field
     - Width
     - Meaning
   * - ``fade``
     - 1
     - The beat lies inside a fade window reported by ``nsy_sup``.
   * - ``marker``
     - 1
     - The front NCO frequency changed on this beat.
   * - ``tag``
     - 16
     - Converter-beat tag. ``nsy_ain`` counts valid converter beats from reset
       or flush, modulo 2^16.
   * - ``didx``
     - 8
     - DDC-output beat index, counted by ``nsy_ddc`` modulo 256.

.. list-table:: Symbol sideband ``sym_side_t``
   :header-rows: 1
   :widths: 15 10 75

   * - Field
     - Width
     - Meaning
   * - ``fade``
     - 1
     - As in the sample sideband.
   * - ``marker``
     - 1
     - As in the sample sideband.
   * - ``slip``
     - 1
     - 8 symbols were discarded just before this beat by the slip gate of
       ``nsy_tr``.
   * - ``erase``
     - 8
     - Per element, the symbol carries no usable information (unresolved
       phase, fade) and its LLRs are zero.
   * - ``tag``
     - 16
     - Converter-beat tag of the input beat holding symbol 0.
   * - ``didx``
     - 8
     - DDC-output beat index holding symbol 0.
   * - ``sidx``
     - 4
     - Sample index of symbol 0 within that DDC-output beat.
   * - ``mu``
     - 16
     - Fractional timing phase of symbol 0.

The stream exchange mark and the Y row reload mark are bits that travel
beside the symbol beat from ``nsy_eq`` through ``nsy_cfe`` and ``nsy_cpe`` to
``nsy_fsy``, valid with the beat they belong to. They are kept out of
``sym_side_t`` because no unit after ``nsy_fsy`` needs them.

.. list-table:: Stream exchange and reload marks
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Path
     - Meaning
   * - ``eq_cfe_exchange``
     - ``nsy_eq`` to ``nsy_cfe``
     - Set on the first beat in a DP mode whose output streams are exchanged
       against the beat before it, as defined in the ``nsy_eq`` chapter.
   * - ``cfe_cpe_exchange``
     - ``nsy_cfe`` to ``nsy_cpe``
     - The same bit, delayed with its beat.
   * - ``eq_cfe_reload``
     - ``nsy_eq`` to ``nsy_cfe``
     - Set on the first output beat computed with a reloaded Y row, as
       defined in the ``nsy_eq`` chapter.
   * - ``cfe_cpe_reload``
     - ``nsy_cfe`` to ``nsy_cpe``
     - The same bit, delayed with its beat.
   * - ``cpe_fsy_exchange``
     - ``nsy_cpe`` to ``nsy_fsy``
     - Set with output beat n when the crossing bit of beat n differs from
       that of beat n - 1, so the mark leaves with the beat it came with.
   * - ``cpe_fsy_reload``
     - ``nsy_cpe`` to ``nsy_fsy``
     - Set with output beat n when input beat n carried the reload mark.

Fade windows
------------

``nsy_sup`` reports a fade as a window of converter-beat tags
(``fade_t``: ``active``, ``onset``, ``ended``, ``finish``). A beat with tag
``t`` is faded when ``active`` is set, ``t - onset`` taken modulo 2^16 is
below 2^15, and not (``ended`` is set and ``t - finish`` modulo 2^16 is below
2^15). Each unit evaluates this test as a beat passes, so beats that left
earlier units before the decision are still marked.

The test orders tags only within half the tag range, 32,768 converter beats.
A fade can last far longer, so while a fade is active and not ended,
``nsy_sup`` moves ``onset`` forward whenever the newest converter tag is
24,576 or more beats after it, to 16,384 beats before the newest tag. Every
beat still in flight is less than 16,384 converter beats older than the
newest one (the longest path, at D = 64, is about 8,400), so it still tests
as faded.

``nsy_sup`` reports the spans in which a loop was unlocked to ``nsy_llr`` in
the same form (``sup_llr_ctl.unlock``), with the same test and the same onset
rule. ``nsy_llr`` erases a beat that tests inside the unlock window or the
fade window.

Arithmetic conventions
----------------------

Phases are unsigned 16-bit fractions of a turn (2^16 is 2π). Numerically
controlled oscillators are 32-bit. A rounded right shift by ``k`` adds
2^(k-1) and then shifts arithmetically. Saturation to ``W`` bits is symmetric,
to ±(2^(W-1) - 1). A unit chapter states where it departs from these rules.

Frame format
------------

A frame is ``F`` symbols long, any length from 1,024 to 262,144. Symbols 0
to 63 are the preamble. With pilots on at spacing ``P`` (16 to 4,096),
symbol ``64 + kP`` is a pilot for every ``k >= 0`` inside the frame. Every
other symbol is payload.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Definition
   * - Preamble
     - Symbol ``k`` carries bit ``k`` of the 64-bit pattern. SP modes send
       pattern A. DP modes send pattern A on X and pattern B on Y.
   * - Pattern A reset value
     - ``64'h9e1a_6a80_fd12_38de``
   * - Pattern B reset value
     - ``64'hb245_ce68_5845_4075``
   * - Pilot bits
     - PRBS-15, x^15 + x^14 + 1, in Fibonacci form, restarted at every frame.
       Stream X starts from seed ``15'h0001`` and stream Y from ``15'h5555``.
       The output bit is the last stage, and the register shifts once per
       pilot.
   * - Bit to symbol
     - Bit 0 maps to +1 and bit 1 to -1. BPSK uses the real axis. QPSK
       preamble and pilot symbols use the diagonal, (1 + j)/√2 times that
       sign.
   * - Payload bits
     - BPSK carries one bit per symbol on I. QPSK carries two bits per
       symbol, the first on I and the second on Q, each mapped as above (Gray
       mapping). In DP modes, for each symbol time the bit stream takes the
       bits of X and then the bits of Y.

The preamble patterns were chosen by a seeded search
(``dv/scripts/preamble_search.py``) for a peak aperiodic autocorrelation
sidelobe of 7 for each pattern and a peak cross-correlation of 14 between
them.

Soft output
-----------

An LLR is the rounded and saturated value of log(P(b = 0) / P(b = 1)) scaled
as ``nsy_llr`` specifies, so a positive LLR favours bit 0. LLRs are 6-bit
two's complement, saturated to ±31. Zero marks an erasure. Erased, unresolved,
faded and slipped symbols give zero LLRs. So does every symbol taken while
any of the timing, CMA, frequency and VV lock flags of ``nsy_sup`` was clear,
as the unlock window marks it. After a reset, a retune or a clear of
``CTRL.ACQ_EN`` no codeword of the new acquisition leaves the block before
carrier lock. Codewords committed before the flush, and the codeword the
flush closes, are still delivered (nsy_llr chapter). The first frame detected
in SUP_FRAME is delivered at once, and its symbols carry LLRs only where those
flags are set. A frame detected earlier is not delivered, unless its
placement starts within 16 payload positions when the flush ends, in which
case it is delivered with the positions before that start as erasures. The
payload lanes of an undelivered frame that arrive after the flush ends count
in ``LLR_DISCARD_COUNT``. The first delivered frame can therefore be frame 1
or later. The ``nsy_sup`` chapter states how closely the window follows the
flags and the restart that keeps the frame count.

The payload LLRs of a frame, in bit-stream order, are cut into codewords of
``N_cw`` LLRs (a multiple of 32, from 32 to 16,384), starting at the frame's
first payload LLR. LLRs left over at the end of a frame are discarded and
counted. Payload symbols lost to a slip, including a slip over the end of a
frame, give zero LLRs in their places, so a codeword cut by a slip is
completed with erasures. Every output beat belongs to one codeword and carries the frame
number of that codeword. A frame lost to a fade is still delivered, as
codewords of zero LLRs with the frame's own number.

Modes
-----

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Mode
     - Code
     - Streams
   * - SP-BPSK
     - 0
     - One polarization combined by ``nsy_pol`` onto stream X. Stream Y
       carries zeros from ``nsy_pol`` on.
   * - SP-QPSK
     - 1
     - As SP-BPSK.
   * - DP-BPSK
     - 2
     - X and Y pass ``nsy_pol`` unchanged and are separated by ``nsy_eq``.
   * - DP-QPSK
     - 3
     - As DP-BPSK.

The decimation ``D = 2^n`` (``n`` = 0 to 6) is chosen so that ``nsy_tr`` sees
2 to 4 samples per symbol. The symbol rate range is therefore 1.8 to 3.6
GBaud at ``D = 1``, halving with each step of ``n`` down to 28.125 MBaud at
``D = 64``.

Capacity limit
--------------

The chain carries at most one 8-symbol beat per clock, which is 3.6 GBaud at
450 MHz. A transmitter at 3.6 GBaud whose clock runs fast of the receiver's
exceeds that. ``nsy_tr`` then discards exactly 8 symbols through its slip gate
whenever its repacker reaches the high-water mark, sets ``slip`` on the next
beat, and the symbols become erasures. At +50 ppm this is about one beat in
20,000, or 5·10^-5 of the symbols.

While the frame is locked, ``nsy_fsy`` tells the slip gate when the beat it
would cut lands within 128 symbols of a preamble (``fsy_tr_defer``), and the
gate defers the drop until that zone has passed unless the repacker fill
would exceed its bound. A drop therefore does not blind a preamble check at
rates up to +50 ppm.

Phase references
----------------

``nsy_cpe`` takes the absolute carrier phase from the preamble and, with
pilots on, from every pilot. ``nsy_fsy`` reports each tagged pilot to
``nsy_cpe`` as the product of the received symbol and its conjugate
reference (``fsy_cpe_ref_t``). One pilot resolves the phase after
acquisition or a fade. While tracking, a cycle slip is corrected only from
the sum of four pilots, on a beat that carries the slip flag of
``cpe_sts_t`` and is counted in ``slip_count``. Symbols between a slip and its
correction keep the wrong rotation, and symbols from a fade to the next
resolution are erased. The ``nsy_cpe`` chapter gives the rule.

A stream exchange does not unresolve the phase, because ``nsy_cpe`` keeps the
state of each polarization across it. The phase of an output stream of
``nsy_cpe`` therefore jumps on the beat where the streams change places, and
that beat carries no slip flag. A property on the unwrapped phase after
``nsy_cpe`` holds per polarization, not per output stream.

The exchange mark travels with its beat through ``nsy_cfe`` and ``nsy_cpe``
to ``nsy_fsy``, which ends its own correction of the exchange on the marked
beat. The streams therefore leave ``nsy_fsy`` in the right order for every
value of ``FSY.MAP_LEAD``. The field only sets the end of the correction of a
map request that changes the delays without an exchange. Its reset value of
48 is the pipeline latency, and another value leaves up to
``|MAP_LEAD - 48|`` beats with one stream shifted by up to three symbols
against the other.

In DP modes ``nsy_fsy`` resolves the streams from a preamble that shows
pattern A on one stream and pattern B on the other within three symbols of
it, which tells the order, the relative delay and the rotation of both, or
from a degenerate pair as its chapter states. A preamble with pattern A on
one stream and no pattern B on the other hands nothing over, so streams that
are unresolved after an acquisition, a fade or a reload stay erased until a
preamble is found on both, and streams already resolved keep their rotation
and map.

A fade can shift the symbol timing by one symbol. With pilots on, the pilot
alignment check of ``nsy_fsy`` finds the shift over 8 pilots and steps the
frame position. Until then a pilot report could sit on a data symbol, so
``nsy_fsy`` sends the first report after a fade (one pilot cannot tell the
offsets apart) and later reports of the check only while the check's sums
favour no shift. When the check steps the position, ``nsy_cpe`` returns to unresolved and
``nsy_fsy`` erases the beats that had already passed it, so the rotation
taken from the first report does not outlast the check. The streams are then
erased until the first pilot report after the step. A fade that does not
shift the timing resolves at the first pilot.
