Input conditioning
------------------

pkd_input_cond removes DC, corrects I/Q gain and phase imbalance and scales
each component to a target RMS. Each polarization is handled alone by the
same logic. A beat holds N = 2·LANES samples per polarization (N = 32 at
LANES = 16, N = 8 at LANES = 4), and n = log2(N) below.

The correction of a sample uses five estimates per polarization. DC is taken
from a leaky mean of the raw beat sums. The phase coefficient C removes the
part of Q that is correlated with I, which is Gram-Schmidt orthogonalization.
The gains G_I and G_Q then bring each component to the target RMS on its own,
which also corrects the I/Q gain imbalance. The RMS is taken over every
sample with signal and noise together, not at the symbol centres alone. The
estimates are updated once per beat from the statistics of an earlier beat,
as described in section Estimate updates. The loops settle at the programmed
gains and then shift down in five gears to track with gains 32 times smaller,
so that their own noise stays well below that of the timing interpolator.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity, and sat(a) limits a to the range −511 to +511.

Sample correction
~~~~~~~~~~~~~~~~~

The estimate registers hold the fixed-point values below. The applied value
is the part of the register that enters the sample arithmetic.

=========  ========  ========  ===================  ====================
Estimate   Register  Format    Applied value        Applied format
=========  ========  ========  ===================  ====================
DC_I       24 bit    S7.16     (DC_I + 2^11) >> 12  S7.4, 12 bit
DC_Q       24 bit    S7.16     (DC_Q + 2^11) >> 12  S7.4, 12 bit
C          24 bit    S1.22     C >> 8               S1.14, 16 bit
G_I        27 bit    U4.23     G_I >> 12            U4.11, 15 bit
G_Q        27 bit    U4.23     G_Q >> 12            U4.11, 15 bit
=========  ========  ========  ===================  ====================

With the applied values written dc_I, dc_Q, c, g_I and g_Q, an input sample
(x_I, x_Q) is corrected in four steps.

#. DC removal gives u_I = 16·x_I − dc_I and u_Q = 16·x_Q − dc_Q, both S8.4 in
   13 bits.
#. Orthogonalization gives v_Q = u_Q − ((c·u_I + 2^13) >> 14), S10.4 in 15
   bits.
#. Scaling gives the wide products p_I = g_I·u_I + 2^14 and
   p_Q = g_Q·v_Q + 2^14.
#. The outputs are y_I = sat(p_I >> 15) and y_Q = sat(p_Q >> 15).

No intermediate value can overflow its width, so no other saturation is
applied. Every sample of a beat uses the same estimates.

Beat statistics
~~~~~~~~~~~~~~~

For every beat the unit forms the sums below over the N samples of each
polarization.

=========  ==================  ========================================
Sum        Definition          Width
=========  ==================  ========================================
A_I, A_Q   Σ x_I, Σ x_Q        n + 8 bits, signed, raw input samples
P_I, P_Q   Σ y_I², Σ y_Q²      n + 18 bits, unsigned, corrected outputs
X          Σ y_I·y_Q           n + 19 bits, signed, corrected outputs
=========  ==================  ========================================

Estimate updates
~~~~~~~~~~~~~~~~

Beats are counted from 0 after reset. The arrival of beat k + D updates every
enabled estimate from the statistics of beat k, where D = 9 at LANES = 16 and
D = 8 at LANES = 4. Beat k + D itself is still corrected with the estimates
held before that update, so beat m uses the estimates formed from the
statistics of beats 0 to m − D − 1. The first D beats make no update. Because
the rule counts beats and not cycles, the result does not depend on gaps in
s_valid.

With T = cond_agc_target and the gear g of section AGC settling and loop
gears, the shifts are s_dc = cond_dc_shift + g, s_iq = cond_iq_shift + g and
s_agc = cond_agc_shift + g, and the updates are the following.

* DC_I ← DC_I − (DC_I >> s_dc) + ((A_I << (16 − n)) >> s_dc), and likewise
  for Q. Each of the two terms is shifted on its own before the sum. Shifting
  their difference instead, as in DC_I + (((A_I << (16 − n)) − DC_I) >> s_dc),
  is not equivalent, because it gives a result lower by one whenever the
  value of the low s_dc bits of DC_I exceeds that of A_I << (16 − n). The
  result stays within the range of A_I·2^(16−n), so no limit is needed.
* C ← clamp(C + ((X << (9 − n)) >> s_iq), −2^23, 2^23 − 1).
* G_I ← clamp(G_I + (((N·T² − P_I) << (10 − n)) >> s_agc), 0, 2^27 − 1),
  and likewise for Q.

The steps are normalized by 2^13, which is close to T² at the default target
of 91. The shift controls are read one cycle before the update, and the gear
is the one left by the previous update. The term N·T² − P is formed when the
statistics of beat k are complete, from the value that cond_agc_target had
D − 2 cycles after beat k entered.

AGC settling and loop gears
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every update also averages the AGC error of each of the four components
(I and Q of X and Y). With E = N·T² − P and the limit e = max(E, −N·T²), the
average is W ← W − (W >> 6) + e, a signed register of n + 28 bits that holds
64 times the mean error. The limit lets an overdriven input leave the range
as fast as a missing one. While the AGC enable bit is low, every W is held
at 0. The limit applies where P > 2·N·T², which is decided with the error
term when the statistics are complete, and the limit value and the range
bounds below follow cond_agc_target two cycles before the update.

Each update then takes the steps below, in order, with the W values and the
counts held before it.

#. W is in range when \|W\| ≤ 16·N·T² (a power error within ±1/4) and lost
   when \|W\| > 32·N·T² (a power error beyond ±1/2).
#. The settle count S (0 to 128) is cleared when any W is lost. Otherwise it
   counts up to 128 while all four W are in range, and an update with a W
   out of range clears it only while S is below 128.
#. The AGC is settled while S = 128. AGC_SETTLED is cleared only when a W is
   lost, so the settled state has hysteresis between ±1/4 and ±1/2.
#. The gear g (0 to 5) and the gear count R are cleared when any W is lost.
   While the AGC is settled and g < 5, R counts the updates, and when
   R + 1 reaches 2^(cond_dc_shift + g), g rises by one and R is cleared.

Gear 0 is the settle phase and gears 1 to 5 the track phase. Each gear lasts
one time constant of the DC loop at that gear, so a DC error left by the
previous gear decays as the loop narrows, and every loop steps 2^g times
finer than its register says. At the reset shifts and an input level near
the target the AGC is settled 128 updates after the first, gear 1 starts 256
updates later, and gear 5 is reached 7,936 updates after the AGC settled
(about 29,800 symbols at LANES = 4 and 119,000 at LANES = 16). A power step of
more than about 1.8 dB up or 3 dB down loses the range and starts again from
gear 0.

The table below lists the status outputs. Both are delayed by 14 cycles
after the update, so they change when the beat whose update changed them
reaches the equalizer input (chapter Acquisition sequencer, SETTLE).

================  =====  ==================================================
Output            Bits   Meaning
================  =====  ==================================================
agc_settled       1      S = 128, the AGC is settled
cond_gear         3      gear g, 0 in the settle phase and 1 to 5 in track
================  =====  ==================================================

Loop gain and delay
~~~~~~~~~~~~~~~~~~~

DC removal is a feed-forward filter of the raw input, so its delay of D + 1
beats does not affect stability. The I/Q and AGC loops see the same delay of
D + 1 beats. For small errors they behave as first-order loops with the gains
below, where g_I, g_Q and g are applied gains in real units (g is the gain of
the component that the AGC loop controls).

==========  ==========================================
Loop        Gain per beat
==========  ==========================================
I/Q phase   κ = 2^(−s_iq)·(T²/8192)·(g_Q/g_I)
AGC         κ = 2^(1 − s_agc)·(T²/8192)/g
==========  ==========================================

A first-order loop e(k) = e(k−1) − κ·e(k−1−D) is stable for
κ < 2·sin(π/(4D + 2)), which is 0.165 at D = 9 and 0.185 at D = 8. At the
default target and shifts the I/Q gain is close to 2^−8 and the AGC gain is
below 0.045 for every input that an 8-bit converter can deliver (g ≥ 0.71), so
both loops are stable with a wide margin. Shifts below 4 can make them
unstable. Every gear above 0 halves the gains.

Live controls
~~~~~~~~~~~~~

The live controls of the unit are listed below.

================  =====  ==================================================
Control           Bits   Meaning
================  =====  ==================================================
cond_enable       3      bit 0 DC removal, bit 1 I/Q correction, bit 2 AGC
cond_dc_shift     4      s_dc, leak of the DC mean
cond_iq_shift     4      s_iq, gain of the I/Q phase loop
cond_agc_shift    4      s_agc, gain of the AGC loops
cond_agc_target   10     T, target RMS of y_I and y_Q, unsigned
================  =====  ==================================================

While an enable bit is low, its estimates are held at their reset values
(DC 0, C 0, G 2^23, which is a gain of 1.0) and make no update. When the bit
is set again they start from those values. The enable bits are read in
every cycle, so a change is seen by the next beat that arrives.

Reset and latency
~~~~~~~~~~~~~~~~~

aresetn clears the estimates to the values above, the beat count, the
statistics queue, the error averages, S, g, R and the status delay. m_valid
follows s_valid after exactly 5 cycles, and every input beat gives one output
beat.
