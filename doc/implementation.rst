Implementation
==============

The block is synthesized and laid out with the OpenROAD flow on ASAP7 from
``syn/config.mk`` and ``syn/constraint.sdc``. The clock is 2,222 ps (450 MHz).
Setup is timed at the slow corner (SS libraries, ``WC``) and hold at both
corners, with the fast corner (FF libraries, ``BC``) added for layout. Every
data port carries an input or output delay of 30 % of the period as its
maximum and 20 ps as its minimum, taken from the clock as it arrives at a
register of the unit (``-reference_pin``). At the top the neighbouring units
launch and capture on the same balanced clock tree, so a port delay counted
from the ideal clock edge would credit a unit's own insertion delay to its
input paths and turn every input into a hold violation once the clock is
propagated. Every input is driven by a library register output
(``DFFHQNx1_ASAP7_75t_R``), and every output drives 6.4 fF, four inverter
inputs and some wire.

The raw reset input of ``nsy_top`` is the only false path, because it is
released through ``nsy_rst_sync``. The ``rst_n`` port of a unit is the output
of the synchronizer's second flop, so it carries the delay of a register
output (90 ps maximum, 20 ps minimum), and the recovery and removal checks of
every flop it resets are timed and reported. Before placement the clock is
ideal and only data pins are timed, because the resets are not yet buffered.
No path is declared multicycle.

=============================  ===================================================================
Target                         Result
=============================  ===================================================================
``make synth DESIGN=<unit>``   flow synthesis, then ``syn/synth_timing.tcl`` in OpenSTA: cells, the
                               worst setup slack of the clock group with the three worst paths,
                               and the worst register-to-register path apart. A failed timing run
                               fails the target
``make pnr DESIGN=<unit>``     the whole flow to a routed unit, then ``make pnr-report``
``make pnr-report``            ``syn/pnr_corners.tcl`` on the routed unit with its extracted
                               parasitics, worst setup, hold, recovery and removal slack at each
                               corner, and ``syn/pnr_table.py``, which adds standard cells,
                               macros, area, utilization, router DRC count and antenna violations
                               from the flow's reports. It fails on any negative slack, DRC or
                               antenna violation, and on any report that is missing or unparsed
``make test-csr-netlist``      the synthesized netlist of nsy_csr in simulation (verification
                               chapter)
=============================  ===================================================================

The register-to-register figure decides timing inside a unit. A path
from a unit port carries the 30 % port budget, while at the top it starts or
ends at a register of the neighbouring unit.

Unit boundaries
---------------

A unit input that comes from a register of ``nsy_csr`` or ``nsy_sup`` and
fails the port budget is registered at the unit input, which also suits the
wire length between units of this size. The unit chapters state on which beat
each control then applies.

==========  =======================================  ==================================================
Unit        Registered input                         Path that failed the port budget before
==========  =======================================  ==================================================
nsy_ain     ``csr_ain_cfg``                          into the I/Q phase product, -49.9 ps
nsy_ddc     ``csr_ddc_cfg``                          into the gearbox scale, -118.7 ps
nsy_tr      ``sup_tr_fade``                          into the loop integrator, -116 ps
nsy_cpe     ``csr_cpe_cfg``                          into the register-file tiles, -352.4 ps
nsy_fsy     ``csr_fsy_cfg``                          into ``fsy_tr_defer``, -62 ps
nsy_fsy     ``coast_rate`` and ``coast_shift`` of    into the gap product of the flywheel, -531.2 ps
            ``sup_fsy_ctl``                          (79da5fa)
nsy_llr     ``sup_llr_ctl``, ``csr_llr_cfg``,        into the FIFO tiles, -144.6 ps
            ``csr_llr_mode``
nsy_sup     ``csr_sup_cfg.sup``                      ``holdover_max`` into the loss count, -138.3 ps
nsy_ain to  ``flush`` of ``sup_*_ctl``, in nsy_fsy   not timed, one nsy_sup flop drove every state flop
nsy_fsy     with ``keep``                            of these units
==========  =======================================  ==================================================

nsy_llr registers its mode and configuration with the controls, so that the
flush still closes a codeword with the ``N_cw`` of its own first clock. With
the flush registered in every unit, all units flush in the same clocks, one
clock after the outputs of nsy_sup. nsy_eq passes its registered flush to the
tap window of nsy_csr (``eq_csr_flush``), and nsy_cpe clears its status slip
count on the port flush (nsy_cpe chapter, Status).

The equalizer tap window read is registered in ``nsy_eq_win``, and a read takes
one APB wait state (nsy_csr chapter). The index register of nsy_csr drives
``csr_eq_tap.index``, the snapshot multiplexer of nsy_eq ends at its read
register, and nsy_csr takes the entry through the rail select to ``prdata``.
Each part is timed in a unit run.

Memories
--------

Arrays over 4,096 bits sit behind the ``nsy_ram_sp`` and ``nsy_ram_1r1w``
wrappers. With ``NSY_ASAP7_MACROS`` defined, a wrapper maps an array of more
than 4,096 bits onto ``fakeram7_2048x39`` (single port) or
``fakeregfile_128x64`` (one read and one write port) tiles, and an array of
4,096 bits or less onto flops. A register-file tile has an area of 281 µm² for
8,192 bits against 0.29 µm² for one flop, so a tile that is only a quarter used
is still smaller than the same bits in flops. The constant tables of 257
entries (sine and combiner tables) are inferred as 512-row read-only memories
and map to logic, so the flow's memory limit is raised to 8,192 bits in
``syn/config.mk``.

Synthesis results
-----------------

A unit is synthesized alone from the same configuration and constraints,
because the whole top does not fit one run on the machine used. The table
gives the last run of each unit and the revision of its RTL. A revision names
the commit whose unit RTL was synthesized. Where a unit changed after its run,
the change is listed below the table.

================  ===========  ========  ======================  ===========  ==============================================
Unit              RTL          Cells     Macros                  Worst slack  Worst register-to-register path
                                                                 (ps)
================  ===========  ========  ======================  ===========  ==============================================
nsy_csr           703208f      19,775    9 fakeram7_2048x39      +577.2       +1,206.5 ps, capture state to the
                                                                              capture tiles
nsy_sup           b7d9f03      44,036    2 fakeregfile_128x64    +27.3        +359.2 ps, hold timer to the loss
                                                                              count
nsy_ain           703208f      230,719   12 fakeregfile_128x64   +292.8       +387.2 ps, AGC lock run to the AGC gain
nsy_pol           bd12ecd      288,934   none                    +98.2        +98.2 ps, ``cordic_q`` through two
                                                                              CORDIC iterations back to
                                                                              ``cordic_q`` in ``nsy_pol_est``
nsy_ddc           80bdc82      553,012   none                    -118.7       +455 ps, mixer output to the gearbox
                                                                              scale register
nsy_tr            earlier      671,552   none                    -116         +311 ps, inside a Farrow interpolator
nsy_eq            -            -         -                       -            not finished, see below
nsy_eq_win        5318ed3      12,947    none                    +864.0       +1,897.6 ps, snapshot to the read
(in nsy_eq)                                                                   register
nsy_eq_err        5318ed3      8,597     none                    +148.3       +910.6 ps, ``err_disp_mod_e1`` to
(in nsy_eq)                                                                   ``err_tap_err_e2``
nsy_eq_phase      5318ed3      10,673    none                    -24.5        +903.1 ps, ``cfe_count_q`` to
(in nsy_eq)                                                                   ``ext_y_t1``
nsy_eq_map        82a6dd4      5,417     none                    +649.5       +1,662.7 ps, wait count of a
(in nsy_eq)                                                                   pending map request
nsy_cfe           bd12ecd      427,560   none                    +118.2       +118.2 ps, registered window length
                                                                              through the rate rescale to the
                                                                              frequency update
nsy_cpe           earlier      466,028   30 fakeregfile_128x64   -352.4       +499.5 ps, inside the CORDIC
nsy_fsy           5c1cb0a      119,650   none                    +389.5       +528.0 ps, gap product of the
                                                                              flywheel to its lag
nsy_llr           7be19bc      114,335   16 fakeregfile_128x64   +155.9       +225.8 ps, quotient register of the
                                                                              codeword division to the FIFO tiles
================  ===========  ========  ======================  ===========  ==============================================

The rows of ``nsy_sup``, ``nsy_ain``, ``nsy_csr``, ``nsy_fsy``,
``nsy_eq_map`` and ``nsy_llr`` were taken with the constraints of
this release, that is with
the driving cell, the output load and the timed reset port of the unit
(see the start of this chapter), and their RTL is that of this release. The
worst path of ``nsy_fsy`` is the port path from the sideband of
``cpe_fsy_beat`` into the warm-up count, that of ``nsy_sup`` the port path
from ``step_recip`` through the multiplier of the sweep check, that of ``nsy_llr`` the port path from
``fsy_llr_valid`` to the write enable of a FIFO tile, that of ``nsy_ain``
the port path from ``sup_ain_fade`` into the restore history tiles, and that
of ``nsy_csr`` the APB read path from ``pwrite`` to ``prdata``. The other rows were
taken before, without driving cells, loads or a timed reset. "Earlier" marks
a run on the RTL of the release before 80bdc82. The
negative figures of ``nsy_ddc``, ``nsy_tr`` and ``nsy_cpe`` are paths from a
unit input that is now registered at the unit boundary (see Unit
boundaries), and these units have not finished a run since. The
register-to-register paths of those runs all have positive slack. These
units changed after their run:

- ``nsy_ddc`` registers ``csr_ddc_cfg``.
- ``nsy_tr`` gained the timing gear steps and the anti-alias filter, and
  registers ``sup_tr_fade``.
- ``nsy_cpe`` gained the per-lane stream state, the window-length rule, the
  reload and realign marks and the register on ``csr_cpe_cfg``.
- ``nsy_ddc``, ``nsy_pol``, ``nsy_tr``, ``nsy_eq``, ``nsy_cfe`` and
  ``nsy_cpe`` register their flush at the unit input, and ``nsy_cpe``
  passes the Y row reload mark on to ``nsy_fsy``.

``nsy_pol`` and ``nsy_cfe`` were synthesized at bd12ecd and have no path
with negative slack. The worst path of
``nsy_cfe`` lies inside its loop. It starts at the registered window length,
runs through the rescale of the rate to a new window length and ends at the
frequency update. In ``nsy_pol`` the worst path is the CORDIC of the
polarization estimate, which takes two iterations per clock. At 80bdc82 it
was also the worst path, from the iteration index (+124.5 ps).

The runs at bd12ecd were made two at a time beside two layout runs and the
test runs of other work, with a load average of 13 to 41 on the 8 cores. The
available memory stayed at 11 GB or more while the three finished runs ran,
and it fell under 2 GB with the two later runs beside a layout run in
detailed routing. Those two runs were then stopped for memory, ``nsy_cpe``
at a resident size of 5.9 GB and ``nsy_tr`` at 4.5 GB, so that the layout
could go on. Most of each finished Yosys step was spent in the mapping onto
the ASAP7 cells.

==============  ============  ============  ==============================================
Unit            Yosys step    Peak memory   State when these figures were recorded
                (min)         (GB)
==============  ============  ============  ==============================================
nsy_ain         51.3          1.2           finished
nsy_pol         46.2          1.4           finished
nsy_cfe         94.4          2.0           finished
nsy_tr          -             -             stopped for memory in the cell mapping after 40 min
nsy_cpe         -             -             stopped for memory in the coarse optimization after
                                            21 min
nsy_ddc         -             -             not started for time
nsy_eq_sym      -             -             not started for time
nsy_eq_taps     -             -             not started for time
==============  ============  ============  ==============================================

The Yosys step is ``1_2_yosys`` of the flow, and the figures are its elapsed
time and peak memory from the flow's log.

``nsy_llr`` was synthesized at 3534714, with every register of the
unit-boundary table in place. It met timing, and its worst path ran from
the input ``fsy_llr_valid`` into the FIFO tiles. The FIFO array is now four
banks of 128 words written up to four at a time, with the same 16 tiles, and
that RTL has not been synthesized.

At 3534714 every port path of ``nsy_fsy`` met its budget, but 22 register
endpoints in the flywheel missed the clock, with a total of -318.2 ps. The
netlist of the 79da5fa run timed the path into ``fsy_tr_defer`` at +63.9 ps
on the same RTL, so the mapping alone moves a path by about 117 ps from one
run to the next. At dac6eba these paths are shortened without a change of
any output value or cycle, and ``make synth DESIGN=nsy_fsy`` on that RTL has
no negative slack:

=====================  ===========  ===========  ===============================================
Endpoint in ``u_fly``  3534714      dac6eba      Change at dac6eba
                       (ps)         (ps)
=====================  ===========  ===========  ===============================================
``fsy_tr_defer``       -52.8        +569.4       A framed step takes its state from the window
                                                 decision alone, without the drift compare of a
                                                 detection, and the position after the step is
                                                 compared with bounds formed from the frame
                                                 length. The worst path before started at
                                                 ``state_q`` and now starts at ``lag_q``.
``gap_product_q``      -40.1        +587.1       The 24-bit gap of the first step after a flush
                                                 is formed and registered with the beat before
                                                 it (``dly_product_gap_q``), so the 24 by 32-bit
                                                 product has the clock alone. Before, the path
                                                 ran from the registered ``coast_shift`` through
                                                 the symbol time and the gap.
``drift_sum_q``        -13.3        +603.6       Every drift sum with the frame length added or
                                                 taken off is formed beside the drift of the
                                                 preamble, which leaves one addition and a
                                                 select. The worst path before started at the
                                                 registered ``frame_len``.
=====================  ===========  ===========  ===============================================

The worst path of the unit is now the port path from ``cpe_fsy_valid``
into ``dly_product_gap_q`` at +161.5 ps against the 30 % input budget, and
the unit has 369 cells more than at 3534714. Its Yosys step took 19.9
minutes. A repeated run on the RTL of
3534714 gave its figures again. Apart from the gap register, the flywheel of
dac6eba was checked against that of 3534714 with the Yosys equivalence
passes (``equiv_make`` with the registers matched by name, ``equiv_simple``
and ``equiv_induct``), and all 2,816 equivalence points were proved. The gap
register is covered by ``test-fsy`` and ``cmp-fsy``, whose kept-flush cases
measure the gap against the model with beats lost ahead of the unit. Both
pass at dac6eba, and so do ``make formal``, ``test-gate-defer``,
``test-top-chain``, ``test-top-fade``, ``test-top-fade-long``,
``test-top-holdover-expiry`` and ``test-top-stamp-d1``.

The table row of ``nsy_fsy`` is the run of 190f34a, which adds the pilot
alignment check in two parts (``nsy_fsy`` chapter) to the flywheel of
dac6eba. It has 96,073 cells and 12,928.5 µm², no negative slack, and its
worst path is the port path from ``sup_fsy_ctl`` into ``dly_product_gap_q``
at +224.5 ps. Its Yosys step took 14.3 minutes and 1.2 GB.

The ``nsy_eq`` submodules were synthesized again at 5318ed3, which has their
RTL of e1c6de8 and 5eb9e8b up to the layout of the source text, and gave the
figures of those runs. The runs of 3534714 and 5318ed3 were made one at a
time beside two layout runs. No run was stopped for memory.

Before its configuration
fields were registered, ``nsy_sup`` missed the port budget by 138.3 ps from
``csr_sup_cfg.sup.holdover_max`` into the loss count (Unit boundaries). With
the registers (7f80fd1) it missed by 27.6 ps from the status input
``llr_sup_sts`` into the increment register of the statistics and by 16.5 ps
inside ``nsy_sup_lock``, from the lock flags through a chain of four tag
comparisons that picked the earliest and latest lock edge to the unlock
window. Its layout reached -46.2 ps on that path after global routing (see
Layout). The pick now takes every tag comparison side by side from registers
and selects in flag order. It was checked against the previous module with
``eqy`` (registers matched by name, every partition proved), and
``test-sup``, ``cmp-sup``, ``test-top-unlock-align`` and
``test-top-unlock-dwell`` pass. At b6aeee7 the worst path of the unit was
then the statistics input at +45.5 ps, and at ec6f1d0 it is a port path at
+118.0 ps (table above).

The anti-alias filter of ``nsy_tr`` (``nsy_tr_aaf``), added after every
``nsy_tr`` run above, was synthesized alone with ``make synth
DESIGN=nsy_tr_aaf``, with the port budget on its own ports. It has no
multiplier. Every output sample adds 15 pair sums, shifted and signed as the
band selects (``nsy_tr`` chapter), and the filter is formed in one step from
registered input beats.

===================  ==========  ==========  ==========  ============  =============
Form                 Cells       Area (µm²)  Flip-flops  Worst setup   Register to
                                                         slack (ps)    register (ps)
===================  ==========  ==========  ==========  ============  =============
Shifted pair sums    130,506     15,076      1,497       -161.6        +1,582.2
General products     219,414     26,428      7,454       +284.5        +810.3
===================  ==========  ==========  ==========  ============  =============

The general products are the form that the shifted pair sums replaced, 320
products of 11 by 10 bits registered ahead of the sum, synthesized at
eb3fa6e in the same flow. Both forms have the same coefficients and the same
output, bit for bit. The shifted form has 40 % fewer cells and 43 % less
area. Its worst path runs from the registered input beats through the whole
filter to the output port ``aaf_x``, which carries the 30 % output budget, and
misses it by 161.6 ps (total negative slack -55,872.7 ps). No filter path ends
at a register inside the module, so its register-to-register figure covers
only the beat counter. Inside ``nsy_tr`` the filter output feeds the history
register of the timing loop directly. ``make synth DESIGN=nsy_tr`` at
bd12ecd, with the shifted pair sums, had not finished when these figures were
recorded, so that path is not timed yet.

The read path of the tap window is timed in the two unit runs that hold it.
In ``nsy_eq_win`` the index port reaches the read register with +1,208.0 ps,
and in ``nsy_csr`` the entry port reaches ``prdata`` with +700.4 ps and the
index register reaches ``csr_eq_tap`` with +1,413.3 ps, each with the port
budget on its port ends.

``nsy_eq`` was started whole at fc9bb22 and had not finished after two hours,
and a run of the previous release had not finished after more than three. Its
submodules are therefore synthesized alone from the same configuration, each
with the port budget on its own ports: the error stage ``nsy_eq_err`` and the
phase stage ``nsy_eq_phase`` have finished, and the symbol filter
``nsy_eq_sym`` and the taps ``nsy_eq_taps`` had not when these figures were
recorded. e1c6de8 has the ``nsy_eq`` RTL of 5eb9e8b. The -24.5 ps of
``nsy_eq_phase`` is a path from its input ``win_phase_count`` straight to its
output ``phase_win_cfe_ok``, which carries the input and the output budget
although both ends lie inside ``nsy_eq``. A submodule run cannot time it, and
the whole unit has not.

Generic ABC pass
----------------

``syn/config.mk`` passes ``SYNTH_ARGS = -noabc`` to the flow, which has no
default for it. The flow's ``scripts/synth.tcl`` hands these arguments to the
two Yosys ``synth`` calls (up to the fine step, and from it), and nowhere
else. In ``synth`` the option leaves out the generic ABC pass at the end of
the fine step (``abc`` onto the Yosys internal gates, and the ``opt -fast``
after it). The adders are built before that pass in both cases, as
Kogge-Stone carry networks from the flow's ``-extra-map`` file
(``platforms/common/lcu_kogge_stone.v``). The mapping onto the ASAP7 cells
(``abc`` with ``abc_speed.script`` and the liberty files) also runs in both
cases, and it turns the whole netlist, adders included, into one
and-inverter graph before it restructures and maps it. With ``-noabc`` the
prefix networks therefore reach the cell mapping as they were built, but
they do not stay out of ABC. Without it they are rewritten once more by the
generic pass first.

``nsy_fsy`` at 79da5fa was synthesized both ways, the second time with
``SYNTH_ARGS`` cleared on the make command line and ``syn/config.mk`` as it
is:

.. code-block:: none

   make synth DESIGN=nsy_fsy JOBS=2 BUILD=build
   make synth DESIGN=nsy_fsy JOBS=2 BUILD=build_abc SYNTH_ARGS=

=================  ==========  ===========  =============  ============  =============  ===========
SYNTH_ARGS         Cells       Area (µm²)   Worst setup    Total neg.    Register to    Yosys time
                                            slack (ps)     slack (ps)    register (ps)  (min)
=================  ==========  ===========  =============  ============  =============  ===========
``-noabc``         92,688      12,579.8     -531.2         -7,985.2      +43.0          9.3
empty              90,032      12,300.7     -684.5         -10,056.5     -134.4         21.1
=================  ==========  ===========  =============  ============  =============  ===========

Without ``-noabc`` the unit has 2.9 % fewer cells and 2.2 % less area, and
its timing is worse. Both worst paths run from ``sup_fsy_ctl.coast_shift``
into the gap product of the flywheel (``u_fly.gap_product_q``), 153.3 ps
apart, and both register-to-register paths run from the delay line into the
same product, where the generic pass loses 177.4 ps and turns the slack
negative. Yosys also took more than twice as long. The comparison covers
this one unit.

Area
----

The units sum to about 3.8 million cells against the architecture's estimate
of 450,000 to 600,000 for the whole block, 6.4 to 8.5 times the estimate. The
sum takes each unit's figure from the synthesis table and about 950,000 for
``nsy_eq``, which comes from a module run of the previous release, because
the whole unit has no figure.

==============  ==========  ======================================================
Unit            Cells       Work per clock
==============  ==========  ======================================================
nsy_eq          ~950,000    16 output symbols (8 per stream) from 32 T/2 samples
nsy_tr          671,552     up to 16 interpolated T/2 samples per stream
nsy_ddc         553,012     32 complex rotations and the halfband stages
nsy_cpe         466,028     16 symbols
nsy_cfe         427,560     16 symbols
nsy_pol         288,934     32 complex samples
nsy_ain         230,323     64 converter samples
nsy_llr         104,413     16 symbols, up to 32 LLRs
nsy_fsy         96,073      16 symbols
nsy_sup         35,166      control
nsy_csr         19,860      registers and capture
Sum             ~3,842,000
==============  ==========  ======================================================

The three largest contributors are these.

- ``nsy_eq`` costs about 59,000 cells per output symbol of a clock. The
  butterfly filters of 7 taps each run on every beat, and so do the 84
  gradient products (three per complex tap) of the shared CMA and DD-LMS
  update.
- ``nsy_tr`` costs about 42,000 cells per interpolated T/2 sample of a
  clock, in sixteen cubic Farrow interpolators that run on every beat.
- ``nsy_ddc`` costs about 17,300 cells per complex converter sample of a
  clock, in the front NCO with its 32 rotations and in the first halfband
  stages, which run at the converter rate.

The filters of ``nsy_eq``, the interpolators of ``nsy_tr`` and the rotations
of ``nsy_ddc`` are needed at their full rate, because the block must carry
3.6 GBaud at two samples per symbol at D = 1. The gradient datapath of
``nsy_eq`` is the one part that runs faster than the requirements need, which
ask only for DD-LMS over a decimated subset of symbols. It stays because the
``nsy_eq`` chapter selects windows for update from ``cma_decim`` and
``dd_decim`` down to 0, that is every window, and the DD-LMS loop latency and
the DD-LMS acceptance figure were measured that way. Sharing one gradient
datapath over 2^D windows changes the ``nsy_eq`` chapter and its loop
latency, and it was not made (see the known issues).

Layout
------

``make pnr`` runs the stock flow on one unit to a routed layout with the
slow (``WC``) and fast (``BC``) corners, and ``make pnr-report`` reads the
result into one table line per unit. The fast corner libraries of the
platform are a later release than the slow ones, so the flow warns that some
timing arcs of the fast cells (XOR and XNOR among them) have no match in the
slow cells (STA-1111). Their effect on the fast-corner figures has not been
examined.

``nsy_sup`` was laid out from its RTL of b7d9f03, which is that of this
release, with the constraints above, a
setup repair margin of 5 ps and a hold repair margin of 30 ps
(``syn/config.mk``). Clock tree synthesis was followed by 614 hold buffers.
Detailed routing took 61 minutes and 14.8 GB and ended with no DRC
violation. The worst slow-corner setup path is the port path from
``step_recip`` through the multiplier of the sweep check, the same path as
in synthesis. ``make pnr-report`` on the routed unit gives:

=======  ========  =======  ==========  =========  ========  =======  ==========  =========  =========  ======  ==========  =====  ===  =========
Unit     WC setup  WC hold  WC          WC         BC setup  BC hold  BC          BC         Standard   Macros  Area (µm²)  Util.  DRC  Antenna
         (ps)      (ps)     recovery    removal    (ps)      (ps)     recovery    removal    cells                          (%)         nets/pins
                            (ps)        (ps)                          (ps)        (ps)
=======  ========  =======  ==========  =========  ========  =======  ==========  =========  =========  ======  ==========  =====  ===  =========
nsy_sup  +3.5      +40.0    +1,280.3    +117.0     +830.1    +12.4    +1,742.1    +69.6      50,380     2       6,938       42.8   0    0/0
=======  ========  =======  ==========  =========  ========  =======  ==========  =========  =========  ======  ==========  =====  ===  =========

Every slack is positive at both corners, so the unit passes the layout
gate. The hold margin is 30 ps because the write ports of the
``fakeregfile_128x64`` tiles have a hold time of 50 ps at both corners
while a register's clock-to-output time is much shorter at the fast corner,
and detailed routing moved the fast-corner hold of the stamp log's write
address by 16 ps after the last repair. With a margin of 10 ps the same
flow on the ``nsy_sup`` RTL of the previous release passed global routing
with no hold violation and ended at -6.1 ps fast-corner hold on 13
endpoints of that write address, which ``make pnr-report`` failed.

``nsy_csr`` has nine ``fakeram7_2048x39`` capture tiles, 92 % of its area,
and every layout of it stopped in clock tree synthesis or before, so it has
no routed figure. The attempts:

=============================  ===========  ==============================================
Layout                         RTL          Where it stopped
=============================  ===========  ==============================================
40 % utilization, routability  2477f9a      hold repair at the buffer limit (RSZ-0060):
passes of global placement                  626 endpoints, -406.5 ps before repair and
off                                         -221.3 ps after 6,470 hold buffers
65 % utilization               2477f9a      power grid insertion, no channel between the
                                            tiles and the core edge (PDN-0179)
55 % utilization (the setting  bd12ecd      hold repair at the buffer limit: 617
of ``syn/config.mk``)                       endpoints, -504.5 ps before repair and
                                            -275.1 ps after 6,013 hold buffers
55 %, clock buffers at most    bd12ecd      the same, -503.6 ps before repair
40 µm apart
55 %, one clock cluster per    bd12ecd      the same, 592 endpoints, -503.6 ps before
tile, buffers 40 µm apart                   repair and -312.6 ps after 6,016 buffers
=============================  ===========  ==============================================

The failing endpoints are the data inputs of the tiles (``wd_in``), written
from the tap line registers of the capture block. On the 55 % placement with
the clock tree built and no repair (247 µm square die), the register tree
reaches those registers through six levels at 389 ps, while the tiles' clock
pins hang on the second level of a tree of their own, five tiles on one
buffer over wires of about 420 µm, and see the clock at 640 ps, 370 ps of
it in the last wire (slew 877 ps). That leaves 254 ps of hold skew against
paths of about 130 ps, and the flow's latency balancing inserted no delay
buffer. The tree options of the last two rows (``CTS_BUF_DISTANCE``, and
``-macro_clustering_size 1`` through ``CTS_ARGS``) left the tile tree as it
was, with no leaf buffer, so they are not kept in ``syn/config.mk``. Not
tried: the tiles placed as one compact array beside the capture logic, a
clock buffer placed by hand at each tile, and a register stage at the tile
inputs clocked from the tile tree.

Units of more than about 60,000 cells are not laid out here. OpenROAD on
ASAP7 needs about 18 GB for a layout of 60,000 cells, and the machine used
has 23 GB shared with other work, so every unit from ``nsy_fsy`` (119,650 cells) up
needs more memory than is available. ``nsy_sup`` (50,380 cells after layout) took at
most 1.7 GB in any step up to global routing and 14.8 GB in detailed
routing, which agrees with that figure. Routing also takes about an hour per 30,000
cells, so even ``nsy_fsy`` would take about four hours.

==========  ===========  =====================================================
Unit        Cells        What stops the layout
==========  ===========  =====================================================
nsy_fsy     119,650      memory (about 36 GB at 18 GB per 60,000 cells)
nsy_llr     104,413      memory (about 31 GB)
nsy_ain     230,323      memory (about 69 GB)
nsy_pol     288,934      memory (about 87 GB)
nsy_cfe     427,560      memory (about 128 GB)
nsy_cpe     466,028      memory (about 140 GB)
nsy_ddc     553,012      memory (about 166 GB)
nsy_tr      671,552      memory (about 201 GB)
nsy_eq      ~950,000     memory (about 285 GB), and no finished synthesis
==========  ===========  =====================================================

The memory figures scale the 18 GB of a 60,000-cell layout linearly with the
cell count. They were not measured.
