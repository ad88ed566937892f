Lookahead store
---------------

pkd_sym_store packs the derotated beats of frame sync's locked stream into
rows of LANES consecutive symbols, holds each row in one-port SRAM until the
Kalman records of every block it touches exist, and sends it on with those
records. Rows leave in the order they were packed, at most one per cycle. A
row is never duplicated, and a row that does not leave is dropped by one of
the rules of section Drops.

The unit has three parts: the row packer, the row FIFO and the record FIFO.
Both FIFOs are built on the same pair FIFO, which keeps two entries per RAM
word so that a one-port pkd_ram_sp can take one entry and give one entry per
cycle. The release logic compares the row at the head of the row FIFO with
the first records of the record FIFO.

Row packer
~~~~~~~~~~

A beat is taken when s_valid is high, its TAG_SYNC is 1 and its TAG_GEN
equals lock_gen. Every other beat with s_valid high is refused. A taken beat
writes each of its valid lanes into the same lane of the row under
construction, because the lane rule already places symbol s in lane
s mod LANES. The row is complete when the beat holds lane LANES − 1. Lanes at
or above the beat's head lane then close the current row, and lanes below it
open the next row. A beat that does not hold lane LANES − 1 only adds to the
current row.

The packer keeps a fill mask of the lanes written since the row was opened.
A refused beat, and every change of lock_gen, clears the mask. A completed row
enters the row FIFO only if all LANES lanes of its mask are set. A row that
misses a lane is discarded by the packer and is not counted as a row.

Each symbol of a taken beat gets the values below, from the beat's tag. The
position of lane l in the beat is pos(l) = (l − h) mod LANES, where h is
TAG_HEAD_LANE.

* It is a superframe's first symbol if TAG_SF_START is 1 and l = TAG_SF_LANE.
* It is a grid point if TAG_GRID is 1 and l = TAG_GRID_LANE, with the known
  codes TAG_GRID_SYM_X and TAG_GRID_SYM_Y.
* It is a training symbol if bit l of TAG_TRAIN_MASK is 1. Its training index
  is (TAG_TRAIN_INDEX + ((l − f) mod LANES)) mod 64, where f is the training
  lane of smallest position in the beat.
* Its block is TAG_BLOCK_SEQ + 1 (mod 1024) with offset pos(l) − pos(g) when
  the beat has a grid point at lane g with 0 < pos(g) ≤ pos(l). Otherwise its
  block is TAG_BLOCK_SEQ with offset TAG_BLOCK_OFS + pos(l).
* Its epoch is TAG_EPOCH and its generation TAG_GEN.

The tag of a completed row is rebuilt from its symbols as given in the table
below. A row holds at most one grid point and one superframe start, because
P ≥ 16 and a row holds at most 16 symbols.

================  ==============================================================
Field             Value in the row tag
================  ==============================================================
TAG_LANE_VALID    all LANES lanes set, upper bits zero at LANES = 4
TAG_HEAD_LANE     0
TAG_SYNC          1
TAG_SF_START      1 if the row holds a superframe's first symbol
TAG_SF_LANE       lane of that symbol, 0 if there is none
TAG_TRAIN_MASK    lanes holding training symbols
TAG_TRAIN_INDEX   training index of the lowest training lane, 0 if there is none
TAG_GRID          1 if the row holds a grid point
TAG_GRID_LANE     lane of the grid point, 0 if there is none
TAG_GRID_SYM_X    known code of the grid point, 0 if there is none
TAG_GRID_SYM_Y    known code of the grid point, 0 if there is none
TAG_BLOCK_OFS     offset of the lane 0 symbol
TAG_BLOCK_SEQ     block of the lane 0 symbol
TAG_EPOCH         epoch of the symbols from TAG_SF_LANE on, else of the row
TAG_GEN           generation of the row's symbols, all equal
================  ==============================================================

A row touches block TAG_BLOCK_SEQ, and also the next block when TAG_GRID is 1
and TAG_GRID_LANE is not 0. A row that holds a superframe start
carries the epoch of the beat that holds it, which is the epoch of the symbols
from TAG_SF_LANE on, and its earlier lanes keep the epoch of the row before, as
the specification's Frame tag section gives.

Row regressor
~~~~~~~~~~~~~

Each row carries one regressor for the decision-directed and pilot errors of
equalizer adaptation, with the NCO phase of its symbol. The regressor symbol
of a row is its grid point when it holds one, and its lane LANES − 1 symbol
otherwise. A taken beat with s_reg_valid high gives s_regressor to the row
that receives lane λ of the beat, where λ is TAG_GRID_LANE when the beat's
TAG_GRID is set and LANES − 1 otherwise, together with the NCO phase of lane
λ from s_nco_phase. A grid point's regressor replaces one of lane LANES − 1
in the same row, and never the reverse. A row's regressor is valid only when
its regressor symbol got one in this way. The fill mask rules are unchanged,
and a discarded row discards its regressor.

The row leaves with m_reg_valid, m_regressor and m_reg_phase, which hold
their last values while m_valid is low, like m_data.

Record FIFO
~~~~~~~~~~~

A record is taken when rec_valid is high and its REC_GEN equals lock_gen, and
is refused otherwise. Records of one generation arrive in block order with
consecutive block numbers. The record FIFO holds REC_DEPTH records, 128 at
LANES = 16 and 64 at LANES = 4. A record arrives only after the rows of its
block have entered the store, and it is removed once the head row has passed
its block, so the FIFO holds at most one record more than the blocks touched
by the rows in the store. With settings accepted by the commit check, the
rows in the store touch at most 70 blocks at LANES = 16, reached on a change
from P = 256 and K = 4 to P = 16, and at most 33 at LANES = 4. A record that
arrives while the FIFO is full is refused. The bound assertion of the checker
requires that this never happens.

Release
~~~~~~~

Block numbers are compared modulo 1024. A record of block q is older than a
row of block b when (q − b) mod 1024 is 512 or more, and newer when it is
between 1 and 511.

Every row and record in the store belongs to the current generation, so the
release logic compares block numbers only. In every cycle it looks at the head
row, of block b, and at the first three records R0, R1 and R2 of the record
FIFO, and acts as follows.

1. R0 is skipped when it exists and is older than b. The candidates E0 and E1
   are then R1 and R2, and otherwise R0 and R1.
2. The row leaves when E0 has block b, and the row touches one block or E1
   exists with block b + 1.
3. The row is dropped when E0 exists and is newer than b, or when the row
   touches two blocks, E0 has block b and E1 exists with a block other than
   b + 1. Records arrive in block order, so its record can no longer come.
4. Otherwise the row waits.

A skipped R0 is removed. E0 is removed too when the row leaves and touches two
blocks, because the row holds the last symbols of block b. So up to two
records are removed in one cycle. Rows of one block per row at P = 16 still
leave one per cycle, because the record of the previous block is skipped in
the same cycle.

A leaving row is sent with m_rec_head equal to its record of block b and
m_rec_next equal to its record of block b + 1, or equal to m_rec_head when the
row touches one block. A record that stays in the FIFO after its row leaves
is skipped once the head row has a later block. When the row FIFO is
empty, records stay in the FIFO.

Which rows leave follows from these rules without reference to timing. A row
leaves if and only if records of its generation exist for every block it
touches and no change of lock_gen occurs before it reaches the head. Every
other row is dropped. In particular the rows of the blocks before the first
record of a generation are dropped, because the Kalman smoother writes no
record for them.

Drops
~~~~~

A row leaves the store in one of four ways:

* it leaves with its records (release rule 2),
* it is dropped by release rule 3,
* it is dropped because the store is full, as described below,
* it is flushed by a change of lock_gen.

The row FIFO holds STORE_BEATS rows (128). When a completed row arrives while
the store holds 128 rows and the head row neither leaves nor is dropped in
that cycle, the head row is dropped to make room. With settings accepted by
the commit check, this happens only at the start of a generation to rows
whose blocks precede the first record, which release rule 3 would drop later,
so it does not change which rows leave.

Losses
~~~~~~

In legal operation the store loses no row. Each row lost in one of the ways
below counts as one loss:

* a completed row of the current generation is refused by the row FIFO,
  because more than STORE_BEATS − 2 rows are still unread or because the store
  is full and has no head row to drop,
* a row is dropped by release rule 3 or by the full rule after a row of the
  same generation has left the store.

A drop before the first row of a generation leaves is not a loss, because it
removes rows ahead of the generation's first record, which never get one.
With settings accepted by the commit check the full rule acts only then. A
flush is not a loss either. A refused row and a dropped head row can fall in
the same cycle, so up to two rows are lost per cycle.

loss_rows gives the number of rows lost in cycle t in cycle t + 1, and is 0
otherwise. pkd_ctrl sets IRQ_STATUS.STORE_LOSS and adds that number to
STORE_LOSS_COUNT in cycle t + 2. The checker requires that loss_rows matches
these rules and that no loss occurs.

Flush
~~~~~

In the cycle in which lock_gen differs from its value in the previous cycle,
every row and record in the store is dropped, the packer's fill mask is
cleared and reads in progress are discarded. Rows and records of the older
generation that arrive later are refused at the input, because their TAG_GEN
or REC_GEN no longer equals lock_gen. Which rows of the ended generation left
before the flush therefore depends on when their records arrived, and the
output stage voids the superframe that the loss of frame cut.

Pair FIFO
~~~~~~~~~

The pair FIFO places entry e in slot e mod 2 of RAM word (e / 2) mod
(DEPTH / 2). A phase bit alternates every cycle. The RAM is written only in
even phases and read only in odd phases.

An entry in slot 0 waits in a holding register for its partner. When the
partner arrives the word is complete and is written in the next even phase.
When an even phase finds no complete word to write and the holding register
has an entry that the RAM does not yet hold, the word is written with slot 1
undefined so that the entry can be read without waiting for its partner. The
complete word is written again when the partner arrives.

The read side keeps a queue of the oldest entries in flops, which the release
logic sees directly. The queue holds five entries in the row FIFO and seven in
the record FIFO. An odd phase reads the word of the oldest entry not yet in
the queue when the queue holds at most two entries fewer than its size, and
the next cycle adds one or two entries from that word to the queue, as many as
the RAM already holds. This sustains one entry per cycle in and out. A write
must never reach a word that still holds an entry that has not been read into
the queue, so the row FIFO refuses a row that would, and the checker requires
that every completed row of the current generation is accepted.

The record queue is deeper because a row that touches two blocks needs two
records queued, and three behind a record that is skipped, in the cycle it
reaches the head, and a read cycle that finds the queue too full puts off the
next entries by two cycles. With seven entries and at most one record removed
per cycle, the queue holds at least three records in every cycle once it has
held four in a read cycle, as long as every read takes two records.

A row entry holds the fields below, from bit 0 up.

==============  ==============  ==============================================
Field           Bits            Contents
==============  ==============  ==============================================
data            48·LANES        symbol beat
tag             TAG_W           row tag
reg_phase       16              NCO phase of the regressor symbol
reg_valid       1               the regressor is valid
regressor       360             regressor, layout of the equalizer adaptation
==============  ==============  ==============================================

At LANES = 16 a row entry is 1,224 bits and a RAM word holds two rows, so the
row FIFO uses pkd_ram_sp with WIDTH 2,448 and DEPTH 64, which maps to ten
fakeram7_64x256 macros. At LANES = 4 a row is 648 bits and the RAM has WIDTH
1,296 and DEPTH 64, six macros. The record FIFO uses WIDTH 464 and DEPTH
REC_DEPTH / 2, two macros in both builds. The store therefore uses twelve
macros at LANES = 16 and eight at LANES = 4, and STORE_BEATS stays 128, so
the commit check is unchanged.

Latency
~~~~~~~

The row completed by a beat at s_valid in cycle t enters the row FIFO in
cycle t + 2. A record enters the record FIFO in the cycle of its rec_valid.
The two FIFOs share one timing, set by the phase bit of the pair FIFO. The
phase bit is 0 in the first cycle with aresetn high and toggles in every
cycle from then on, and a flush leaves it unchanged. A cycle with the phase
bit at 0, an even phase, is a write cycle, and one with the phase bit at 1 is
a read cycle. The entries of each FIFO are numbered from 0 after reset and
after every flush, and entry e sits in slot e mod 2 of its word. Refused
rows and records are not entries.

The cycle in which an entry reaches the queue seen by the release logic, and
the cycle in which a row is at m_valid, follow from the rules below.

1. An entry that enters the FIFO in cycle a can be written from cycle a + 1.
   Every write cycle writes one word, the oldest that holds an entry which can
   be written and has not been. A slot 0 entry whose slot 1 entry cannot be
   written yet is written alone, and its word is written again with both
   entries later.
2. A read cycle in which the queue holds at most three entries in the row
   FIFO, or at most five in the record FIFO, reads the word of the oldest
   entry not yet read, if that entry was written in an earlier cycle. The
   read takes the slot 1 entry as well when the oldest entry is in slot 0
   and both were written in earlier cycles.
3. An entry read in cycle r is in the queue from cycle r + 2.
4. The release logic acts in every cycle on the queues of that cycle, and a
   row that leaves in cycle c is at m_valid in cycle c + 1. No row leaves in
   the cycle of a flush.

When at most one record older than the head row is queued, a row therefore
leaves in the latest of the cycle in which it reaches the queue, the cycles in
which its one or two records reach the queue, and the cycle after the row
ahead of it leaves or is dropped. A row that touches two blocks waits for the
later of its two records, even when the other is already queued.

Where one entry alone sets the release cycle, rules 1 to 3 give the cycles in
the table below for an entry that enters its FIFO in cycle t. Every other
delay, such as a read held while the row queue holds four or five entries or
the record queue six or seven, follows from the same rules.

==========================================================  =========
Entry that sets the release cycle                           m_valid
==========================================================  =========
record or row, t a read cycle                               t + 5
record or row, t a write cycle                              t + 6
slot 0 entry, t a read cycle, the entry before it in t − 1  t + 7
==========================================================  =========

With the store otherwise empty and its records already present, the row
completed by a beat at s_valid in cycle t is thus at m_valid in cycle t + 7
when t is a read cycle and t + 8 when t is a write cycle. The order and the
set of rows that leave do not depend on these figures.

Outputs
~~~~~~~

m_valid is high for one cycle per leaving row. m_data is the row's symbol
beat in the symbol beat layout with every lane valid, and m_tag is its row
tag. m_data, m_tag, m_rec_head and m_rec_next hold their last values while
m_valid is low. aresetn empties the store and clears the fill mask and the
phase bit and clears loss_rows.
