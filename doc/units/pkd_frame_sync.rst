Frame sync
----------

pkd_frame_sync finds the superframe in the two equalizer outputs, resolves
polarization swap and spectral inversion, and tags every beat with its frame
position. A training correlator tests every symbol of both outputs against
the differential form of both training sequences and of their conjugates. A
peak on both outputs in the same symbol starts a confirmation on the pilots
of the same superframe. Once confirmed, the unit fixes swap and conjugation
at its output and, from the next superframe start, tags every beat until
training peaks go missing.

The unit has three parts. The correlator and the lock control work on rows of
LANES consecutive symbols behind the beat stream. The tag path works on beats
with a fixed latency and carries the frame position forward from the point
that the lock control hands it.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity. Symbols are numbered s = 0, 1, 2 and so on from the
release of aresetn, so that symbol s lies in lane s mod LANES. The equalizer
output in polarization slot 0 of s_data is called output 0 and the other
output 1, and y_o(s) is symbol s of output o.

Rows
~~~~

The correlator collects the beats into rows. Row r holds symbols LANES·r to
LANES·r + LANES − 1 in lanes 0 to LANES − 1, and it is complete in the beat
that holds its lane LANES − 1. Every later step of the correlator and of the
lock control handles one complete row at a time, in row order.

Differential products
~~~~~~~~~~~~~~~~~~~~~

Each symbol is first reduced to 7 bits per component,
a_o(s) = y_o(s) >> 5 for I and Q separately, which lies in −64 to 63. The
differential product of a symbol with its predecessor is formed exactly:

* d_re = a_re(s)·a_re(s − 1) + a_im(s)·a_im(s − 1)
* d_im = a_im(s)·a_re(s − 1) − a_re(s)·a_im(s − 1)

It is then rotated by 45° and hard-limited to one of the four points
±1 ± j:

* u_re = d_re − d_im and u_im = d_re + d_im
* q_o(s) = (u_re < 0 ? −1 : 1) + j·(u_im < 0 ? −1 : 1)

The rotation keeps a product that lies on an axis, as it does for the training
at a small frequency offset, away from the decision boundary. A frequency
offset turns every product of the training by the same angle, so the
correlation below keeps its peak for offsets up to ±10% of the symbol rate.

Training references
~~~~~~~~~~~~~~~~~~~

A known symbol with code {q, i} sits at the angle π/4 + e·π/2 with the
quadrant index e given below.

=======  =====
{q, i}   e
=======  =====
11       0
10       1
00       2
01       3
=======  =====

For the training t of polarization X or Y, with codes c_t(0) to c_t(63) as
the Frame section gives them, the reference step k (1 to 63) is
m_t(k) = (e(c_t(k)) − e(c_t(k − 1))) mod 4, so the differential product of
the transmitted training is a positive multiple of j^m_t(k).

The codes of both trainings are a constant table in pkd_training.vh, which is
written by the script dv/tools/gen_training.py. The script repeats the search
from a fixed seed and stops without writing if any response other than the
peak exceeds half of it.

Correlation and peak test
~~~~~~~~~~~~~~~~~~~~~~~~~

For every symbol s of both outputs and both trainings, the correlator forms
the plain and the conjugate correlation over the 63 products that end at s:

* C_o,t(s) = Σ q_o(s − 63 + k)·j^(−m_t(k)), k = 1 to 63
* D_o,t(s) = Σ q_o(s − 63 + k)·j^(+m_t(k)), k = 1 to 63

Each sum has integer parts from −63 to 63. When s is the last training
symbol, the plain sum peaks for an output that carries t unconjugated, and the
conjugate sum peaks for an output that carries it conjugated.

The peak test is the normalized correlation of the live control
sync_threshold (thr). Every quantized product has energy 2 and every reference
step energy 1, so E_rx·E_ref = 126·63 = 7938 and a sum S passes when
\|S\|²·65536 ≥ thr·7938. The unit compares \|S\|² = S_re² + S_im² against
T = (thr·7938 + 65535) >> 16, which is the same test. The default thr of
16384 is a normalized correlation of 0.5 and gives T = 1985. A symbol below
64 never passes, because its window reaches back before the first symbol.

Hypotheses
~~~~~~~~~~

A hypothesis h is a 2-bit value with bit 0 for polarization swap and bit 1
for conjugation. Under h, output 0 is tested against training X when bit 0 is
clear and training Y when it is set, output 1 against the other, and both
with D when bit 1 is set and C otherwise. F_h(s) means that output 0 passes at
s under h, and G_h(s) that output 1 does.

Hunt
~~~~

In hunt the lock control takes one decision per row, for row r once row r + 1
is complete. For each h it takes the symbols s of row r in order and looks
for a candidate, a symbol with F_h(s) set. A candidate with G_h(s) is a match.
Otherwise it is an offset if G_h(s + δ) is set for δ in −1, +1, −2, +2, −3,
+3, taking the first δ in that order. The first candidate of the row that is
a match or an offset is the event of h, and the row's event is the event of
the lowest h that has one. A candidate without either is passed over.

An offset sets sync_xy_offset to δ, the lag of the output-1 peak behind the
output-0 peak in symbols, and the unit stays in hunt. Shifting the second
equalizer row by 2·δ T/2 taps then brings the two peaks together. A match
sets sync_xy_offset to 0. It starts confirmation with hypothesis h and peak
symbol s_p = s when the settings hold-off (section Settings epoch) lets it,
and otherwise is ignored. sync_hypothesis takes h at that point and the
output fix follows it from then on.

Confirmation
~~~~~~~~~~~~

Confirmation checks the frame that the match implies against the pilots of
the same superframe. The superframe starts at s_0 = s_p − 63, and P, M and
L = M·P come from the bank of the current epoch. The first pilot lies at
g_0 = s_0 + k_0·P, where k_0 is the smallest k with k·P ≥ 64, and pilot j at
g_j = g_0 + j·P. Pilot j serves only if g_j ≤ s_0 + L − 256, and at most
N = max(sync_confirm, 2) pilots serve, with sync_confirm read when
confirmation starts. With L at least 1,024 at least two pilots always serve.
The number of pilots that serve is n_c.

Confirmation uses the same 7-bit values a_o(s) as the correlator. For
polarization p (0 for X, 1 for Y) the received pilot is v_p(j) = a_o(g_j),
where o = p XOR (bit 0 of h), with its imaginary part negated (in 8 bits,
so 64 is possible) when bit 1 of h is set. The known pilot codes come from
the pilot LFSR of polarization p, started from its seed at s_0 and stepped
twice, i then q, for each pilot from g_0 on, so the code of pilot j is
x_p(j). For j = 1 to n_c − 1:

* z = v_p(j)·conj(v_p(j − 1)), exact
* w = (z >> 4)·j^(−m), where m = (e(x_p(j)) − e(x_p(j − 1))) mod 4
* Q_p is the sum of w and E_p the sum of (z_re >> 4)² + (z_im >> 4)²

Both components of z >> 4 lie from −512 to 512. With n = n_c − 1 terms,
polarization p passes when 8·\|Q_p\|² ≥ thr·((E_p·n) >> 13). This is the
normalized test of sync_threshold with E_ref = n and a truncated E_rx·E_ref.
When both polarizations pass, the unit goes to lock. Otherwise it goes back
to hunt. Row events that fall during confirmation are ignored.

Lock and loss of frame
~~~~~~~~~~~~~~~~~~~~~~

Lock is declared when confirmation passes, and sync_state shows 2 from then.
The tag path starts tagging at the lock start s_L = s_0 + L, the superframe
start after the confirmed training. Beats before it still carry TAG_SYNC low.

In lock every superframe start s_f that the tag path marks, from s_L on,
expects a training peak at s_f + 63. The peak is found when F_h(s_f + 63) and
G_h(s_f + 63) are both set for the locked h. A found peak clears the miss
count, and a missed peak adds one. When the miss count reaches
sync_miss_limit (0 is taken as 1), frame sync declares loss of frame: it
pulses sync_lof, advances lock_gen by one modulo 8 and returns to hunt, and
TAG_SYNC goes low from the next beat that the tag path handles. aresetn
resets lock_gen to 0.

An expected peak belongs to the lock that set it. Once its check is made, or
lock ends, it is dropped, so no check of an earlier lock is made in a later
one, even where the symbol count, which wraps at 2^20, returns to the same
position.

When sync_enable is low the unit goes to hunt, takes no events and shows
sync_xy_offset = 0. Leaving
lock this way counts as loss of frame. Leaving confirmation this way, or
through an epoch flip, does not.

Frame tag
~~~~~~~~~

The tag path attaches the tag of the Frame tag section to every beat. Lanes
are named by their position i in the beat, 0 for the head lane, and the lane
of position i is (head + i) mod LANES.

From s_L on, each symbol has a position within its superframe, starting at 0
at s_L and at every later superframe start, with superframes of L symbols in
the P and M of their own epoch. A symbol with position x lies in block
floor(x/P) at offset x mod P. Blocks are numbered from 0 at s_L and count up
by one per block modulo 1024 across superframes. The symbols of the first
tagged beat that lie before s_L belong to the block before s_L, which has
number 1023 and the P of the current epoch.

The fields of a beat with TAG_SYNC high are listed below. A field about a
lane that the beat does not have is 0.

================  ============================================================
Field             Value
================  ============================================================
TAG_LANE_VALID    s_lane_valid of the beat
TAG_HEAD_LANE     s_head_lane of the beat
TAG_SYNC          1 from the beat that holds s_L until loss of frame
TAG_SF_START      a symbol of the beat has position 0
TAG_SF_LANE       lane of that symbol
TAG_TRAIN_MASK    lanes whose symbol has position below 64
TAG_TRAIN_INDEX   position of the earliest such lane
TAG_GRID          a symbol of the beat has offset 0 in its block
TAG_GRID_LANE     lane of that symbol
TAG_GRID_SYM_X    known code of the X grid point
TAG_GRID_SYM_Y    known code of the Y grid point
TAG_BLOCK_OFS     offset of the head lane's symbol in its block
TAG_BLOCK_SEQ     block number of the head lane's symbol
TAG_EPOCH         epoch of the beat (section Settings epoch)
TAG_GEN           lock_gen when the beat passes the tag path
================  ============================================================

A grid point at position x below 64 carries the training codes c_X(x) and
c_Y(x). Any other grid point carries the next pilot codes of the pilot LFSRs,
which restart from their seeds at every superframe start and step twice, i
then q, at every grid point outside the training. A superframe start is
always a grid point.

While TAG_SYNC is low every field other than TAG_LANE_VALID, TAG_HEAD_LANE,
TAG_EPOCH and TAG_GEN is 0.

Settings epoch
~~~~~~~~~~~~~~

The unit owns the epoch bit, which aresetn clears. Each beat is tagged with
the epoch it belongs to, and the unit reads P and M from the bank of that
epoch.

Below, c is the first cycle in which commit_pending is high for a commit.

In lock, a commit waits for a superframe start. The unit counts the symbols
of the beats that arrive at s_valid from cycle c − 3 on. The first beat with
TAG_SYNC high that holds a superframe start, when at least 8,192 symbols have
been counted before it, carries the new epoch, and epoch_flip is high in the
cycle that beat is at m_valid. The lanes of that beat before the superframe
start belong to the last block of the old superframe, and their offset and
block number are counted in the old P.

Outside lock a flip does not wait. epoch_flip is high in cycle c + 1, and
every beat at m_valid from cycle c + 2 on carries the new epoch. A flip aborts
a confirmation in progress. In the wait between confirmation and s_L no flip
is made, and a pending commit waits for a superframe start as in lock.

After a flip outside lock, and after the release of aresetn, a settings
hold-off applies. With s_e the head symbol of the first beat of the new epoch
(0 after aresetn), a match starts confirmation only if its peak symbol s_p is
at least s_e + 8,192. This gives the gain engine time to finish before the
first window of the new epoch.

Once the unit has flipped for a commit it ignores commit_pending until it has
been seen low, so one commit gives exactly one flip.

Output data
~~~~~~~~~~~

m_data carries the symbols with swap and conjugation fixed by
sync_hypothesis. Polarization slot p takes output p XOR (bit 0), and when bit
1 is set its Q component is negated and limited to 2047. A beat at s_valid in
cycle t is fixed with the value of sync_hypothesis in cycle t + 1. The value
changes only when a confirmation starts, so every beat with TAG_SYNC high
carries the locked hypothesis.

Status
~~~~~~

The status outputs are listed below. All are reset by aresetn.

================  ============================================================
Output            Meaning
================  ============================================================
sync_state        0 hunt, 1 confirmation, 2 lock
sync_hypothesis   h of the last match that started confirmation, reset 0
sync_xy_offset    δ of the last offset event, 0 after a match and while
                  sync_enable is low, reset 0
sync_lof          one-cycle pulse at loss of frame
lock_gen          lock generation, modulo 8
epoch_flip        one-cycle pulse at an epoch flip
================  ============================================================

Latency
~~~~~~~

A beat presented at s_valid in cycle t appears at m_valid, with its data and
tag, in cycle t + 6.

The correlator and the lock control run behind the beat stream. Their timing
is given below, where c(x) is the cycle in which the beat that completes row x
is at s_valid, and r_g is the row of the last pilot of a confirmation. Each
decision acts in the state of its own cycle, and a pilot is taken only if
confirmation is active in its cycle.

================================  ===========================================
Event                             Cycle
================================  ===========================================
decision of row x                 c(x + 1) + 6
confirmation after a match        from c(x + 1) + 7, for a match in row x
pilot in row y                    c(y + 7) + 3
verdict                           c(r_g + 7) + 8
state after the verdict           from c(r_g + 7) + 9
check of a peak in row x          c(x) + 6
loss of frame after that check    c(x) + 7 (sync_lof, lock_gen, hunt)
================================  ===========================================

A beat at s_valid in cycle t is tagged in the state of cycle t + 4, so after a
loss of frame in cycle c(x) + 7 the beats from cycle c(x) + 3 on carry
TAG_SYNC low and the new lock_gen. The tag path receives s_L in cycle
c(r_g + 7) + 10. The beat that holds s_L cannot reach s_valid before cycle
c(r_g + 7) + 6, because s_L lies at least 256 symbols after the last pilot,
rows complete at most one per cycle and a beat holds at most LANES symbols.
When sync_enable goes low in cycle c, the state is hunt and sync_xy_offset
is 0 from cycle c + 1, and a loss of frame pulses sync_lof in that cycle.
