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

whose magnitude is below 2^22. It is then scaled by s_llr_scale,
which is round(2^34 / N0), and quantized with a step of 0.5:

1. d = sat16(floor(D_j / 32)), clamped to −32768 to 32767.
2. s = floor(s_llr_scale / 256), 16 bits unsigned.
3. LLR = sat5(floor((d·s + 2^19) / 2^20)), clamped to −15 to 15.

The LLR is thus round(2·D_j / N0) for unsaturated values, positive when the bit
is more likely 0. Because d is clamped before it is scaled, an LLR can stop
short of ±15 when s_llr_scale is below 119,040 (N0 above about 144,300, Es/N0
below 2.6 dB).

Bits b0 to b(m − 1) of a symbol come from I and bits bm to b(2m − 1) from Q.
Label bit k goes to LLR slot k of its lane and polarization, and slots from 2m
to 7 are zero. Every slot of a lane that is not valid at the output is zero.

The implementation finds the nearest level and the nearest level with bit j
flipped from \|y\| and a small constant table, and forms D_j as
(x_n − x_c)·(2\|y\| − x_n − x_c). It matches the definition above for every
12-bit y and every format.

Superframe tracking
~~~~~~~~~~~~~~~~~~~

Rows arrive with head lane 0 and every lane valid, at most one per cycle. The
output stage decides the fate of each row in the cycle it reaches the stage,
which is 9 cycles after its s_valid. out_enable and lock_gen are sampled in
that cycle.

The stage is either idle or sending one superframe. A row opens a superframe
when all of the following hold:

* the stage is idle, or the superframe being sent ends in this row,
* the row carries TAG_SF_START and TAG_SYNC, and TAG_GEN equals lock_gen,
* out_enable is high,
* the FIFO holds at most 14 beats, counting a beat that the same row writes
  for the superframe it ends.

A superframe whose start passed before out_enable rose is therefore not sent,
and neither is the superframe in which lock was declared, because its start
row does not carry TAG_SYNC.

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
are dropped.

Cut superframes
~~~~~~~~~~~~~~~

The FIFO count covers every beat written and not yet taken at m_axis, including
the two held after the RAM. One entry is kept free while a superframe is open.
A row that would be written finds space only when the FIFO holds at most 14 beats, judged on the
count at the start of the cycle without the beat that may leave in it. The
superframe being sent is cut in the first cycle in which one of the following
holds:

* a row to be written finds 15 beats in the FIFO,
* out_enable is low,
* lock_gen differs from the superframe's generation,
* a row arrives with TAG_SYNC low or another TAG_GEN,
* a row carries TAG_SF_START and the superframe does not end at the lane before
  TAG_SF_LANE in that row.

A cut drops the row of that cycle, if any, and writes into the kept entry a
beat with tlast and discard set, lane_valid, pilot and sf_start clear, the
superframe's format and all-zero tdata. sf_discard is high for one cycle, in
the cycle after the cut. The stage is then idle, and output resumes at the next
superframe start that finds space. The cutting row cannot open a superframe
itself.

Output FIFO
~~~~~~~~~~~

The FIFO holds 16 beats of tdata, tuser and tlast in two pkd_ram_sp banks of 8
words, one for even entries and one for odd entries. A write and a read can
both proceed in one cycle when they use different banks. When they meet on one
bank the write goes first and the read follows in the next cycle, after which
the two alternate banks in step. Two registers after the RAM hold the beat on
m_axis and the next one, so m_axis_tvalid can stay high on consecutive cycles.
Beats leave in the order they were written, and m_axis_tdata, m_axis_tuser and
m_axis_tlast hold while m_axis_tvalid is high and m_axis_tready is low.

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
