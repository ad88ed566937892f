Demapper and output stage
-------------------------

pkd_demap turns each row of derotated symbols into 5-bit max-log LLRs, marks
the row for the FEC and sends it through a 16-beat output FIFO to m_axis. The
LLRs are computed per dimension, because the Gray labels of a square
constellation split into an I group and a Q group. The output stage sends only
whole superframes and cuts a superframe that cannot be sent whole.

Format of a lane
~~~~~~~~~~~~~~~~

A row takes its settings from the bank of its TAG_EPOCH, read when the row
arrives at s_valid. The one exception is a row with TAG_SF_START set. Its lanes
below TAG_SF_LANE belong to the previous superframe and take the epoch of the
row before, so a format change at an epoch flip applies from the first symbol
of the new superframe. The first row after aresetn, and a row whose TAG_GEN
differs from that of the row before, takes TAG_EPOCH in every lane.

Max-log LLR
~~~~~~~~~~~

Let y be the I or Q part of a symbol (12 bits), m the bits per dimension of
its format and x_0 to x_(2^m − 1) the levels of that dimension, which are the
rounded positive levels given under Frame, Levels, with their negatives. Level x_i carries the Gray group g with i = gray_to_binary(g), MSB
first. For bit j of the group the unit forms the exact max-log difference

   D_j = min over x with bit j = 1 of (y − x)² − min over x with bit j = 0 of (y − x)²,

whose magnitude is below 2^22. It is then scaled by s_llr_scale, which is
⌊REC_LLR_SCALE / 16⌋ with REC_LLR_SCALE = round(2^34 / N0), and quantized
with a step of 0.5:

1. d = sat16(floor(D_j / 32)), clamped to −32768 to 32767.
2. s = floor(s_llr_scale / 16), which is floor(REC_LLR_SCALE / 256) and
   takes up to 20 bits.
3. h = max(0, bitlength(s) − 16) and sm = s >> h, a 16-bit mantissa.
4. LLR = sat5(floor((d·sm + 2^(19 − h)) / 2^(20 − h))), clamped to −15 to 15.

The LLR is thus 2·D_j / N0 on a step of 0.5, within 0.5 + 64/N0 for
unsaturated values, and positive when the bit is more likely 0. For N0 of 1,024 or more, h is 0. s reaches 256,140 at an SNR
of 30 dB, where h is 2. Because d is clamped before it is scaled, an LLR can
stop short of ±15 for N0 above about 144,300 (Es/N0 below 2.6 dB).

Bits b0 to b(m − 1) of a symbol come from I and bits bm to b(2m − 1) from Q.
Label bit k goes to LLR slot k of its lane and polarization, and slots from 2m
to 7 are zero. Every slot of a lane that is not valid at the output is zero.

The implementation finds the nearest level and the nearest level with bit j
flipped from \|y\| and a small constant table, and forms D_j as
(x_n − x_c)·(2\|y\| − x_n − x_c). It matches the definition above for every
12-bit y and every format.

Signal monitors
~~~~~~~~~~~~~~~

The monitors measure the error power of the derotated pilots against their
known symbols and of the data symbols against their hard decisions, for each
polarization. They average over a window of 2^A pilots. The SNR readings and
the N0 estimate take the signal power from the correlation of the pilots with
their known symbols, so they do not depend on the scale at which the
constellation arrives. The N0 estimate can replace n0_default in the Kalman
smoother.

A row counts when it arrives at s_valid in cycle t with TAG_SYNC set,
TAG_GEN equal to lock_gen and out_enable high, and it is added to the window
in cycle t + 5 if TAG_GEN still equals lock_gen then and out_enable has been
high in every cycle from t to t + 5. out_enable is seq_out_enable, which is
high in LOCKED and follows frame lock in MANUAL (chapter Acquisition
sequencer). The window therefore holds only pilots and data that arrive
after the sequencer has reached LOCKED, when the training estimate, the fine
loop and the alias check are done, and the first estimate after an
acquisition describes the signal that the output carries. Pilots of FRAME
and FINE, taken before carrier recovery has converged, turn against their
known points and would give an estimate far above the noise of the signal. In a counted row the lanes are used as
follows.

* The pilot is the lane TAG_GRID_LANE when TAG_GRID is set and that lane is in
  TAG_LANE_VALID. Its known point x has the I part +362 when bit 0 of the
  polarization's TAG_GRID_SYM code is 1 and −362 when it is 0, and the Q part
  likewise from bit 1. Grid points inside the training count as pilots.
* A data lane is a lane in TAG_LANE_VALID that is neither in TAG_TRAIN_MASK
  nor the pilot. Its reference is the hard decision of s_decision, which is
  sliced in the format of the symbol's own bank.

With z the derotated symbol of s_data, sI = +1 when bit 0 of the code is 1 and
−1 when it is 0, and sQ likewise from bit 1, each pilot gives

* ep = (zI − xI)² + (zQ − xQ)²,
* u = sI·zI + sQ·zQ,

and each data lane gives ed = (zI − dI)² + (zQ − dQ)². u is the pilot's
amplitude along its known point, scaled by sqrt(2), so it is 724 for a pilot
at the nominal scale, and its variance is N0 for a pilot in complex noise of
variance N0. Only the part along the known point is used for SNR and N0,
because the final phase of a pilot is formed partly from its own sample, which
removes part of its quadrature noise. Every value is an exact integer, and
every sum below is exact.

The window holds, for each polarization p, the pilot sums SP_p = Σ ep,
SU_p = Σ u and SQ_p = Σ u², the data sum SD_p and, shared by both
polarizations, the pilot count n and the data count C. A counted row adds its
pilot, if any, and all its data lanes. A is MON_CTRL.AVG_LOG2 limited to 6 to
12, sampled when the first pilot of each window is added. The row whose pilot
makes n equal to 2^A completes the window, with all its data lanes, and the
next window starts empty.

At the end of a window the monitor forms, for each polarization,

   V_p = SQ_p − ⌊SU_p² / 2^A⌋,

which is 2^A times the variance of u and is never negative. The readings are
listed below, where satN limits a value to 0 to 2^N − 1 and a quotient with a
zero divisor is all ones.

=================  ==================================================================  ===============
Reading            Value                                                               Format
=================  ==================================================================  ===============
mon_evm_pilot_p    sat16(SP_p >> (A + 2))                                              U0.16 of Es
mon_evm_data_p     sat16(⌊SD_p / (4·C)⌋)                                               U0.16 of Es
mon_snr_p          sat16(⌊⌊SU_p² / 2^(A − 5)⌋ / V_p⌋)                                  U10.6
n0_estimate        max(1, sat24(⌊64·(V_X + V_Y) / ⌊(SU_X² + SU_Y²) / 2^(A + 13)⌋⌋))    amplitude²
=================  ==================================================================  ===============

Es is 512², so an EVM reading v stands for a mean error power of v·2^−16·Es,
and software gives the EVM in dB as 10·log10(v / 65536) and in percent as
100·sqrt(v / 65536). mon_snr_p is (mean of u)² / (2·variance of u), the power
of the received pilot over the noise power, and it reads 10·log10(v / 64) dB,
saturating above 30.1 dB. n0_estimate is the noise variance of both
polarizations referred to the nominal scale, 2·Es times the sum of the two
variances of u over the sum of the two squared means of u, in the units of
n0_default, so the SNR in dB is 10·log10(262144 / n0_estimate). The
quotients are formed by five pkd_seq_div instances with NUM_W = 45 and
DEN_W = 37, started together. Every numerator fits 45 bits and every divisor
37 bits for every 12-bit z and every A.

The SNR readings and the N0 estimate measure the signal at the demapper
input, including the noise that the receiver adds itself. With a noiseless
channel that noise is listed below for 64-QAM, as the error power after a
least-squares complex gain over the signal power, for X and Y. The front end
figures are taken at the interpolator output at the symbol centres, with the
bit-true conditioning and a double-precision interpolator, from symbol 15,000
of a run of 40,000 symbols. The conditioning loops start from reset at their
reset shifts and shift through their gears as chapter Input conditioning
describes. The monitor figures are 2·(variance of u) / (mean of u)² from the
bit-true chain. make noise-floor measures the table.

==============================================  ==============  ==============
Source                                          LANES = 4, dB   LANES = 16, dB
==============================================  ==============  ==============
Cubic interpolation, conditioning loops off     −33.3, −33.2    −33.3, −33.2
With the DC loop alone                          −31.5, −33.0    −31.7, −33.2
With the AGC alone                              −33.1, −32.9    −33.1, −32.9
With the I/Q loop alone                         −33.3, −33.2    −33.3, −33.2
Front end with all loops                        −31.8, −32.2    −31.8, −32.4
At the monitor, Δν·Ts = 1e-4                    −31.5, −31.6    −31.4, −31.5
==============================================  ==============  ==============

The floor is set by the algorithm and not by a word width. Once the loops
track, the interpolator sets it. The noise that all loops add together lies
at −37.0 and −39.4 dB at LANES = 4 and at −37.1 and −40.3 dB at LANES = 16,
and most of it is the DC loop in X. The signal of this run has no carrier
offset, and its mean lies 37 dB below its power in X and 43 dB in Y, so
the DC loop removes part of the signal itself. The readings fall short of the channel's
Es/N0 as it approaches the floor, and at 20 dB a floor of −31.5 dB alone
lowers them by 0.3 dB.

The window completes at its last pilot, and this pilot is the point in the
stream at which the estimate completes. For a completing row at s_valid in
cycle t, every reading changes in cycle t + 57, and mon_count, a 16-bit count
of completed windows that wraps, increments in that cycle. n0_update is high
in the same cycle for one cycle with n0_update_value equal to the new
n0_estimate, n0_update_block equal to the block that the pilot starts and
n0_update_gen equal to the row's TAG_GEN. The block is TAG_BLOCK_SEQ when the
pilot is in lane 0 and TAG_BLOCK_SEQ + 1 modulo 1,024 otherwise.
n0_estimate_valid is set by the first completed window.

aresetn clears the window, every reading, mon_count and n0_estimate_valid. A
change of lock_gen empties the window in progress in the cycle in which
lock_gen changes, and so does every cycle in which out_enable is low.
Neither affects the readings or the estimate, and no row is added in such a
cycle. A commit does not affect the monitors.

Pilot slips
~~~~~~~~~~~

pilot_slip bit p is high for one cycle when the pilot of a counted row lies in
another quadrant than its known point, that is when the sign bit of zI equals
bit 0 of the code or the sign bit of zQ equals bit 1. A zero part counts as
positive. For a row at s_valid in cycle t the pulse is in cycle t + 5. It
depends only on the conditions of cycle t, so a counted row that a later low
out_enable keeps from the window still gives its pulse.

Superframe tracking
~~~~~~~~~~~~~~~~~~~

Rows arrive with head lane 0 and every lane valid, at most one per cycle. The
output stage decides the fate of each row in the cycle it reaches the stage,
which is 9 cycles after its s_valid. out_enable and lock_gen are sampled in
that cycle.

The stage is either idle or sending one superframe. A superframe start is due
when its row carries TAG_SF_START and TAG_SYNC, TAG_GEN equals lock_gen and
out_enable is high. A due start opens a superframe when all of the following
hold:

* the stage is idle, or the superframe being sent ends in this row,
* the row does not cut the superframe being sent,
* no discard beat is owed after this cycle (section Cut superframes),
* the FIFO holds at most 14 beats, counting a beat that the stage writes in
  the same cycle.

A due start that does not open a superframe discards it, as section Cut
superframes describes. A superframe whose start passed before out_enable rose
is not sent and not flagged, and neither is the superframe in which lock was
declared, because its start row does not carry TAG_SYNC.

A loss of frame changes lock_gen, which cuts the superframe being sent and
flushes the symbol store. The later superframes of the old generation are
flushed or reach the stage with a TAG_GEN other than lock_gen, so none of
their starts is due, and they are neither sent nor flagged.

On opening, the stage latches the superframe length L = CFG_M·CFG_P and the
format from the row's settings, and the row's TAG_GEN. Positions
count from the superframe's first symbol, so lane l of the opening row holds
position l − TAG_SF_LANE and each later row adds LANES. Positions 0 to 63 are
training.

Markers
~~~~~~~

The tuser fields of a beat of an open superframe are formed as listed below.

=============  =============================================================
Field          Value
=============  =============================================================
lane_valid     lanes with lane_valid set, TAG_TRAIN_MASK clear and a
               position from 64 to L − 1
pilot          the lane TAG_GRID_LANE when TAG_GRID is set and that lane is
               in lane_valid
sf_start       set when the row holds position 64
sf_lane        lane of position 64, otherwise zero
format         the superframe's format
discard        zero
=============  =============================================================

tlast is set on the row that holds position L − 1. A row with no lane in
lane_valid and no tlast is not written to the FIFO. Rows reaching an idle stage
are dropped, and those of a discarded superframe are flagged by its discard
beat.

Cut superframes
~~~~~~~~~~~~~~~

The FIFO count covers every beat written and not yet taken at m_axis, including
those held after the RAM. One entry is kept free while a superframe is open.
A row that would be written finds space only when the FIFO holds at most 14
beats, judged on the count at the start of the cycle without the beat that may
leave in it. The superframe being sent is cut in the first cycle in which one
of the following holds:

* a row to be written finds 15 beats in the FIFO,
* out_enable is low,
* lock_gen differs from the superframe's generation,
* a row arrives with TAG_SYNC low or another TAG_GEN,
* a row carries TAG_SF_START and the superframe does not end at the lane before
  TAG_SF_LANE in that row.

A cut drops the row of that cycle, if any, and writes into the kept entry a
discard beat, which has tlast and discard set, lane_valid, pilot, sf_start and
sf_lane clear, the superframe's format and all-zero tdata. The stage is then
idle.

With m_axis_tready high, the FIFO holds the beats written in the last four
cycles, which is its steady level. When m_axis_tready falls from that level,
every beat written from four cycles before the fall stays in the FIFO until
m_axis_tready rises, and the count of the cycle in which it rises does not yet
include the beat that leaves. A row can therefore find 15 beats no earlier than
11 cycles after the fall, so m_axis_tready may stay low for 10 cycles without a
cut. A longer stall cuts the superframe being sent when 15 beats have been
written since four cycles before the fall and a further row to be written
arrives before or in the cycle in which m_axis_tready rises. Rows write a beat
in most cycles, so a stall of 11 cycles often cuts, and each cycle without a
written beat lets the stall last one cycle longer.

A superframe is discarded whole when its start is due but does not open,
because the FIFO is too full, because the same row cuts the superframe being
sent, or because discard beats are still owed. One discard beat is owed for
each such superframe, and its rows are dropped. While the stage is idle and a
beat is owed, a discard beat is written in every cycle in which the FIFO holds
at most 15 beats, so it may take the last entry. An owed beat carries the
format of the latest superframe discarded whole. No superframe opens while a
beat stays owed, so the owed beats always precede the next superframe sent. The
count of owed beats saturates at 2^32 − 1.

The FEC thus sees each superframe that the block discards as one beat with
discard set, either as the last beat of a cut superframe or as a beat alone in
place of a superframe discarded whole. Superframes that are neither sent nor
discarded are those given under Superframe tracking. sf_discard is high for one
cycle in the cycle after each discard beat is written, so the SF_DISCARD
interrupt source and DISCARD_COUNT count discard beats as they enter the FIFO.
Once every owed beat is written, DISCARD_COUNT equals the number of discarded
superframes.

Output FIFO
~~~~~~~~~~~

The FIFO holds 16 beats of tdata, tuser and tlast in two pkd_ram_sp banks of 8
words, one for even entries and one for odd entries. A beat is registered on
entry and written to its bank in the next cycle. Three registers after the RAM
hold the beat on m_axis and the two behind it. A read is issued whenever the
RAM holds a beat and one of the three is free for it, counting a read still in
flight and the beat that leaves in the same cycle.

A read and a write on different banks proceed together. When the registered
beat and a read need the same bank, the read goes first and the beat moves to
a second register. From there it is written in the next cycle, ahead of a read
of the same bank. A read is therefore delayed only after a cycle in which the
three places after the RAM were all taken, and the third place covers that
cycle.

m_axis_tvalid is low only when every beat in the FIFO was written in the last
three cycles. After a ready drop the output sends one beat per cycle until it
has caught up, so each cycle with m_axis_tready low costs no further output
cycle. Above the steady level given under Cut superframes, the FIFO level is
then the number of cycles with m_axis_tready low less the number of cycles
without a written beat. A sink that is ready in more cycles than rows are
written keeps that difference bounded, and it can cause a cut only once the
difference reaches 11. Beats leave in the order they were written, and
m_axis_tdata, m_axis_tuser and m_axis_tlast hold while m_axis_tvalid is high
and m_axis_tready is low.

sf_sent
~~~~~~~

sf_sent is high for one cycle in the cycle after a beat with tlast set and
discard clear is taken at m_axis, so it counts the superframes that left the
output complete.

out_epoch
~~~~~~~~~

out_epoch is the TAG_EPOCH of the last row seen at s_valid, one cycle later.
Every row of an older epoch has read its bank by then. aresetn sets out_epoch
to 0.

Latency
~~~~~~~

A row whose s_valid is in cycle t, reaching an empty FIFO with m_axis_tready
high, appears on m_axis in cycle t + 13. Nine register stages form the LLRs
(input and magnitude, nearest level, table, candidate, offset, product, clamp,
scaling and final clamp). The slot order and the output stage decision follow
in cycle t + 9, which registers the beat for the FIFO. The RAM write, the read
and the output register take one cycle each.
