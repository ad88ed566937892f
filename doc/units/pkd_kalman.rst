Kalman smoother
---------------

pkd_kalman turns the pilot phases of both polarizations into one record per
block. For the block that starts at pilot b it runs a window of 2K pilots, from
p1 = b − K + 1 to p2K = b + K, so that the block lies between pK and pK+1. The
window runs the forward Kalman filter from p1 to p2K and the Rauch-Tung-Striebel
backward pass from p2K down to pK+1, and its record carries everything that EM
needs to form the Gaussian prior of each symbol of the block. Every window
starts afresh, so its gains depend on K, P, N0 and σ² only. A gain engine
computes them once per settings bank and N0, and the windows run through a
feed-forward pipeline that accepts one window per cycle.

The method follows the sections "Processing Stage 1: Inference of Pilot
Symbol Phases" and "Processing Stage 2: Estimation of Information Symbol
Phases" of the paper "Two-Stage Pilot-Aided Carrier Phase Estimation". The
paper omits the recursions and the prior, which are derived below.

Phase model
~~~~~~~~~~~

The carrier phase is a Wiener process that gains an independent increment of
variance σ² = 2π·Δν·Ts per symbol, so the phase θi at pilot i and θi+1 at the
next pilot differ by a Gaussian increment of variance Q = P·σ². The measured
pilot phase is φi = θi + ni. A pilot of energy Es = 512² received in complex
noise of variance N0 has a phase error of variance R = N0/(2·Es) at the SNR of
interest, and ni is taken as Gaussian with that variance.

All variances below are normalized by R. In these units the measurement
variance is 1, the per-symbol increment is s = σ²/R and the pilot-to-pilot
increment is q = P·s. Every difference of two phases is taken modulo the full
circle and read as signed, written wrap(·).

Forward pass
~~~~~~~~~~~~

The forward filter of a window starts at p1 with mean m1 = φ1 and variance
v1 = 1, because the only knowledge of θ1 is its own pilot. For i = 2 to 2K the
prediction adds the increment and the update weighs the new pilot against the
prediction:

* predicted variance πi = vi−1 + q
* gain gi = πi / (πi + 1)
* mean mi = mi−1 + gi·wrap(φi − mi−1)
* variance vi = πi / (πi + 1) = gi

The last line holds because the posterior variance of two independent Gaussian
estimates with variances πi and 1 is πi/(πi + 1), which equals the gain. The
gains therefore follow from one recursion in q alone.

Backward pass
~~~~~~~~~~~~~

The smoothed mean and variance at p2K are the forward ones, μ2K = m2K and
w2K = v2K. Given θi+1, the phase θi depends on the pilots after i only through
θi+1, because the phase is a Markov process. Before those pilots are seen,
θi and θi+1 are jointly Gaussian with variances vi and vi + q and covariance
vi, so the regression of θi on θi+1 has the coefficient

* Ci = vi / (vi + q).

Averaging that regression over the smoothed distribution of θi+1 gives, for
i = 2K − 1 down to K + 1,

* μi = mi + Ci·wrap(μi+1 − mi)
* wi = vi + Ci²·(wi+1 − vi − q).

The window keeps mK from the forward pass and μK+1 and wK+1 from the backward
pass. For K = 1 no backward step runs, and μ2 = m2 and w2 = v2.

Prior between pK and pK+1
~~~~~~~~~~~~~~~~~~~~~~~~~

Let θn be the phase of the symbol n positions after pK, with 0 ≤ n < P. The
pilots p1 to pK see θn through θK only, so before the later pilots θn has the
mean mK and the variance vK + n·s. From θn to θK+1 there are P − n more
increments, so θn and θK+1 have the covariance vK + n·s and θK+1 has the
variance vK + q. The pilots pK+1 to p2K reach θn only through θK+1, so the
backward step above applies with the coefficient

* Jn = (vK + n·s) / (vK + q) = J0 + n·J1, with J0 = vK/(vK + q) and
  J1 = s/(vK + q)

and gives the prior of θn as

* μn = mK + Jn·Δ, with Δ = wrap(μK+1 − mK)
* σn²/R = vK + n·s − Jn²·(vK + q − wK+1) = V0 + n·V1 − Jn²·V2.

J0 equals CK, and J1 = (1 − J0)/P because s = q/P. At n = 0 the prior is the
forward posterior at pK, and as n approaches P it approaches the smoothed
posterior at pK+1. The record carries mK and Δ per polarization and J0, J1, V0,
V1 and V2, which the two polarizations share.

Gain engine
~~~~~~~~~~~

The engine computes one gain set from K, P, RECIP_P and PN_VAR of a bank and
from an N0. A K outside 1 to 4 is taken as the nearer of the two limits. In
the text, floor division is written ⌊x/y⌋ and done by pkd_seq_div, x >> k is a
shift right that truncates, and satN(x) limits x to 0 to 2^N − 1. The engine
has eleven dividers (NUM_W = 40, DEN_W = 24) and one pipelined 30 by 24
multiplier built from four 15 by 12 products.

The engine first forms the LLR scale, s and q from N0, PN_VAR and P.

#. LLR = sat28((⌊2^35/N0⌋ + 1) >> 1), which is round(2^34/N0).
#. s29 = sat29(⌊PN_VAR·2^11 / N0⌋), which is s in U5.24.
#. V1 = sat24((s29 + 16) >> 5), which is s in U5.19.
#. q19 = sat29((P·s29 + 16) >> 5), which is q in U10.19.

A divisor of zero gives an all-ones quotient, which saturates. A q of 1024 or
more is held at 1024 − 2^−19, where every forward gain is within 0.1 % of one
and every backward gain below 0.001. The unsaturated range holds P = 256 at
Δν·Ts = 1e-4 up to 35 dB.

The forward recursion is evaluated as a ratio of two sequences, so that every
gain is an independent division. With vi = ai/bi the recursion becomes
ai = ai−1 + q·bi−1 and bi = ai + bi−1, and Ci−1 = ai−1/(ai−1 + q·bi−1). The
engine keeps 24-bit values a and b, starting with a1 = b1 = 2^23, and for
i = 2 to 2K forms

#. ti = ai−1 + ((q19·bi−1) >> 19), exact in 35 bits
#. ui = ti + bi−1, exact in 35 bits
#. hi = max(0, bitlength(ui) − 24)
#. ai = ti >> hi and bi = ui >> hi.

The ratios below are then divided, each as ratio(x, y) = sat24(⌊xn·2^24/yn⌋)
with h = max(0, bitlength(y) − 16), xn = x >> h and yn = y >> h, which gives a
U0.24 value.

==============  ====================  =========================================
Result          Ratio                 Used for
==============  ====================  =========================================
g24,i           ratio(ai, bi)         forward gain and vi, i = 2 to 2K
C24,i           ratio(ai, ti+1)       backward gain, i = K + 1 to 2K − 1
J0              ratio(aK, tK+1)       record, equal to CK
==============  ====================  =========================================

The record variances and J1 are then formed in the steps below, where xi and
yi stand for the forward and smoothed variances vi and wi as U5.19 integers.

#. xi = (g24,i + 16) >> 5 for i ≥ 2, and x1 = 2^19.
#. y2K = x2K. For i = 2K − 1 down to K + 1 the engine forms
   c = (C24,i² + 2^23) >> 24, d = max(0, xi + q19 − yi+1), exact in 30 bits,
   and yi = max(0, xi − ((c·d + 2^23) >> 24)).
#. V0 = xK.
#. V2 = max(0, xK + q19 − yK+1), U11.19 in 30 bits.
#. J1 = sat24((min(2^24 − J0, 2^24 − 1)·RECIP_P + 2^20) >> 21).

The window pipeline uses the gains rounded to U0.16, which are
G = min((g24 + 128) >> 8, 65535) and D = min((C24 + 128) >> 8, 65535).

Fixed-point ranges
''''''''''''''''''

The operating range is an SNR from 5 to 30 dB, every format, P from 16 to 256
and Δν·Ts up to 1e-4. The record fields and the values derived from them in
EM and the demapper are sized so that none saturates in that range. The
arithmetic is given below, with Es = 512² and R = N0/(2·Es).

=====================  ====================================  ===========================
Quantity               Largest value in the range            Held in
=====================  ====================================  ===========================
N0                     82,897 at 5 dB, 262 at 30 dB          24 bits
s = σ²/R               6.283e-4 / 5.0e-4 = 1.257             s29, V1 up to 32
q = P·s                256·1.257 = 321.7                     q19 up to 1,024
V2 = vK + q − wK+1     below vK + q ≤ 322.7                  U11.19, up to 2,048
an                     about q/4 + 1 = 81.4                  EM, U9.11, up to 512
LLR = round(2^34/N0)   2^34/262 = 6.56e7, below 2^26         28 bits, N0 ≥ 64
2^26/N0 (demapper)     256,140                               16-bit mantissa and shift
2^20·D/N0 (EM, QPSK)   2^20·724/262 = 2.90e6                 16-bit mantissa and shift
=====================  ====================================  ===========================

The prior variance an = V0 + n·V1 − Jn²·V2 is largest near the middle of a
block, where it approaches (vK + q)/4 plus the pilot terms. At P = 256 and
Δν·Ts = 1e-4 that is about 81 at 30 dB and 9 at 20 dB, so V2 and an are exact
there. V2 stays below 2^29 + 2^19 for every q19, so its field never
saturates. LLR saturates only for N0 of 64 or less, an SNR of 36.1 dB or
more. A
PN_VAR above the operating range (Δν·Ts up to 6.2e-4) can reach the limit of
q19 at high SNR, where every forward gain is within 0.1 % of one.

Window arithmetic
~~~~~~~~~~~~~~~~~

Phases and means are 16 bits, and each polarization is filtered alone with
the same gains. The forward pass sets m1 = φ1 and, for i = 2 to 2K, forms
e = wrap(φi − mi−1) and

* mi = (Gi·e + mi−1·2^16 + 2^15) >> 16, modulo 2^16,

which adds Gi·e/2^16 rounded half up. The backward pass sets μ2K = m2K and,
for i = 2K − 1 down to K + 1, forms e = wrap(μi+1 − mi) and

* μi = (Di·e + mi·2^16 + 2^15) >> 16, modulo 2^16.

The record mean is mK and the record delta is Δ = wrap(μK+1 − mK), both
16 bits. The products are exact 33-bit signed values and no other rounding
or saturation occurs.

Record
~~~~~~

Every field of a record comes from the window and its gain set, as listed
below.

==============  =============================================================
Field           Source
==============  =============================================================
REC_BLOCK_SEQ   block number b of pilot pK
REC_GEN         lock generation of the window's pilots
REC_EPOCH       epoch of pilot pK
REC_MEAN_X      mK of X
REC_DELTA_X     Δ of X
REC_MEAN_Y      mK of Y
REC_DELTA_Y     Δ of Y
REC_J0          J0 of the gain set
REC_J1          J1 of the gain set
REC_V0          V0 of the gain set
REC_V1          V1 of the gain set
REC_V2          V2 of the gain set
REC_LLR_SCALE   LLR of the gain set
==============  =============================================================

Pilot register and launch
~~~~~~~~~~~~~~~~~~~~~~~~~

A pilot is taken when pilot_valid is high and pilot_gen equals lock_gen. The
pilot register holds the last 16 pilots in flops, each with both phases, its
epoch, the gain slot of its block and that slot's K, at the entry given by the
low four bits of its block number. A pilot whose block number is not one more
than that of the last pilot taken restarts the register as the first pilot of
a generation, and so does every change of lock_gen, which also empties it. At
most 13 pilots may wait at or after the oldest block not yet launched, so that
the three entries its window reaches back to are not overwritten. A head
block waits only while fewer than K + 1 pilots are at or after it, and a ready
one launches in the cycle it becomes ready, while at most one pilot arrives
per cycle. The backlog therefore never exceeds K + 1 = 5 pilots.

Windows launch in block order, at most one per cycle. The window of block b
uses the K of pilot b's gain slot. It launches once pilots b − K + 1 to b + K
are in the register and every earlier block has launched or been passed over.
A block with fewer than K − 1 earlier pilots of its generation is passed over
without a window, so the first window of a generation is that of block
f + K − 1 for a first pilot f. When K falls, the old K keeps its blocks waiting
for later pilots while the new K makes later blocks ready, and the ready
windows then launch on consecutive cycles in block order.

Gain slots and epochs
~~~~~~~~~~~~~~~~~~~~~

N0 is the complex noise variance per symbol at the symbol scale where
Es = 512², as an unsigned integer. It comes from one of two sources. The live
control n0_default holds a programmed value, whose reset value 10436
corresponds to an SNR of 14 dB. The signal monitors of the demapper deliver an
estimate at the end of every averaging window (n0_update). Their windows hold
only rows that arrive while the output is enabled, so after an acquisition
the first estimate comes from pilots of LOCKED (chapter Demapper and output
stage, section Signal monitors). The source is the
estimate when the live control n0_feedback is high and an estimate has arrived
since aresetn, and n0_default otherwise. The newest N0 of the source is the
value of the last n0_update in the first case and n0_default in the second.

Gain sets are held in four slots. Each settings bank is bound to one slot,
which every pilot of that bank's epoch takes when it enters the register. The
engine runs one job at a time into a free slot. A slot is free when no bank is
bound to it, no pending N0 change targets it, and no pilot in the register or
window in the pipeline uses it.

* After aresetn the engine computes bank 0 with n0_default and binds it.
* commit_start computes the committed bank with the newest N0 of the source as
  sampled in the commit_start cycle, and binds the bank to the new slot when
  the set is complete. pkd_ctrl holds a commit while gains_busy is high, so
  commit_start meets an N0 job only when that job started in the cycle
  before, the last cycle of the commit check. The commit then stops the job.
  It also drops a pending N0 change of its own bank, whose N0 it already
  carries. A stopped change is not redone, because the committed bank
  carries its N0 from the epoch flip on.
* A commit counts as open for the smoother from its commit_start until the
  first taken pilot of the committed bank's epoch, and that pilot still finds
  it open. The release of aresetn opens one for bank 0. No N0 job starts
  while a commit is open.

An N0 change is requested in one of two ways, and at most one change is
pending at a time. It runs as a job into a free slot, and its set then waits
for its switch pilot.

* With n0_default as the source, a taken pilot requests a change when no
  change is pending, no commit is open, a slot is free and n0_default differs
  from the N0 of the set bound to the pilot's epoch. The job computes that
  bank with the n0_default of that cycle and starts in the cycle of the pilot.
  The reference point is that pilot and the distance is 12,288 symbols. The
  pilot at which a pending change takes effect finds that change still
  pending, so it starts no job.
* With the estimate as the source, an n0_update in cycle u requests a change
  when n0_update_gen equals lock_gen, no change is pending, no commit is open,
  a slot is free, the pilot c of block n0_update_block lies at or after the
  switch pilot of the last change since aresetn, if there was one, and
  n0_update_value differs from the N0 of the set bound to the epoch of the
  last taken pilot. These conditions are taken in cycle u, and the job
  computes that bank with n0_update_value and starts in cycle u + 3. A
  commit_start in cycles u to u + 3 drops the request, and the commit carries
  the estimate. While a request is on its way, no taken pilot requests a
  change. The reference point is pilot c and the distance is 8,192 symbols.
  An estimate that requests no change still becomes the newest N0 of the
  source.

Pilot positions count symbols as the P of each block passed. The first pilot
taken after aresetn is at position 0, and every later taken pilot lies the P
of the previous taken pilot's epoch after it. Positions are kept modulo 2^20.
The smoother places pilot c from the last pilot taken before cycle u, at
block b and position q with P_b of its epoch, as
q − ((b − n0_update_block) mod 1024)·P_b. When the epoch of the taken pilots changed at a block f after pilot c, so that
(b − f) mod 1024 is below (b − n0_update_block) mod 1024, it uses
qf − ((f − n0_update_block) mod 1024)·P_f instead, where qf is the position
of the pilot of block f and P_f the P of the epoch before it. This is the
position of c in the stream as long as no pilot is missing between c and the
last pilot. A commit waits until the older epoch has left the output, so at
most one epoch change lies between c and the last pilot.

The new set takes effect at the switch pilot, the first taken pilot with
pilot_sf high whose position lies at least the distance after the reference
point, judged as the difference of the two positions modulo 2^20 read as
signed. The test of c against the last switch pilot reads the difference in
the same way. That pilot's block and every later block of the bank use the new
set, so the point is fixed in stream terms. A change of lock_gen does not
cancel a pending change. aresetn drops a pending change, restarts the
positions and returns the source to n0_default until the next n0_update.

A slot stays in use while any of the last 16 taken pilots or a window in the
pipeline uses it. At a request no job runs and no change is pending, so the
two bound slots and the slot left by the last switch or the last epoch flip
leave one slot free. Only a switch and an epoch flip within 16 taken pilots
of each other, followed by a request within those 16 pilots, can use all
four. A request that finds no free slot is not made. A default request is
then made at a later pilot, and an estimate is not used.

Every condition of a request is fixed by the stream except that an open
commit, lock_gen and the epoch of the last taken pilot are taken in the
cycle of the request. An estimate whose pilot c lies after a pending change's
switch pilot always finds that change taken effect, because the smoother is
ahead of the demapper. Near a commit, the outcome of an estimate request
therefore depends on the cycle in which it arrives, so tests that check it
keep estimates away from the open span of a commit.

The engine completes a job within 188 cycles of its start. A default change
therefore takes effect at least 8,192 symbols after its set is complete. An
estimate request comes 58 cycles after its completing row leaves the phase
output. By then the smoother can be ahead of pilot c by at most the store's
128 beats and the rows of the 125 cycles from the store output to the
request, 16·(128 + 48 + 19 + 58) = 4,048 symbols. At least 4,144 symbols,
259 cycles at 16 symbols a cycle, therefore separate the request from the
earliest switch pilot, against 187 cycles for a job at K = 4. The checker
asserts that every switch pilot finds its set complete.

gains_busy is high while a commit waits for the engine and while a job runs,
and after aresetn until bank 0 is complete. A commit_start in cycle t of an
idle engine starts the job in cycle t + 1, and the set is written and bound at
the end of cycle t + 80 + 27·K. gains_busy is high in cycles t + 1 to
t + 80 + 27·K, and a pilot from cycle t + 81 + 27·K can use the new set. The
resulting times are listed below.

=====  ==========================  =========================================
K      Set written, end of cycle   First cycle a pilot can use it
=====  ==========================  =========================================
1      t + 107                     t + 108
2      t + 134                     t + 135
3      t + 161                     t + 162
4      t + 188                     t + 189
=====  ==========================  =========================================

An N0 job that starts in cycle t writes its set at the end of cycle
t + 79 + 27·K. A commit that stops an N0 job
waits up to 43 more cycles for the dividers of the stopped job to finish, so
its set is written within 231 cycles of commit_start at K = 4.

Lock generation
~~~~~~~~~~~~~~~

Pilots of a generation other than lock_gen are not taken, a change of lock_gen
empties the register and the launch queue, and a record whose generation
differs from lock_gen in the cycle it would leave is dropped.

A run of the pilot register lasts from one restart to the next. The records of
a run leave in block order with consecutive block numbers, one per block,
except that blocks among the first K − 1 of the run may be passed over, so the
first record of a run with first pilot f is that of a block from f to f + 3.
Every record of a run leaves before the first record of the next run. The
records of the old run leave at most 22 cycles after the restart pilot is
taken and those of the new run at least 25 cycles after it. When lock_gen
leaves a generation and returns to it within 24 cycles, the records dropped in
between leave a gap in that generation's block numbers.

Latency
~~~~~~~

A window that launches as soon as its last pilot p2K is taken writes its
record 24 cycles later, so pilot_valid in cycle t gives rec_valid in cycle
t + 24. A window that waits behind earlier windows of the launch queue is
delayed by one cycle for each of them. Every window takes the same number of
stages whatever its K, so records leave in launch order.
