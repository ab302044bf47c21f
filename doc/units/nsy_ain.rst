nsy_ain
=======

nsy_ain is the analog front end correction of the receive chain. It takes the
four 8-bit converter lanes (XI, XQ, YI, YQ) at 16 samples per lane and clock,
aligns the lanes by a programmable delay of 0 to 32 samples, removes the DC
offset of each lane, corrects the I/Q gain and phase imbalance of each
polarization and scales all four lanes by one automatic gain. The gain is
common to the four lanes because nsy_pol estimates the power ratio of the two
polarizations, and a gain per polarization would remove that ratio. The unit
numbers the converter beats with a 16-bit tag, marks faded beats and reports
the power of every output beat to the fade detector in nsy_sup.

Ports
-----

==================  =========  ========================  ===============================================
Port                Direction  Type                      Meaning
==================  =========  ========================  ===============================================
``clk``             in         logic                     450 MHz clock
``rst_n``           in         logic                     asynchronous reset, active low
``csr_ain_cfg``     in         ``ain_cfg_t``             deskew, DC, I/Q and AGC settings
``sup_ain_ctl``     in         ``ain_ctl_t``             flush and AGC hold
``sup_ain_fade``    in         ``fade_t``                fade window as converter-beat tags
``adc_ain_valid``   in         logic                     converter word valid
``adc_ain_data``    in         logic [ADC_DATA_W-1:0]    lane L sample s at bits [L*128 + s*8 +: 8]
``ain_ddc_valid``   out        logic                     output beat valid
``ain_ddc_beat``    out        ``smp_beat_t``            16 corrected samples per stream
``ain_sup_sts``     out        ``ain_sts_t``             beat power and AGC state
==================  =========  ========================  ===============================================

Lanes are numbered L = 0 (XI), 1 (XQ), 2 (YI) and 3 (YQ). Converter samples
are 8-bit two's complement, sample 0 is the earliest. In the output beat,
``x[s].re`` and ``x[s].im`` come from XI and XQ, ``y[s].re`` and ``y[s].im``
from YI and YQ.

Fields
------

==============================  =====  ==================================================================
Field                           Width  Meaning
==============================  =====  ==================================================================
``ain_cfg_t.deskew[L]``         6      delay of lane L in samples, unsigned, values above 32 act as 32
``ain_cfg_t.dc_shift``          4      DC mean time constant, 2^dc_shift beats
``ain_cfg_t.iq_gain[p]``        16     Q gain g_p of polarization p (0 = X, 1 = Y), signed, 16384 = 1.0
``ain_cfg_t.iq_phase[p]``       16     I-to-Q coupling h_p of polarization p, signed, 16384 = 1.0
``ain_cfg_t.agc_en``            1      AGC updates and fade restores enabled
``ain_cfg_t.agc_target``        16     target beat power T = agc_target * 256
``ain_cfg_t.agc_attack``        4      attack shift a, a gain step is G * 2^-a
``ain_cfg_t.agc_decay``         4      decay shift d, a gain step is G * 2^-d
``ain_ctl_t.flush``             1      clear datapath and loop state
``ain_ctl_t.hold``              1      hold the AGC gain and the DC means
``ain_sts_t.power_valid``       1      one-cycle pulse, a new beat power is presented
``ain_sts_t.power_tag``         16     tag of the beat whose power is presented
``ain_sts_t.power``             24     output power P of that beat, unsigned
``ain_sts_t.agc_gain``          16     gain register G, unsigned, 4096 = 1.0
``ain_sts_t.agc_locked``        1      AGC settled, see `Automatic gain`_
==============================  =====  ==================================================================

With ``iq_gain = 16384`` and ``iq_phase = 0`` the I/Q correction is the
identity, so these are the expected register reset values. ``csr_ain_cfg``
is registered at the unit input, so the stages use a field from the clock
after it reaches the port. The register fields are static during a run. A
change takes effect on the beat that reaches the stage using the field in
that clock, and the model is not required to follow the transition.

``sup_ain_ctl.flush`` is registered at the unit input too. A flush therefore
acts from the clock after it reaches the port and ends one clock after it
falls there, and in this chapter the flush of a clock is the registered
value. ``hold`` acts in the clock in which it reaches the port.

Number formats
--------------

All values are two's complement unless marked unsigned. ``>>`` is an
arithmetic (floor) shift. ``rnd(v, k)`` is ``(v + 2^(k-1)) >> k`` for k >= 1
and ``v`` for k = 0. ``sat(v, W)`` clamps v to [-(2^(W-1)-1), 2^(W-1)-1].

====================  ======================  =============================================
Quantity              Format                  Notes
====================  ======================  =============================================
converter sample u    8 bits                  -128 is accepted
deskewed sample d     8 bits                  exact
lane beat sum S       12 bits                 sum of 16 deskewed samples, exact
DC mean M             24 bits                 value = M / 2^16 converter LSB
corrected sample v    12 bits                 value = v / 4 converter LSB, range [-1024, 1020]
I/Q output Q'         12 bits                 saturated to +-2047
gain G                16 bits unsigned        value = G / 4096, range [64, 65535]
output sample         10 bits per rail        ``SMP_W``, saturated to +-511
beat power P          24 bits unsigned        exact, at most 16,711,744
====================  ======================  =============================================

Beats
-----

A converter beat is accepted in a cycle in which ``adc_ain_valid`` is high and
``sup_ain_ctl.flush`` is low. Accepted beats are numbered n = 0, 1, 2, ...
from the first accepted beat after the last flush or reset, and the tag of
beat n is n modulo 2^16. A restart of nsy_sup that keeps the frame count does
not flush this unit (nsy_sup chapter), so the tags, the means, the gain, the
gear and the fade history run on through it, and the AGC reacquires from the
gain it holds. Every register of the datapath and of the loops
advances only in cycles in which a beat is accepted, so all timing below is
counted in accepted beats. A control value or fade window "arriving with beat
k" is the value present in the cycle in which beat k is accepted.

The pipeline has seven stages. Beat n is written into stage 1 in the cycle
it is accepted and into stage i in the cycle beat n+i-1 is accepted. The
output beat n is presented with ``ain_ddc_valid`` high for one cycle, the
cycle after beat n+6 is accepted. The latency is therefore 7 beats.

=====  ==========================================================
Stage  Operation
=====  ==========================================================
1      deskew
2      lane beat sums
3      DC removal, DC mean update
4      I/Q products
5      I/Q sum, rounding and saturation
6      gain products, gain history write
7      rounding and saturation to 10 bits, fade bit, output
=====  ==========================================================

The power of output beat n is computed in four further stages and presented
in ``ain_sup_sts`` in the cycle after beat n+10 is accepted.

Deskew
------

Let u_L[i] be sample i = 16n + s of lane L (sample s of beat n), with
u_L[i] = 0 for i < 0. With k_L = min(deskew[L], 32) taken from the value
arriving with beat n, the deskewed sample is

  d_L[i] = u_L[i - k_L].

The stage keeps the raw samples of the two previous beats, so a change of
``deskew`` acts at once on the next beat.

DC removal
----------

Each lane has a mean register M_L, 0 after reset and flush. For beat n,

  S_L(n) = sum over s of d_L[16n + s]

  v_L[16n + s] = 4 * d_L[16n + s] - rnd(M_L(n), 14)

  M_L(n+1) = M_L(n) + rnd(S_L(n) * 2^12 - M_L(n), dc_shift)

The difference is formed at 25 bits. The update is skipped (M_L(n+1) =
M_L(n)) when ``hold`` arriving with beat n+2 is set or when beat n is faded by
the window arriving with beat n+2. The mean settles to the lane average in
units of 2^-16 LSB with a time constant of 2^dc_shift beats. The mean loop
latency is 1 beat.

I/Q correction
--------------

For polarization p (0 for X with lanes 0 and 1, 1 for Y with lanes 2 and 3),
with I = v of lane 2p and Q = v of lane 2p+1 at the same sample index,

  I' = I

  Q' = sat(rnd(g_p * Q + h_p * I, 14), 12)

where g_p = ``iq_gain[p]`` and h_p = ``iq_phase[p]`` are signed. The products
and their sum are exact (at most 29 bits).

Automatic gain
--------------

Every rail w of I' and Q' of both polarizations is scaled by the gain G(n)
that applies to beat n:

  out = sat(rnd(w * G(n), 14), 10)

With G = 4096 the output is the converter value, since w carries two
fraction bits. The output beat power is

  P(n) = sum over the 16 samples and 4 rails of out^2.

The gain register G is 4096 after reset and flush. It is updated once per
accepted beat. The update in the cycle beat k is accepted uses P(k-11), and
the value it writes is the gain of beat k-4, so

  G(n) = U(G(n-1), P(n-7))

with the controls of the update taken from beat n+4. G(n) = 4096 for n <= 6.
The AGC loop latency is 7 beats. U is

==========================================  ===========================================
Condition (checked in this order)           New gain
==========================================  ===========================================
``agc_en`` low                              G
``hold`` set                                G
beat n-7 faded by the window of beat n+4    G
P > T                                       max(G - max(1, rnd(G, a')), 64)
P < T                                       min(G + max(1, rnd(G, d')), 65535)
P = T                                       G
==========================================  ===========================================

with T = ``agc_target`` * 256 and the shifts a' and d' of the gear below.
``hold``, the fade window and ``agc_en`` are the values arriving with beat
n+4. A short attack shift (fast attack) and a long decay shift (slow decay)
make the loop follow the peaks of the beat power: in steady state about
2^(a-d) of the beats exceed T.

The loop has two gears. In the acquisition gear a' = a = ``agc_attack`` and
d' = d = ``agc_decay``. Because each attack acts on the power only 7 beats
later, a run of attacks overshoots, and in this gear the gain ripples by
about a quarter of its value in steady state. The loop therefore moves to a
tracking gear once it has settled. In the tracking gear both steps are 16
times smaller, a' = min(a + 4, 15) and d' = min(d + 4, 15), which keeps their
ratio and so the level the loop settles to. An overload (P > 2T) still takes
the acquisition attack a' = a and an underload (4P < T) the acquisition decay
d' = d, so a large power step is followed at the acquisition speed.

The gear is set by a run counter R (8 bits), cleared by reset and flush. Each
applied update (rows 4 to 6 of the table) makes R = min(R + 1, 255) when
``agc_locked`` is high before the update and the power is not an underload
(4P >= T), and R = 0 otherwise. The update uses the tracking gear when
R = 255 before it. A restore load leaves R unchanged. The loop thus needs 255
updates in a row without a beat at a quarter of the target or less, so a gain
still far below its settled value, whose peaks may already exceed T, keeps
the acquisition gear. The gear returns to acquisition after a flush, on an
underload and whenever the loop loses ``agc_locked``, for example when no
attack has been taken for 1023 updates after the power fell.

The ratio of the two steps, and with it the settled level, is kept only while
a + 4 and d + 4 are at most 15 and rnd(G, d') is at least 1, so ``agc_attack``
and ``agc_decay`` should stay at or below 11 when the tracking gear is used.

``agc_locked`` is high when the gain is not at either limit (64 or 65535) and
an attack step was taken within the last 1023 updates. An attack age counter
is cleared by an attack step and otherwise counts applied updates (the first
three rows of the table do not count), saturating at 1023, which is also its
reset and flush value. ``agc_locked`` = (age < 1023) and 64 < G < 65535, read
from the registers in the same cycle as ``agc_gain``.

Fade restore
------------

The fade decision comes late, so the gain of the beats between the onset and
the decision has already moved. The gain of every beat is written at stage 6
into a history of 2048 entries addressed by the low 11 bits of the tag. The
history is a 512 x 64 ``nsy_ram_1r1w`` holding four gains per word, and the
gains of the group of four being filled wait in flops until the group is
complete. The
history covers 2048 converter beats, which is the decision delay of the fade
detector at D = 64 (20 DDC-output beats, 1,280 converter beats) plus the
nsy_ddc latency with margin.

A restore is requested in the cycle beat k is accepted when ``agc_en`` is set,
``fade.active`` arriving with beat k is set and ``fade.active`` arriving with
the previous accepted beat was clear (after a flush or reset the previous
value is clear). With ``onset`` arriving with beat k, let

  delta = (tag(k-5) - onset + 1) mod 2^16.

The restore is performed only when 1 <= delta <= min(2047, k-5). Otherwise
the onset is in the future (nothing to undo) or older than the history, and
nothing is done. When it is performed, the gain register is loaded in the
cycle beat k+1 is accepted with the gain that applied to the beat tagged
onset-1, in place of the normal update of that cycle, and the attack age is
not changed in that cycle. The history is read in the request cycle, so the
stage 6 write of the load cycle is never seen by the restore, even at
delta = 2047 where both use the same address. In beat terms, G(k-4)
follows the normal rule and G(k-3) = G(tag onset-1). A new fade that starts
while ``fade.active`` stays high is not restored.

Fade bit and sideband
---------------------

The output beat carries ``tag`` = n mod 2^16, ``didx`` = 0, ``marker`` = 0 and
``fade`` = ``tag_in_fade(fade, tag)`` with the fade window arriving with beat
n+6, the cycle the beat enters stage 7.

Status
------

In the cycle after beat k is accepted, with k >= 10, ``power_valid`` is high
for one cycle and ``power`` and ``power_tag`` hold P(k-10) and the tag of beat
k-10. ``agc_gain`` is the gain register, which in that cycle holds G(k-4).

Flush and reset
---------------

``flush`` acts in every cycle in which it is high, whether or not a beat is
presented, and the beat of that cycle is dropped. It clears the tag counter,
the deskew history, the DC means, the gain (to 4096), the attack age, the
previous fade state, the count of history entries written and every valid
bit. The history contents are not cleared, because the restore condition
excludes entries written before the flush.

Latency and loops
-----------------

==================  ========  ================================================
Path                Beats     Notes
==================  ========  ================================================
datapath            7         input beat n to output beat n
beat power status   11        input beat n to ``power`` of beat n
DC mean loop        1         gain 2^-dc_shift
AGC loop            7         step 2^-a' of G on attack, 2^-d' of G on decay
fade restore        2         request with beat k, load with beat k+1
==================  ========  ================================================

Verification
------------

The directed testbench in dv/ain drives the unit and compares every output
beat and status word with an independent model written from this chapter.

============================  ===================================================================
Case                          Check
============================  ===================================================================
deskew 0, 17 and 32           each lane equals its converter lane delayed by the setting (40 acts
                              as 32)
DC removal                    offsets of +20 and -12 LSB removed to below 1 LSB of mean
I/Q correction                nonzero gain and coupling on both polarizations
AGC attack                    gain falls by more than 3x within 40 beats of an 18 dB rise
AGC decay                     gain rises by less than 25 % within 40 beats of a 12 dB drop and
                              recovers later
AGC loop latency              the first loud beat n first lowers the gain of beat n+7
AGC step response             noise input until the tracking gear is set, then a 12 dB step.
                              Peak-to-peak gain ripple over 1000 beats in tracking is below
                              8 % and a third of the ripple over 200 beats in acquisition,
                              and the first gain change after the step (a fast attack of more
                              than 6 %) comes at most 7 beats after it, the stated loop
                              latency, and at most 24
AGC hold and fade restore     gain restored to the value of the beat before the onset and held
                              through the fade, fade bits by tag
============================  ===================================================================

Every case also compares every output beat, every power status word and the
gain register after every beat with the model, with random gaps between the
valid converter words.
