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
``ain_ddc_valid``   out        logic                     output beat valid, also to nsy_fsy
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
value. Reset sets the register, as nsy_sup holds its flush outputs high in
reset, so no converter beat is accepted in the first clock after reset. ``hold`` acts in the clock in which it reaches the port.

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
applied update (rows 4 to 6 of the table) makes R = 0 when ``agc_locked`` is
low before the update, or when the power is an underload (4P < T) and R is
below 255. Otherwise it makes R = min(R + 1, 255). The update uses the
tracking gear when R = 255 before it. A restore load sets R from the history
(`Fade restore`_). The loop thus needs 255 updates in a row without a beat at
a quarter of the target or less to reach the tracking gear, so a gain still
far below its settled value, whose peaks may already exceed T, keeps the
acquisition gear. The gear returns to acquisition after a flush and whenever
the loop loses ``agc_locked``, for example when no attack has been taken for
1023 updates after the power fell.

An underload in the tracking gear takes the acquisition decay but keeps the
gear. The beats of a deep fade that reach the loop before the fade decision
are underloads or close to it, and in the acquisition gear the loop follows
a 10 dB fade within about 150 beats at d = 7. At a low Es/N0 that is sooner
than the fade detector finds its run of low power samples, so the fade would
not be detected at all.

The ratio of the two steps, and with it the settled level, is kept only while
a + 4 and d + 4 are at most 15 and rnd(G, d') is at least 1, so ``agc_attack``
and ``agc_decay`` should stay at or below 11 when the tracking gear is used.

``agc_locked`` is high when the gain is not at either limit (64 or 65535) and
an attack step was taken within the last 1023 updates. An attack age counter
is cleared by an attack step and otherwise counts applied updates (the first
three rows of the table do not count), saturating at 1023, which is also its
reset and flush value. ``agc_locked`` = (age < 1023) and 64 < G < 65535, read
from the registers in the same cycle as ``agc_gain``.

With the gain limited to 65535 (16 times), rails at u LSB rms give a beat
power of at most 64 (16 u)^2. At the reset target (T = 2^21) the AGC
therefore settles only for converter rails above about 11 LSB rms. A weaker
input leaves the gain at its limit, ``agc_locked`` low and the sequencer in
SUP_AGC, and needs a lower ``AIN_AGC.TARGET``.

A gain average A (24 bits unsigned, value = A / 2^8 gain units) is kept for
the fade restore. It is 4096 * 2^8 after reset and flush and changes only with
an applied update, from the gain register G as it stands before the update:

  A' = A + rnd(G * 2^8 - A, 8)      when ``agc_locked`` is high before the
                                    update and the power is not an overload

  A' = G * 2^8                      otherwise

with overload meaning P > 2T as in the gear rule. The difference is formed at
26 bits. A stays between the smallest and the largest gain it has averaged, so
A >> 8 lies in [64, 65535]. With its time constant of 256 updates the average
carries only a small part of the ripple of the acquisition gear, whose peaks
stay below an overload in steady state. The average equals the gain while the loop is not
locked and on every overload attack, so it follows both ramps of an
acquisition: the decay from a low gain, and the run of overload attacks that
brings the gain down from its limit when a signal returns after a loss.

Fade restore
------------

The fade decision comes late, so the loop has already updated on the beats
between the onset and the decision, and in a deep fade those are underloads.
The restore returns the loop to its state before the onset. The loop state of
every beat is written at stage 6 into a history of 2048 entries addressed by
the low 11 bits of the tag. An entry holds A >> 8 (16 bits), R (8 bits) and
the attack age (10 bits) as they stand in the cycle the beat is written, which
is the state that gave the gain of that beat. The history is a 512 x 136
``nsy_ram_1r1w`` holding four entries per word, and the entries of the group of
four being filled wait in flops until the group is complete. The history
covers 2048 converter beats. At D = 64 the fade detector decides about
64(N + 3) + 97 converter beats after the onset, with N = ``fade_win``
(nsy_sup chapter), which is about 800 beats at the reset N of 8 and 1,250 at
N = 15.

A fade is in effect for beat k when ``fade.active`` arriving with beat k is set
and ``fade.ended`` is clear. A restore is requested in the cycle beat k is
accepted when ``agc_en`` is set, a fade is in effect for beat k and none was
for the previous accepted beat (after a flush or reset there is no previous
fade). With ``onset`` arriving with beat k, the request reads the first of
these sources that applies.

- The kept entry below, when it is valid and its onset equals ``onset``. This
  is a reopened window. The fade detector reopens an ended window with its
  earlier onset, so the window again marks every beat from that onset as
  faded, and the history entry of onset-1 may already be overwritten.
- The history entry of the beat tagged onset-1, when
  1 <= delta <= min(2047, k-5) with

    delta = (tag(k-5) - onset + 1) mod 2^16.

  Otherwise the onset is in the future (nothing to undo) or older than the
  history, and nothing is done.

An entry loaded from the history is also kept in flops, together with the
``onset`` of the request that read it. The kept entry becomes valid with that
load and invalid when a beat is accepted with ``fade.active`` clear, which
takes precedence, and on a flush. A window that opens with a new onset in the
clock after an ended window closes is not taken for a reopen, even when no
beat is accepted in the clock of the closed state, because its onset differs
from the kept one.

When an entry (g, r, e) is read, the loop is loaded in the cycle beat k+1 is
accepted, in place of the normal update of that cycle, with G = g,
A = g * 2^8, R = r and attack age e. The history is read in the request
cycle, so the stage 6 write of the load cycle is never seen by the restore,
even at delta = 2047 where both use the same address. In beat terms, G(k-4)
follows the normal rule and G(k-3) = g. A change of ``onset`` while a fade is
in effect, as when the detector moves the onset of a long fade, requests
nothing.

The gain is loaded from the average, not from the gain of the beat before the
onset, because in the acquisition gear that gain can lie in a ripple trough.
Held through the fade, a trough gain keeps the power of a returning signal
under the end level of the fade detector, and the fade does not end. Loading R
and the age returns the loop to the gear it had before the onset.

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
``power`` and ``power_tag`` are 0 after reset and keep their values through a
flush.

Flush and reset
---------------

``flush`` acts in every cycle in which it is high, whether or not a beat is
presented, and the beat of that cycle is dropped. It clears the tag counter,
the deskew history, the DC means, the gain (to 4096), the gain average, the
attack age, the run counter, the previous fade state, the kept entry, the
count of history entries written and every valid bit. The history contents are not cleared, because the restore condition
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
AGC hold and fade restore     gain restored to the average of the beat before the onset and
                              held through the fade, fade bits by tag
AGC gear after a fade         tracking gear set, then a 20 dB fade of 300 beats decided 16 beats
                              after the window's onset, once with the onset at the start of the
                              fade and once 30 beats into it, at ``agc_attack`` = 3. No one-beat
                              gain fall in the 600 beats after the fade exceeds 2 % (a tracking
                              attack is 0.8 %, an acquisition attack 12.5 %)
Fade in a ripple trough       acquisition gear kept by one beat of zeros in 150, and a window
                              opened on an unfaded signal after the deepest gain trough (at
                              least 10 % under the mean gain). The restored gain lies within
                              5 % of the mean gain of the 1000 beats before the onset, and the
                              mean beat power while held is at least 0.6875 (the reset end
                              level of the fade detector) of the mean before the onset. No beat
                              power in the 1000 beats before the onset is an overload
Reopened fade                 a window that ends and is reopened by a second 20 dB fade reloads
                              the gain of its first restore, holds it to the end of the second
                              fade and leaves the tracking gear as in the gear case
Window after a closed window  a window held after its end closes in a clock without a valid
                              converter word, and a window with a new onset opens in the next
                              accepted beat. The restored gain is the average of the beat before
                              the new onset, not the kept entry of the first window
Fade after a return           gain at its limit on a weak input, then a 20 dB rise and a fade
                              window opened 60 beats after the first attack. The restored gain
                              lies within 2 dB of the gain of the beat before the onset
Reset after a run             ``power``, ``power_tag`` and ``power_valid`` read 0 in every
                              reset cycle and after it
============================  ===================================================================

Every case also compares every output beat, every power status word and the
gain register after every beat with the model, with random gaps between the
valid converter words. The model comparison ``cmp-ain`` runs the model of
dv/model against the unit, including windows that are reopened with an onset
inside and outside the history, a window with a new onset that opens in the
clock after a closed one, and a fade shortly after a signal's return.
