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

The whole top was not synthesized. Single units reach 100,000 to 670,000
cells and take 20 minutes to over three hours each in this flow, so every unit
is synthesized alone from the same configuration and constraints. The table
gives what was run. "Current" is the RTL of this release. "Previous" is the
RTL of the previous release, which differs from the current one in the units
marked so by the changes named below the table. "Older" is the RTL before the
23-beat carrier loop, the AGC tracking gear and the capture SRAM.

=========  ========  ========  ======================  =============  ============================================
Unit       RTL       Cells     Macros                  Worst slack    Worst register-to-register path
                                                       (ps)
=========  ========  ========  ======================  =============  ============================================
nsy_csr    current   17,426    9 fakeram7_2048x39      +633           +1,242 ps, capture state to the capture
                                                                      start row
nsy_sup    current   29,575    2 fakeregfile_128x64    +135           +466 ps, step timer to relock count
nsy_ain    older     230,044   4 fakeregfile_128x64    -1.7           +535 ps, AGC gain to gain product
nsy_pol    current   288,607   none                    +124.5         +124.5 ps, CORDIC iteration index to
                                                                      ``cordic_q`` in ``nsy_pol_est``
nsy_ddc    -         -         -                       -              not finished
nsy_tr     current   671,552   none                    -116           +311 ps, inside a Farrow interpolator
nsy_eq     -         -         -                       -              not finished
nsy_cfe    previous  293,183   none                    +180           +180 ps, loop gain ``kr`` to the loop
                                                                      update
nsy_cpe    older     459,873   30 fakeregfile_128x64   -268           +493 ps, inside the CORDIC
nsy_fsy    current   83,444    none                    -62            +466 ps, miss count to ``fsy_tr_defer``
nsy_llr    previous  102,750   16 fakeregfile_128x64   -41            +498 ps, frame side to the pilot position
=========  ========  ========  ======================  =============  ============================================

The previous ``nsy_cfe`` lacks the held rate and the range reduction of the
frequency register, and the previous ``nsy_llr`` lacks the erased counts.
``nsy_ddc`` and ``nsy_eq`` (previous RTL) and ``nsy_cpe`` (previous RTL) were
still in synthesis when these figures were recorded.

Every negative figure in the worst-slack column is a path from a unit port
(``sup_tr_fade`` into the ``nsy_tr`` loop integrator, ``csr_fsy_cfg`` into
``fsy_tr_defer``, ``sup_llr_ctl`` into the FIFO tiles of ``nsy_llr``, and the
``nsy_ain`` and ``nsy_cpe`` ports), which the 30 % port budget makes fail and
which starts at a register of the neighbouring unit at the top. The area
against the architecture's estimate of 450,000 to 600,000 cells for the whole
block is listed in the known issues.

``nsy_pol`` meets timing in ``make synth DESIGN=nsy_pol``, with at least
124.5 ps of slack on every path and no negative slack. Its earlier failures
were the low-pass update (-314 ps, now formed in three stages), the path from
the estimate step counter through the CORDIC shift select into ``cordic_q``
(-15.5 ps) and the port path from ``csr_pol_cfg`` into the lag sums
(-282 ps). The CORDIC controls are now registered a beat ahead and the static
configuration at the unit input. The worst path is now the two CORDIC
iterations of one beat, from the registered iteration index to ``cordic_q``.
