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

The whole top was not synthesized. Module synthesis already showed single
units of 230,000 to 310,000 cells, which take 25 to 60 minutes each on this
flow, so every unit is synthesized alone from the same configuration and
constraints. The table gives what was run. Units marked "not run" were still in
synthesis when these figures were recorded, or were not started.

=========  ==========  ========  ====================  =============  ========================================
Unit       RTL         Cells     Macros                Worst slack,   Worst register-to-register path
                                                       all paths (ps)
=========  ==========  ========  ====================  =============  ========================================
nsy_csr    before      8,500     none                  +1,054         +1,674 ps, ``pready`` to ``csr_all_cfg``
nsy_sup    before      25,509    2 fakeregfile_128x64  +151           +494 ps, step timer to relock count
nsy_ain    before      230,044   4 fakeregfile_128x64  -1.7           +535 ps, AGC gain to gain product
nsy_pol    earlier     284,968   none                  -817           -314 ps, ``step_q`` to the low-pass
                                                                      register ``filt_q`` in ``nsy_pol_est``
nsy_cfe    before      306,726   none                  +466           +466 ps, differential to beat sum
nsy_ddc    -           -         -                     -              not run to completion
nsy_tr     -           -         -                     -              not run
nsy_eq     -           -         -                     -              not run to completion
nsy_cpe    before      459,873   30 fakeregfile_128x64 -268           +493 ps, inside the CORDIC
nsy_fsy    -           -         -                     -              not run
nsy_llr    -           -         -                     -              not run
=========  ==========  ========  ====================  =============  ========================================

"Before" is the RTL as it stood before the 23-beat carrier loop, the AGC
tracking gear, the pilot-aided correction, decision-directed LMS, the capture
SRAM and the RAM wrapper rule above. "Current" is the RTL of this release.
"Earlier" is the ``nsy_pol`` RTL of this release before its low-pass update
was split.
The ``nsy_ain`` figure of -1.7 ps and the ``nsy_cpe`` figure of -268 ps are
paths from a unit port, which the 30 % port budget makes fail and which start
at a register of the neighbouring unit at the top. The ``nsy_pol`` failure
was a real one: the low-pass update shifted the error by ``lpf_shift`` and
added it to the filter register in one stage. The update is now formed in
three stages, each with either a shift or an add (see the ``nsy_pol``
chapter), and the ``nsy_pol`` row gives the RTL before that change. The
current ``nsy_pol`` RTL has not been through ``make synth``. These results are
listed in the known issues with the figures that the architecture estimates
(450,000 to 600,000 cells for the whole block).
