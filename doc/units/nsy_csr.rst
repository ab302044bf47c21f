nsy_csr
=======

nsy_csr is the APB4 slave of the block. It holds every programmable setting
of the datapath units and of nsy_sup, drives them as one packed struct
(``csr_all_cfg``, type ``nsy_cfg_t``), returns the status and statistics of
every unit, and collects interrupt causes into a level interrupt. The
register map, with offsets, fields, reset values and the struct field that
each register field drives, is given in the register chapter
(``doc/registers.rst``) and in the table ``sw/nsy_regs.yaml`` behind it.

Settings are stored as 32-bit words. Each field of ``nsy_cfg_t`` is a slice of
one word, so every output field is a flop with no logic behind it. Mode and
tunable words have a pending and an active copy, and control words a single
copy. The equalizer tap window passes reads and writes to the snapshot and
staging buffer of nsy_eq.

Ports
-----

======================  =====  =================  ===========================================
Port                    Dir    Type               Meaning
======================  =====  =================  ===========================================
``clk``                 in     logic              450 MHz clock
``rst_n``               in     logic              asynchronous reset, active low
``paddr``               in     logic [15:0]       byte address, bits 1 and 0 ignored
``psel``                in     logic              select
``penable``             in     logic              access phase
``pwrite``              in     logic              write when high
``pwdata``              in     logic [31:0]       write data
``pstrb``               in     logic [3:0]        write byte strobes
``pprot``               in     logic [2:0]        protection, accepted and ignored
``prdata``              out    logic [31:0]       read data
``pready``              out    logic              transfer completes
``pslverr``             out    logic              transfer failed
``irq``                 out    logic              level interrupt
``csr_all_cfg``         out    ``nsy_cfg_t``      every setting, and the ``retune`` pulse
``ain_sup_sts``         in     ``ain_sts_t``      unit status, read through the status
...                                               registers
``llr_sup_sts``         in     ``llr_sts_t``
``sup_csr_sts``         in     ``sup_sts_t``      sequencer status, statistics and events
``ain_csr_valid``       in     logic              capture tap 0, the output beats of nsy_ain
``ain_csr_beat``        in     ``smp_beat_t``
``ddc_csr_valid``       in     logic              capture tap 1, the output beats of nsy_ddc
``ddc_csr_beat``        in     ``smp_beat_t``
``pol_csr_valid``       in     logic              capture tap 2, the output beats of nsy_pol
``pol_csr_beat``        in     ``smp_beat_t``
``tr_csr_valid``        in     logic              capture tap 3, the output beats of nsy_tr
``tr_csr_beat``         in     ``t2_beat_t``
``cpe_csr_valid``       in     logic              capture tap 4, the output beats of nsy_cpe
``cpe_csr_beat``        in     ``sym_beat_t``
``csr_eq_tap``          out    ``eq_tap_req_t``   equalizer tap window request
``eq_csr_tap``          in     ``eq_tap_rsp_t``   tap snapshot entry and load state
``sup_csr_eq_flush``    in     logic              the flush of nsy_eq as registered at its input
                                                  (``eq_csr_flush``), which also restarts the symbol
                                                  pairing of the capture
======================  =====  =================  ===========================================

APB transfers
-------------

Every transfer takes a setup clock and one access clock, with no wait state,
except a read of the equalizer tap window, which takes one wait state. In each
clock in which ``psel`` is high, ``pready`` is low and no tap window read is
waiting, the slave decodes ``paddr`` and ``pwrite``, samples the read value and
the error flag into registers and raises ``pready`` for the next clock, or for
the clock after it for a tap window read. A transfer completes
in the clock in which ``psel``, ``penable`` and ``pready`` are all high.
``prdata`` and ``pslverr`` are valid in that clock, a write is applied at its
end, and ``pready`` is low again in the next clock. ``pready`` is therefore
high only in access clocks. ``pwdata`` and ``pstrb`` are taken in the
completing clock, and ``pprot`` is never looked at.

A transfer fails, with ``pslverr`` high in its completing clock, on any of:

- an address with no register, which includes every reserved area,
- a write to a read-only register,
- a read of the write-only ``COMMAND`` register,
- a write to ``CAPTURE_RAM``, and a read of it while the capture is armed or
  triggered.
- a write to ``EQ_TAPS`` with any of ``pstrb[2:0]`` low, or while
  ``EQ_TAP_STATUS.LOAD_PENDING`` reads one.

A failed write changes nothing and a failed read returns zero. ``prdata`` is
zero in every clock that does not complete a read.

A write is visible to a read whose setup clock follows the write's completing
clock, so back-to-back transfers see each other in order. A status value is
the one present in the clock before the completing clock. When a write to
``IRQ_STATUS`` and a new interrupt cause meet in one clock, the cause wins and
the bit stays set.

Effect of a write
-----------------

A write to a control register changes ``csr_all_cfg`` in the clock after the
completing clock. A write to a mode or tunable register changes only the
pending copy, which is what a read returns.

The active copy of every tunable word is loaded from its pending copy at the
end of each clock in which ``fsy_sup_sts.locked`` is low or
``fsy_sup_sts.frame_start`` rises (it is high and was low in the clock
before). nsy_fsy holds ``frame_start`` for a whole beat, so the rise is the
frame start clock. While nsy_fsy has no frame lock, a tunable
write therefore reaches ``csr_all_cfg`` two clocks after its completing clock.
Under frame lock it reaches ``csr_all_cfg`` in the clock after the first frame
start reported after its completing clock, and every tunable written in
between changes in that same clock. A write that completes in the clock of a
frame start misses that frame start and waits for the next one, and so does a
write that completes while ``frame_start`` stays high after its rise. The
units sample the new values on their own beats as their chapters state, and
the units ahead of nsy_fsy, which carry no frame timing, see a change at the
beat they hold at that time. A change that needs a flush (mode, decimation,
symbol rate and the other mode registers) waits for ``COMMAND.RETUNE``
instead. Frame length, pilots and the codeword length are mode registers,
because nsy_fsy, nsy_cpe and nsy_llr take them as static between flushes.

A write of one to ``COMMAND.RETUNE`` (with ``pstrb[0]`` set)
raises ``csr_all_cfg.retune`` for exactly the clock after the completing
clock. Every pending mode word is copied to a stage register at the end of
the clock after the pulse, and the stage to the active copy at the end of the
second clock after that. The new mode fields therefore appear on
``csr_all_cfg`` five clocks after the completing clock, which is the third
clock in which nsy_sup holds every flush high and the second clock of the
flush that every unit registers at its input, so no unit sees a mode change
outside its own flush. The units run one clock into the flush of nsy_sup,
and the status they report from that clock reaches nsy_sup in the second
flush clock, where the frequency report and the frame stamps still meet the
old fields. nsy_llr closes its open codeword with erasures in its first flush
clock with the length ``LLR_NCW`` gave it when it was opened. The flush lasts
256 clocks. A mode write that completes in the clock of the copy to the stage (the second
clock after the command completes, the earliest for a back-to-back transfer)
or later stays pending for the next retune. nsy_sup then
reacquires. The datapath units sample the fields on their own beats as their
chapters state.

``COMMAND.SNAPSHOT`` is decoded in the setup clock of the write, so
``csr_all_cfg.stats_snapshot`` is high for exactly the completing clock, and
nsy_sup copies its statistics at the end of that clock. A read whose setup
clock follows the completing clock returns the new snapshot. A write of both
command bits raises ``retune`` and ``stats_snapshot`` in their own clocks. A
snapshot write caught by reset in its access phase takes no snapshot during
reset and is decoded afresh when it completes after reset.

Interrupts
----------

``IRQ_STATUS`` collects the twelve causes listed in the register chapter. A cause
sets its bit at the end of the clock in which it is seen, and a write of one
clears it. ``irq`` is a register, high in the clock after any bit of
``IRQ_STATUS`` and its bit of ``IRQ_ENABLE`` are both set.

Capture
-------

The capture SRAM holds 8,192 complex samples or symbols of one stream of one
tap point, as 512 rows of 16 entries, in a single-port ``nsy_ram_sp`` of
512 x 320 bits. ``CAPTURE_CTRL.TAP`` and ``STREAM`` select the beats and the
stream. Only the sample and symbol arrays are kept, at 10 bits per rail, and the
sidebands are dropped. The capture keeps up at one beat per clock. The tap
points, the fill of a row at each tap and the pairing of symbol beats at
``TAP`` 4 are given in ``doc/interface.rst`` (Capture taps). The pairing is
one flop that marks an open lower half. It toggles on every valid
``cpe_csr_beat``, and in a clock in which ``COMMAND.ARM`` acts or
``sup_csr_eq_flush`` is high it is taken as clear before that beat. It is
held clear while ``TAP`` is not 4.

The clock of a row is the clock in which its last tap beat is presented (the
second symbol beat at ``TAP`` 4). A row of clock c is written in clock c + 1
if the capture is armed or triggered in clock c + 1. ``COMMAND.ARM`` arms the
capture in the clock after its completing clock (clock A), so the first row
of the new capture is the first row of clock A or later. A row of clock
A - 1 is still written in clock A if the capture was armed or triggered, and
it belongs to the previous capture. It advances the ring position but is not
counted by the new capture. Rows are written in a ring,
continuing from the row after the last one written, and the rows written
since the arm are counted up to 512. A
trigger in clock T moves the capture to triggered. The rows of clocks A to
T - 1 are the pre-trigger rows, and the capture keeps the newest
p = min(``PRE``, rows written) of them. It then writes 512 - p more rows, from
the row of clock T on. The state becomes done at the end of the clock that
writes the last row, so the first clock with ``STATE`` at 3 follows the last
write, and the ``CAPTURE`` interrupt cause is set at the end of the clock
after it. ``CAPTURE_STATUS.START`` is set at
the trigger to 16 times the ring row of the oldest kept row, so entry k of the
capture (k = 0 being the oldest) is ``CAPTURE_RAM`` word (``START`` + k) mod
8,192.

At ``TAP`` 4 a trigger can fall between the two beats of a row. The lower half
of the first post-trigger row then holds symbols presented before clock T.
``CAPTURE_STATUS.HALF`` is set at the trigger when the pairing holds a lower
half in clock T, and cleared by the next arm, so the first symbol presented
in clock T or later is entry 16p + 8 x ``HALF`` of the capture.

A trigger is ``COMMAND.TRIGGER`` (in the clock after its completing clock),
``sup_csr_sts.ev_fade_on`` with ``TRIG_FADE`` set, or ``sup_csr_sts.ev_loss``
with ``TRIG_LOSS`` set. Triggers count only while armed, and an arm in the same
clock as a trigger wins. An arm while triggered or done starts a new capture.
An arm while ``TAP`` is 5 to 7 returns the capture to idle in clock A, so it
can be used to abandon a capture and read the window again. A capture that is
armed or triggered when ``TAP`` is changed to 5 to 7 writes no more rows and
holds its state until the next arm, also after ``TAP`` returns to 0 to 4. The
row of the clock before the change is still written. The hold ends in clock A
of the next arm, so a row of clock A is the first row of the new capture, as
after any other arm.

The RAM is written only while armed or triggered, and the slave reads it only
in the other states. A read of ``CAPTURE_RAM`` issues the RAM read in its setup
clock and drives ``prdata`` from the RAM output in its access clock. A read
while the capture is armed or triggered fails with ``pslverr`` and returns
zero, and so does every write to the window. An arm that meets a read in its
setup clock does not disturb the read, because the first write comes a clock
later. A change of ``TAP`` or ``STREAM`` while armed changes the beats captured
from the next tap beat on. A row can then mix the old and new selection, and
software should change them only while the capture is idle or done.

Equalizer tap window
--------------------

An access to ``EQ_TAPS`` loads ``csr_eq_tap.index`` (``paddr[7:3]``) and the
rail (``paddr[2]``) into registers in every clock in which it is decoded, that
is its setup clock and the wait state after a reset. nsy_eq registers the
entry of the index it is shown, so ``eq_csr_tap.data_re`` and ``data_im`` carry
in each clock the entry of the index of the clock before. A read therefore
holds ``pready`` low for one wait state after its setup clock, takes
``data_re`` or ``data_im`` in the clock that completes it and returns it
sign-extended, in the way a capture read takes the RAM output. A write that
completes in clock c drives ``csr_eq_tap.write`` for its rail, with
``pwdata[23:0]`` on both data fields, in clock c + 1, so the staging entry
changes at the end of c + 1. ``COMMAND.TAP_SNAP`` and ``TAP_LOAD`` raise
``csr_eq_tap.snap`` and ``load`` for the clock after the completing clock, as
``ARM`` does. A snapshot is therefore taken before any read set up after the
command, and every staging write completed before a load command is in the
load.

``EQ_TAP_STATUS.LOAD_PENDING`` is ``eq_csr_tap.load_pending`` or'ed with the
``load`` pulse outside a flush clock, because nsy_eq shows a load as pending
only from the clock after the pulse and ignores a pulse in a flush clock. A
status read set up in the clock after the command would otherwise miss it.
``LOAD_DROPPED`` is set at the end of every clock in which
``sup_csr_eq_flush`` is high while a load is pending or requested, and
cleared by the next ``load`` pulse outside a flush clock. The pending status
also blocks staging writes, which fail while it reads one.

Reset
-----

Reset sets every register to its reset value (pending and active copies
alike), clears ``IRQ_STATUS``, ``irq``, ``retune`` and the ``STAMP_TIME_HI``
hold register, returns the capture to idle with its ring position at row 0, clears the tap
window request, and holds ``pready`` low. The capture SRAM keeps its content. The first clock after reset is a
valid setup clock, so a transfer that starts there completes in the second
clock.

A transfer caught by reset in its access phase is held with ``pready`` low
during reset. If the master keeps it going, the slave treats the first clock
after reset as a wait state, in which it decodes the transfer afresh, and
completes it in the second clock against the reset values. A tap window read
caught this way takes its own wait state as well and completes in the third
clock. Apart from the wait state of a tap window read, these are the only wait
states the slave inserts.

Adding a field
--------------

A new field of a unit's ``*_cfg_t`` takes one line in the field map of
``nsy_csr`` (the struct field taken from a slice of a word) and one row in the
register table, plus the word's mask and reset value if it shares a word, or
one line in the word list if it needs a new word. The csr testbench reads the
struct bodies in ``nsy_pkg.sv`` and fails if any field of ``nsy_cfg_t`` has no
register.

Timing
------

The read path is a decoder and an AND-OR multiplexer over all register words,
registered in the setup clock, so it has a full clock before ``prdata``. The
write path is a decoded enable per word. ``csr_all_cfg`` comes straight from
flops.

Two read paths are not registered in nsy_csr and reach ``prdata`` in the
completing clock: the capture RAM output, and the tap window entry. The RAM
output is a register to output path, which ``syn/constraint.sdc`` gives 70 %
of the clock through the output delay set on every output. The tap window
entry comes from the read register of nsy_eq, which the 32-way snapshot
multiplexer feeds from the index register of nsy_csr in the wait state. In a
unit run the multiplexer is an input to register path of nsy_eq, and the rail
select and sign extension an input to output path of nsy_csr, so both are
timed within the units.

Verification
------------

The testbench in ``dv/csr`` takes addresses, reset values, field masks and
access types from the generated header, so the hand-written register file is
checked against the register table. The APB protocol checker
``dv/checkers/nsy_csr_chk.sv`` is bound to the slave in every test.

================================  ================================================
Case                              Checks
================================  ================================================
reset values                      every readable register reads its table reset
read and write masks              all-ones and all-zeros writes read back as the
                                  field mask and zero, for every rw register
byte strobes                      each single-byte ``pstrb`` changes only its byte
field map                         a write of a register field appears on its
                                  ``csr_all_cfg`` field and nowhere else
mode class and retune             a mode write is invisible on ``csr_all_cfg``
                                  until ``RETUNE``, then appears four clocks
                                  after a one-clock ``retune``; mode writes
                                  completing two and three clocks after the
                                  command wait for the next retune
tunable shadows                   with frame lock, every tunable waits for a
                                  frame start and appears in the clock after
                                  it while control words apply at once, a write
                                  in the clock of a frame start waits for the
                                  next one, a frame start held for five clocks
                                  applies once at its rise, and without frame
                                  lock a tunable
                                  appears exactly two clocks and a control word
                                  one clock after the completing clock
snapshot command                  ``stats_snapshot`` high in exactly the
                                  completing clock of the command, not without
                                  ``pstrb[0]``, one clock long
capture                           seven or more captures with random tap beats at about
                                  three beats in four clocks (one in two at
                                  tap 4): tap 1 stream Y
                                  with a software trigger and a pre-trigger of
                                  100 rows, all 8,192 samples read back; tap 3
                                  with a fade trigger and no pre-trigger; tap 0
                                  with a disabled loss trigger that must not
                                  fire, then a software trigger with a
                                  pre-trigger of 511 rows; tap 2 with a fade
                                  trigger; tap 4 stream Y with a software
                                  trigger and a pre-trigger of 200 rows, all
                                  8,192 symbols read back; tap 4 stream X with
                                  a fade trigger and a pre-trigger of 511 rows
                                  and tap 4 stream Y with a pre-trigger of 20
                                  rows, both with random flushes; then up to
                                  40 more at tap 4 until an arm meets a symbol
                                  beat with a half row open; at least one
                                  flush with a half row open and one trigger
                                  inside a row must occur, and ``HALF`` is
                                  checked in every capture; an arm at tap 5
                                  must leave the capture idle with the window
                                  readable; a capture held at tap 7 must stay
                                  armed, and the next one, armed at tap 1
                                  with a pre-trigger of 511 rows, must start
                                  with the first beat at or after its arm
                                  clock;
                                  each with ``START``, the done state
                                  and interrupt, a failing read and write while
                                  armed, and 400 random entries against the
                                  beats seen by the testbench, which pairs the
                                  symbol beats from the arm clock on
errors                            ``pslverr`` on unmapped and reserved addresses,
                                  on a write to a read-only register and on a read
                                  of ``COMMAND``, with nothing changed
interrupts                        causes set status bits, write-one-to-clear,
                                  enable gates ``irq``, a cause in the clearing
                                  clock wins
status                            each status register returns its driven field,
                                  ``STAMP_TIME`` halves are consistent
back to back                      a read whose setup clock follows a write's
                                  completing clock returns the written value
random traffic                    400 reads and writes with random strobes
                                  against a register model
tap window                        a read of every word takes one wait state
                                  and returns the snapshot entry that the
                                  testbench registers for the index on
                                  ``csr_eq_tap``, sign-extended, zero for
                                  indices 28 to 31; a write appears on
                                  ``csr_eq_tap`` for one clock after the
                                  completing clock with its rail, index and
                                  data; ``TAP_SNAP`` and ``TAP_LOAD`` pulse
                                  for one clock after the completing clock; a
                                  write with a low ``pstrb[2:0]`` bit or while
                                  a load is pending fails; 0x00800000 and
                                  0xFF800000 are written as 0x800001;
                                  0x10FC is mapped and 0x1100 fails;
                                  ``LOAD_PENDING`` follows the pulse and
                                  ``load_pending``, but not a pulse in a flush
                                  clock; ``LOAD_DROPPED`` is set by a flush
                                  meeting a pending or requested load and
                                  cleared by the next request
first clock after reset           a transfer whose setup clock is the first clock
                                  after reset completes with zero wait states
reset in mid-access               ``pready`` stays low during reset, the transfer
                                  completes after reset with one wait state, and
                                  a tap window read completes after two and
                                  returns the entry of its own index
================================  ================================================

The checker asserts that ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` stay
stable from the setup clock to completion, that ``penable`` follows a setup
clock, that ``pready`` rises in the clock after a setup clock, or one clock
later for a tap window read, that ``pready`` is low during reset and outside
access clocks, and that
``pslverr`` and ``prdata`` are zero outside completing clocks. It also asserts that the
tap window ``snap``, ``load`` and ``write`` fields each last one clock and
that ``write`` never sets both rails. A second checker, bound to the capture block, asserts that
the capture RAM is never read and written in one clock, that it is read only
while the capture is idle or done, and that the done pulse lasts one clock and
comes with the done state. At ``TAP`` 4 it asserts that a row closes only on a
valid symbol beat that follows an unpaired one outside an arm clock, and that
an arm leaves the pairing open exactly when a symbol beat came with it. At
``TAP`` 5 to 7 no row is ever closed.
