Implementation
==============

The block is synthesized with the OpenROAD flow on ASAP7 from ``syn/config.mk``
and ``syn/constraint.sdc``. The clock is 2,222 ps (450 MHz), the corner for
setup is the slow one (SS libraries), and every data port carries an input or
output delay of 30 % of the period. Before placement the clock is ideal and
only data pins are timed, because the resets are not yet buffered.

``make synth DESIGN=<module>`` runs the flow's synthesis step on one module and
then ``syn/synth_timing.tcl`` in OpenSTA, which prints the worst setup slack
over all paths, the three worst paths, and the worst register-to-register path
apart. The register-to-register figure is the one that decides timing inside
the unit. A path from a unit port carries the 30 % port budget, while at the
top the same path starts or ends at a register of the neighbouring unit.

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

The whole top was not synthesized. Single units reach 80,000 to 670,000
cells and take 20 minutes to over three hours each in this flow, so every unit
is synthesized alone from the same configuration and constraints. The table
gives what was run. "Current" is the RTL of this release and "previous" the
RTL of the previous release. The units marked previous have changed since, as
listed below the table.

=========  ========  ========  ======================  =============  ============================================
Unit       RTL       Cells     Macros                  Worst slack    Worst register-to-register path
                                                       (ps)
=========  ========  ========  ======================  =============  ============================================
nsy_csr    previous  17,426    9 fakeram7_2048x39      +633           +1,242 ps, capture state to the capture
                                                                      start row
nsy_sup    previous  29,575    2 fakeregfile_128x64    +135           +466 ps, step timer to relock count
nsy_ain    current   227,641   4 fakeregfile_128x64    -49.9          +419 ps, AGC lock count to the AGC gain
nsy_pol    current   288,607   none                    +124.5         +124.5 ps, CORDIC iteration index to
                                                                      ``cordic_q`` in ``nsy_pol_est``
nsy_ddc    current   553,012   none                    -118.7         +455 ps, mixer output to the gearbox
                                                                      scale register
nsy_tr     previous  671,552   none                    -116           +311 ps, inside a Farrow interpolator
nsy_eq     -         -         -                       -              not finished
nsy_cfe    current   423,721   none                    +135.3         +135.3 ps, held-rate shift to the held
                                                                      rate
nsy_cpe    previous  466,028   30 fakeregfile_128x64   -352.4         +499.5 ps, inside the CORDIC
nsy_fsy    previous  83,444    none                    -62            +466 ps, miss count to ``fsy_tr_defer``
nsy_llr    current   102,335   16 fakeregfile_128x64   -144.6         +425.2 ps, frame discard flag to the FIFO
                                                                      tiles
=========  ========  ========  ======================  =============  ============================================

Since the runs marked previous, ``nsy_csr`` gained the handover registers
and the symbol capture tap, ``nsy_sup`` the front-NCO handover, the held
frequency report and the DD-LMS start, ``nsy_tr`` the timing gear steps,
``nsy_cpe`` the per-lane stream state and the window-length rule, and
``nsy_fsy`` lost the forced hand-over after an exchange. The current
``nsy_cfe`` is about 131,000 cells larger than at the previous release
(292,346), from the one-beat differential sums and the second CORDIC.
``nsy_eq`` (RTL of the previous release) had not finished after more than
three hours when these figures were recorded.

The anti-alias filter of ``nsy_tr`` (``nsy_tr_aaf``), added after every
``nsy_tr`` run above, was synthesized alone outside the project flow, with
Yosys (``read_slang``, ``synth``, ``dfflibmap`` and ABC onto the ASAP7 RVT
slow-corner libraries). It maps to 165,752 cells and 17,189 µm², of which
6,238 are flip-flops (2,274 µm²). Most of it is the 320 products of 11 by 10
bits (16 samples, four rails, five coefficients). It has not been timed, and
the full unit with it has not been through ``make synth DESIGN=nsy_tr``.

Every negative figure in the worst-slack column is a path from a unit port
(``csr_ddc_cfg`` into the ``nsy_ddc`` gearbox scale, ``csr_ain_cfg`` into the
``nsy_ain`` phase product, ``sup_tr_fade`` into the ``nsy_tr`` loop
integrator, ``csr_cpe_cfg`` into the register-file tiles of ``nsy_cpe``,
``csr_fsy_cfg`` into ``fsy_tr_defer`` and ``sup_llr_ctl`` into the FIFO tiles
of ``nsy_llr``), which the 30 % port budget makes fail and which starts at a
register of ``nsy_csr`` or ``nsy_sup`` at the top. No register-to-register
path fails in any unit run. The area against the architecture's estimate of
450,000 to 600,000 cells for the whole block is listed in the known issues.

``nsy_pol`` meets timing in ``make synth DESIGN=nsy_pol``, with at least
124.5 ps of slack on every path and no negative slack. Its earlier failures
were the low-pass update (-314 ps, now formed in three stages), the path from
the estimate step counter through the CORDIC shift select into ``cordic_q``
(-15.5 ps) and the port path from ``csr_pol_cfg`` into the lag sums
(-282 ps). The CORDIC controls are now registered a beat ahead and the static
configuration at the unit input. The worst path is now the two CORDIC
iterations of one beat, from the registered iteration index to ``cordic_q``.
