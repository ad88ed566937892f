Equalizer adaptation
--------------------

pkd_eq_adapt adapts the tap bank of the MIMO equalizer with block updates. It
forms one gradient term per beat from one symbol of both outputs, adds the
terms of a block of B terms in accumulators, and subtracts the scaled sum from
every tap of the bank between beats. The blind errors (CMA and RDE) are formed
from the equalizer output. The decision-directed and pilot errors come from
pkd_phase_out, together with the regressor of their own symbol, which travels
through the lookahead store. A singularity detector watches the two outputs
and reloads the second row when both carry one polarization. The tap bank,
its register window and its bank operations are those of the MIMO equalizer
chapter, with the additions of section Bank operations below.

Modes
~~~~~

The effective mode is one of FROZEN, CMA, RDE and DD. It is registered, so the
mode in cycle c + 1 follows from EQ_CTRL and seq_state in cycle c, as listed
below. EQ_CTRL.FREEZE set gives FROZEN whatever the other fields.

==============  ===============================  ================
EQ_CTRL.MODE    seq_state                        Effective mode
==============  ===============================  ================
0 (AUTO)        0 SETTLE                         FROZEN
0 (AUTO)        1 CMA                            CMA
0 (AUTO)        2 RDE, 3 FRAME, 4 FINE           RDE
0 (AUTO)        5 LOCKED                         DD
0 (AUTO)        6, 7 MANUAL                      FROZEN
1               any                              CMA
2               any                              RDE
3               any                              DD
==============  ===============================  ================

EQ_CTRL resets to AUTO with FREEZE clear, so the bank is frozen in MANUAL
after presetn and every tap keeps the value the register window gave it. In
FROZEN no term is accumulated and no update or detection occurs. CMA and RDE
accumulate blind terms, and DD accumulates decision-directed and pilot terms.
The singularity detector runs in CMA and RDE only.

Every change of the effective mode is a clear (section Clears), so a block
never mixes terms of two modes.

Gradient symbol
~~~~~~~~~~~~~~~

Let n be the number of T/2 beats that arrived at s_valid since aresetn before
the current one. The gradient symbol of the beat is the symbol in lane
l = n mod LANES. The beat has a blind term only if bit l of s_lane_valid is
set, so the gradient lane visits every lane once in LANES beats. One symbol
per beat keeps the gradient at 60 complex products. Let s be that symbol's
index in the stream.

Regressor
~~~~~~~~~

The regressor of symbol s holds the 15 T/2 samples of both inputs that the
filter multiplies for s, u_i[2s + 1 − k] for k = 0 to 14, as the MIMO
equalizer chapter defines them. Each sample part is quantized to 6 bits,

   r = sat6(floor((u + 8) / 16)),

where sat6 clamps to −32 to 31. Samples before the first after aresetn are
zero. The regressor is packed as r_i[k] at bit offset (i·15 + k)·12, as
{Q, I} with 6 bits each, 360 bits in all. The unit keeps, for each lane, the
quantized samples of the symbols that last occupied it in earlier beats (one
per lane at LANES = 16, two at LANES = 4), so that the regressor can reach
seven symbols back across beats. The lane rule must hold at s_valid.

Store regressor
~~~~~~~~~~~~~~~

A decision-directed or pilot error is formed many beats after its symbol left
the equalizer, so the regressor of one symbol per beat travels with the beat
through the lookahead store. pkd_eq_adapt keeps the quantized T/2 beats and
their per-lane histories for REG_DELAY = 20 cycles, the latency of
pkd_mimo_eq, pkd_frame_sync and pkd_freq_rec together (7, 6 and 7 cycles), so
that the T/2 beat at s_valid in cycle t − 20 is the beat at st_valid in cycle
t.

The regressor lane λ of that beat is TAG_GRID_LANE when TAG_GRID of st_tag is
set, and LANES − 1 otherwise, so a beat with a pilot or a training grid point
carries the regressor of that symbol. st_reg_valid is high when st_valid is
high, TAG_SYNC is set, bit λ of TAG_LANE_VALID is set and the T/2 beat 20
cycles earlier was valid. st_regressor is then the regressor of the symbol in
lane λ, by the rules of section Regressor, and zero otherwise.

Blind errors
~~~~~~~~~~~~

The output y = (yI, yQ) of symbol s on output o is taken from m_data of
pkd_mimo_eq in lane l. Each output gives its own error, with

#. p = yI² + yQ², exact and unsigned,
#. d = floor((p − R² + 2^9) / 2^10), 15 bits signed,
#. eI = floor((yI·d + 2^9) / 2^10) and eQ = floor((yQ·d + 2^9) / 2^10),
   16 bits signed.

None of these steps can overflow. The format is that of cfg_active in cycle
t + 7 for the T/2 beat at s_valid in cycle t. In CMA, R² is the constant of
the format in the table below, which is round(E(\|x\|⁴) / E(\|x\|²)) over the
constellation of the specification's Levels section.

==========  ========
Format      CMA R²
==========  ========
QPSK        262088
16-QAM      346421
64-QAM      361978
256-QAM     365523
==========  ========

In RDE, R² is the ring of the format nearest to p. The rings are the distinct
values a² + b² over the pairs of positive levels a and b of the format (1, 3,
9 and 36 rings for QPSK, 16-QAM, 64-QAM and 256-QAM). With the rings in
increasing order, p is given ring j + 1 rather than ring j when
p ≥ ceil((R_j + R_(j+1)) / 2), so a tie goes to the larger ring.

Decision-directed and pilot errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In DD the terms come from pkd_phase_out, one for each row that leaves it with
a valid regressor (chapter Phase output, section Decision-directed error). The
error is taken against a reference scaled by 1 + EQ_DD.REF_SCALE/512. A
term carries the error of both outputs in the equalizer's output frame,
dd_error, the row's regressor, dd_regressor, and dd_pilot, which is set when
the error was taken against a known symbol. A pilot term enters the gradient
with eI and eQ replaced by sat16(e·2^G), where G is EQ_STEP.PILOT_GAIN and
sat16 clamps to −32768 to 32767. A decision-directed term enters unchanged.
Terms that arrive while the mode is not DD are ignored. A DD term is
registered and takes the gradient input in the cycle after dd_valid, so a
blind term that reaches the gradient in that cycle, which can only happen
across a mode change, is dropped.

Gradient and accumulators
~~~~~~~~~~~~~~~~~~~~~~~~~

A term holds e_o for both outputs and r_i for both inputs. For the filter
from input i to output o, tap k, its gradient is g = e_o·conj(r_i[k]), with

* g_re = eI·rI + eQ·rQ,
* g_im = eQ·rI − eI·rQ,

both exact in 23 bits. Each of the 120 parts has an accumulator of 34 bits,
which cannot overflow. A block holds B = EQ_BLOCK.LENGTH + 1 terms (1 to
1,024), with B read in the cycle in which the term is added. The term that
makes the count reach or pass B completes the block, so a B lowered below the
count ends the block at its next term. Its sum goes to the update, and
the accumulators and the count start again from zero.

Update
~~~~~~

Every tap part h on the tap bus carries 8 guard bits f below its LSB. The
two form the fine value w = 2^8·h + f, 24 bits signed in units of 2^−8 of a
tap LSB. With S the shift of the block's mode (EQ_STEP.CMA_SHIFT, RDE_SHIFT
or DD_SHIFT, read in the cycle in which the block's last term is added, and
in DD lowered by 2 while the block count of section Tracking is below its
limit), every tap part of every filter becomes

   w' = sat24(w − Δ − ν),   Δ = floor((2^8·A + 2^(S−1)) / 2^S),

where A is the part's block sum, Δ = 2^8·A when S is 0, ν is the tracking
step of section Tracking, which is zero outside DD, and sat24 clamps to
−2^23 to 2^23 − 1. The tap on the bus is then h' = floor(w' / 2^8). w is the
fine value as the bank holds it in the cycle before the update shows, so a
window write or row operation that showed earlier is included. The window
mask of the MIMO equalizer chapter is applied after the update, so taps
outside the window stay zero.

A tap write, a row shift, a row reload, a bank reset, seq_restart and
seq_eq_restart set f to 128 for every tap part whose h they set, and so does
the window mask. w − 128 is therefore an accumulator of the tap in units of
2^−8 LSB, and h is that accumulator rounded to the nearest LSB, with ties
rounded up. Steps below one LSB add up in f instead of being lost, which
keeps small DD steps moving the taps. The register window reads and writes h
only. The reset step values give a CMA step near 2^−5 of a tap of 1.0 per unit
of normalized gradient over a block, which converges from the centre spike
within the acquisition budget.

Tracking
~~~~~~~~

At 64-QAM near 14 dB about 40 % of the hard decisions are wrong. LMS on such
decisions settles at an output gain near 0.92 rather than 1, and a first-order
update that is quiet enough to keep the output SNR lags a turning
polarization. Three additions to the DD update address this. The reference
of every DD and pilot error is scaled up by 1 + F/512 (F = EQ_DD.REF_SCALE),
which moves the settled gain back to 1. Each tap part carries a velocity that
follows the steady drift of the taps, so that DD_SHIFT can be large. The
first DD blocks after a clear use a larger step, so that the taps left by RDE
converge before the small step takes over.

Each of the 120 tap parts has a velocity V, a signed 24-bit value in units of
2^−8 of a tap LSB. With U = EQ_DD.TRACK_SHIFT, a DD block with sum A gives

* ν = V, in the units of w,
* V' = sat24(V + floor((A + 2^(U−1)) / 2^U)),

where V is the velocity that every earlier block left and sat24 clamps to
−2^23 to 2^23 − 1. For a block whose last term is added in cycle c, U is read
with S in cycle c, V' is formed in cycle c + 1 and holds from cycle c + 2,
and ν is applied with the block's update. With U = 0 both ν and V' are
zero. The blocks of CMA and RDE have ν = 0 and leave V unchanged. A clear in
cycle c sets V to zero from cycle c + 1, ahead of a V' formed in cycle c, so
the velocity starts from zero in each DD run.

The unit counts the DD blocks since the last clear in a 12-bit count n that
stops at 4,095. A DD block uses the shift S = max(DD_SHIFT − 2, 0) instead of
DD_SHIFT when n < 16·EQ_DD.SETTLE, where n counts the blocks before it,
including one that completed in the cycle before, and SETTLE is read with
DD_SHIFT. The register holding the count includes a block from cycle c + 2,
as V' does, and a clear sets it to zero in the same way as V. SETTLE = 0
turns the larger step off. The velocity increment does not depend on the
shift.

The reset values of DD_SHIFT, PILOT_GAIN, TRACK_SHIFT and SETTLE in the
interface description are set for LANES = 16, which forms one DD term per
beat, a quarter of the terms per symbol of LANES = 4. They come from the
double-precision form of this algorithm at 64-QAM, 14 dB, linewidth·Ts = 1e-4,
P = 32 and K = 2, with the polarization turning at 3e-5 rad per symbol,
started from the ideal taps. Over two channel seeds DD_SHIFT = 8, PILOT_GAIN =
2 and TRACK_SHIFT = 6 gave the lowest settled BER of the settings tried, 7.5 %
and 10.1 % above that of a fixed equalizer on the channel without the
rotation, where the former values (DD_SHIFT = 9, TRACK_SHIFT = 8 and SETTLE =
10) gave 11.3 % and 13.5 %. The regressor quantized to 6 bits a part changed
the BER of that form by at most 0.2 % of its value against 8 bits, in six
settings. SETTLE = 1 keeps the larger step for the first 16 blocks after a
clear, about 4,100 symbols at LANES = 16. In a top-level run from the taps
that RDE leaves, the taps took about 17,000 symbols in DD to settle with it,
and in a second run with SETTLE = 3 frame sync had lost its lock by the end.
The DD terms come from rows released by the lookahead store, so at LANES = 16
the loop delay spans several blocks, which is the likely limit on the step.
REF_SCALE keeps its value, which depends on the SNR, since the gain bias of
LMS grows with the noise. At LANES = 4 the same settings adapt about four
times as fast per symbol, so the top-level DD test there keeps the former
values.

Singularity detector
~~~~~~~~~~~~~~~~~~~~

The detector measures the cross-correlation of the two outputs at every
symbol lag within the span of the equalizer, d = −7 to 7. For each beat with a
blind term, let x be the X output of symbol s − 7 and y_m the Y output of
symbol s − m, m = 0 to 14. The terms are

* c_d = x·conj(y_(7+d)), with each part rounded as floor((v + 2^7) / 2^8),
* ex = floor((xI² + xQ² + 2^7) / 2^8) and ey likewise from y_7,

so lag d compares X at symbol t with Y at symbol t − d. Outputs before the
first after aresetn are zero. The unit keeps the outputs that last occupied
each lane in earlier beats (one per lane at LANES = 16, four at LANES = 4).

Statistic terms are formed for the beats with a blind term while
EQ_SING.ENABLE is set in cycle t + 1, and they follow the mode rule of section
Clears. The terms are summed over a statistic block of N = 2^EQ_SING.LOG_TERMS
terms, where values below 4 act as 4 and values above 10 as 10. N is read in
the cycle in which a term is added, and the term that makes the count reach
or pass N completes the block. At the end of the
block the means are taken as floor(sum / N), saturated to 16 bits signed for
the parts of c_d and to 16 bits unsigned for ex and ey. Lag d is singular when

   256·(Re(c̄_d)² + Im(c̄_d)²) ≥ T·ex̄·eȳ,

with T = EQ_SING.THRESHOLD, which is a threshold on the squared normalized
correlation in units of 1/256. For a block whose last term is added in cycle
c, T is read in cycle c + 2 and the detection is made in cycle c + 6. The block
detects when any lag is singular, and the detection carries the smallest such
d as its lag.

The second rule acts on sync_same_training, which frame sync pulses when both
outputs pass its peak threshold for the same training sequence in the same
row. With EQ_SING.TRAINING set, such a pulse in cycle c detects in cycle c + 1.

EQ_SING.ENABLE gates the correlation rule through the statistic terms, and
EQ_SING.TRAINING gates the training rule, which counts only when the effective
mode in the cycle of the pulse is CMA or RDE. A detection requests a reload of
the second row and pulses sing_restart in the cycle in which the reloaded row
shows on the tap bus. In the cycle after the detection, EQ_STATUS.LAG takes
its lag (0 for the training rule) and EQ_STATUS.RULE is set to 1 for the
training rule and 0 otherwise. The first statistic block that completes after
a detection is not tested, because it began while the old second row was in
use. When both rules detect in one cycle, one reload is made, RULE is 0 and
LAG is that of the correlation rule. Adaptation goes on after the reload.

Convergence measure
~~~~~~~~~~~~~~~~~~~

The convergence measure tells the sequencer when CMA has opened the outputs
enough for RDE. It averages the CMA cost of both outputs over measurement
blocks, and it has two rules of convergence. The run rule counts the blocks
in a row whose mean is at or below a threshold. The settled rule follows a
smoothed mean of the blocks and holds once that mean has stopped falling at
or below a ceiling.

Every blind term of mode CMA that is added to the gradient accumulators
gives one cost term,

   c = min(floor((d_X² + d_Y²) / 2^10), 65535),

where d_X and d_Y are the values d of the two outputs, step 2 of section
Blind errors. The cost term of a T/2 beat at s_valid in cycle t is added to
the measure sum in the cycle in which its blind term is added, so it is in
the sum from cycle t + 16. Terms of RDE and DD give no cost term.

A measurement block holds N = 2^EQ_CONV.LOG_TERMS cost terms, where values
below 4 act as 4 and values above 10 as 10. N is read in the cycle in which a
term is added, and the term that makes the count reach or pass N completes
the block. The mean of the block is m = min(floor(sum / N), 65535).

Run rule. A block passes when m is at or below EQ_CONV.THRESHOLD. The run
count holds the number of blocks in a row that passed, saturating at 15, and
a block that does not pass sets it to 0.

Settled rule. The smoothed mean V is kept in U16.4, as 16 times its value in
20 bits, together with a low mark F in the same form and a stall count S of
3 bits. The first block after a clear sets V = 16·m, F = V and S = 0. Each
later block sets

   V' = V + floor((16·m − V) / 4),

and then F = V' and S = 0 when V' ≤ F − 16, that is when the smoothed mean
has made a new low by at least one unit of cost, and S = min(S + 1, 7)
otherwise. The measure has settled when S is at least EQ_CONV.SETTLE, where a
SETTLE of 0 acts as 1, and V is at most 16·EQ_CONV.CEILING.

eq_converged is high in every cycle in which the run count is at least
EQ_CONV.HOLD of that cycle, where a HOLD of 0 acts as 1, or the measure has
settled with SETTLE and CEILING of that cycle.

For a block whose last term is in the sum from cycle c, THRESHOLD is read in
cycle c, the mean shows in EQ_CONV_STATUS.MEAN and the new run count in
EQ_CONV_STATUS.RUN from cycle c + 1, and the new V, F and S hold from cycle
c + 2. EQ_CONV_STATUS.STALL shows S and EQ_CONV_STATUS.AVG shows
min(floor(V / 16), 255). A clear in cycle c (section Clears) drops the cost
term of that cycle, empties the sum and the count, sets the run count to 0
from cycle c + 1 and returns the settled rule to its state before the first
block from cycle c + 1, with V, F and S at 0, also when a block result is due
then. Clears do not change MEAN. A change of the effective mode is a clear,
so eq_converged is low in every mode other than CMA from the cycle after the
change.

The reset values measure blocks of 128 terms, pass a mean of 84 or less for
the run rule and ask for four blocks in a row, and let the measure settle
after four blocks without a new low at a smoothed mean of 94 or less. A
double-precision computation of the cost, with a unit signal power of 2^18 in
the symbol scale and the output gain that minimizes the cost, gives the means
below for 64-QAM, where p is the share of the other polarization's power in
each output. The cost depends on the SNR and on p in the same way, so no
single threshold on it separates a converged output at 10 dB from a mixed
one at 17 dB.

==========  ========  =========  ==========  ==============
SNR         p = 0     p = 0.1    p = 0.2     p = 0.5
==========  ========  =========  ==========  ==============
10 dB       80.1      89.6       96.3        104.1
14 dB       73.1      84.6       92.5        101.6
17 dB       70.3      82.6       91.1        100.7
==========  ========  =========  ==========  ==============

The run rule passes 64-QAM at 14 dB and above once p is below about a tenth,
and it ends CMA early where the cost falls fast. At 10 dB the cost of a
separated output sits within the scatter of the 128-term means around
THRESHOLD, because the misadjustment of CMA and the receiver's own noise add
to the figure above, so a run of four passing blocks may not come within the
CMA timeout. The settled rule ends CMA there once CMA has stopped improving
the taps, and its ceiling lies below the cost of an output that carries both
polarizations at equal power anywhere in the SNR window of 64-QAM, so it
never ends CMA on taps that leave the polarizations mixed. QPSK at 8 dB
gives about 26 when separated and 49 when mixed at equal power, so it leaves
CMA early by the run rule. That is harmless because RDE on one ring
continues CMA.

The reset values of the settled rule were measured on the RTL at the top
level in the product configuration, from aresetn with the sequencer on, by
reading EQ_CONV_STATUS and SEQ_STATUS every few cycles. With 64-QAM at a
linewidth of 3.8·10⁻⁵ and a separating channel, the smoothed mean in the last
blocks of CMA lay between 77 and 81 at LANES = 4 and 10.1 dB, and between 81
and 96 at LANES = 16 and 10.3 to 11.5 dB. In each of these four runs the
settled rule ended CMA, and LOCKED followed at symbols 13,199 (LANES = 4) and
32,162 to 44,554 (LANES = 16). The run count read last in CMA was at most 2
in every run, so the run rule could not have ended it. With both
polarizations at equal power in each output, and CMA held at the centre spike by a CMA_SHIFT of 24, the smoothed
mean never fell below 100 at a stall count of 4 or more at 10 and 17 dB and
either LANES, and CMA did not end. At LANES = 16 and 10 dB a separated output
can therefore sit near CEILING, where the measure settles only on a low
stretch of blocks.

Bank operations
~~~~~~~~~~~~~~~

The bank operations of the MIMO equalizer chapter keep their timing and
priority. The requests below are added, with the cycle in which the result
first shows on the tap bus. taps_load is high in that cycle.

===================  ==========  ===============================================
Request              Result in   Effect
===================  ==========  ===============================================
seq_restart in t     t + 2       bank returned to the centre spike, and a clear
seq_eq_restart in t  t + 2       as seq_restart
update               c + 3       block sum of a term added in cycle c applied
detection in t       t + 9       second row reloaded, sing_restart pulsed
===================  ==========  ===============================================

An update is applied first. A reload or shift result then replaces the second
row, a tap write is applied on top, so the written tap keeps the written
value, and bank_reset, seq_restart or seq_eq_restart wins over all of them. A detection is a
reload request made in the cycle of the detection, so it follows the reload
pipeline of the chapter, and it meets other requests in the same way. A
sing_restart pulse is not given when a bank reset result is due in the same
cycle as the reload result. Later updates apply to the bank as written, so a
tap written while adaptation runs moves on from its written value.

Clears
~~~~~~

A clear occurs in cycle c when the registered bank_reset, seq_restart or
seq_eq_restart request is high in c or the effective mode in c differs from that in c − 1.
It empties the gradient and statistic accumulators, the velocities, both
counts and the DD block count, drops the terms that would be added in cycle c, cancels any update that would show
on the tap bus in cycle c + 2 or later, cancels any detection that would be
made in cycle c + 1 or later, and ends the skipped-block state of the
detector. A detection made in cycle c stands, and so does one from a training
pulse in cycle c − 1. The per-lane histories of the regressor and of the
outputs are kept through a clear, and only aresetn empties them.

Each term keeps the mode in which it was formed, which is the effective mode
in cycle t + 1 for the terms of a T/2 beat at s_valid in cycle t and the mode
in the cycle of dd_valid for a DD term. A term is added only when the
effective mode in the cycle in which it would be added is still its own, so
terms formed before a mode change are dropped. The blind error uses the R²
rule of its own mode.

Latency
~~~~~~~

The blind term of a T/2 beat at s_valid in cycle t reaches the gradient in
cycle t + 15 and is in the accumulators from cycle t + 16. The update of the
block that it completes shows on the tap bus in cycle t + 18. A DD term at
dd_valid in cycle t is in the accumulators from cycle t + 4, and the update
of the block that it completes shows in cycle t + 6. The statistic terms of
the T/2 beat in cycle t are in the statistic accumulators from cycle t + 11,
and the detection of a block that it completes is made in cycle t + 16. Every
beat in flight when an update shows was filtered with the taps before it,
which adds at most 18 cycles to the loop delay of one block.

The stages of the blind term are listed below.

=========  ====================================================================
Cycle      Work
=========  ====================================================================
t + 1      gradient lane, quantized beat
t + 2      regressor
t + 8      outputs of the gradient symbol from pkd_mimo_eq
t + 9      squares of the output parts
t + 10     p
t + 11     ring compares
t + 12     R² and d
t + 13     e, term register (blind or DD term)
t + 14     partial products of the gradient
t + 15     g
t + 16     accumulators, block sum
t + 17     Δ
t + 18     updated bank
=========  ====================================================================

Status
~~~~~~

EQ_STATUS gives the effective mode of the cycle, the lag and rule of the last
detection and the number of updates applied modulo 2^16. The count rises in
the cycle in which an update shows on the tap bus. Updates that are cancelled
or lost to a bank reset are not counted. EQ_STEP.PILOT_GAIN is read in the
cycle of dd_valid. aresetn clears the status, the accumulators, the
velocities, the counts, the convergence measure and the per-lane histories.
