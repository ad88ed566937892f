Phase output
------------

pkd_phase_out smooths the EM phases of each polarization with a centred moving
average, derotates every symbol by its smoothed phase and slices it to the
nearest constellation point. The average runs over the symbol stream in
order, across lanes and rows, with wrapped phase differences, so it crosses ±π
without a jump. The paper "Two-Stage Pilot-Aided Carrier Phase Estimation"
applies the same filter in its section "Processing Stage 2: Estimation of
Information Symbol Phases".

Ports
~~~~~

Besides the ports of the specification's unit table, the unit drives the hard
decisions listed below.

==============  ===  ==========  ==============================================
Port            Dir  Width       Meaning
==============  ===  ==========  ==============================================
m_decision      out  48·LANES    decided point per lane and polarization, in
                                 the layout of a symbol beat
==============  ===  ==========  ==============================================

Window
~~~~~~

Each symbol takes CFG_MA_LEN and CFG_FORMAT from the bank of its own epoch,
by the rule of the specification's Frame tag section applied lane by lane. In
a row with TAG_SF_START set, the lanes before TAG_SF_LANE take the TAG_EPOCH
of the previous row at s_valid, and every other lane takes its row's
TAG_EPOCH. The first row after aresetn and the first row of a lock generation,
which includes the first row after a flush of the store, have no previous row,
so all their lanes take TAG_EPOCH.

CFG_MA_LEN of the bank of symbol s gives the length Lm of the window of s. A
value of 0 acts as 1. Symbol s is averaged over the symbols s − lag to
s + lead, with lag = floor(Lm/2) and lead = floor((Lm − 1)/2). An odd length is
therefore centred, and an even one has one symbol more before s than after it.

A window that spans an epoch flip is not cut. It keeps the length Lm of its
centre symbol s and averages the symbols of both epochs. The last symbols
before the superframe start therefore use the old length and the symbols from
it on the new one, each with its own lag, lead and W[Lm].

The average is formed from prefix sums. In the stream of one polarization, let
θs be the EM phase of symbol s, with s counted in rows of LANES symbols. Then

* δs = wrap16(θs − θs−1), sign-extended to 24 bits,
* ψs = (ψs−1 + δs) mod 2^24,
* Cs = (Cs−1 + ψs) mod 2^24,

where θ, ψ and C are taken as 0 before the first symbol after aresetn. ψ is
the phase unwrapped along the stream, and Cb − Ca is the sum of ψ over the
symbols a + 1 to b. The starting values cancel in the result below.

Lock generations
~~~~~~~~~~~~~~~~

A lock generation starts at the first row after aresetn and at every row whose
TAG_GEN differs from that of the row before it. The window never reaches into
another generation. A symbol outside the generation of s is taken to have the
phase of the nearest symbol of that generation, which is its first symbol F
before it and its last symbol B after it. The sums used for s are therefore

* Ĉhi = Chi when hi ≤ B, and CB + (hi − B)·ψB otherwise, for hi = s + lead,
* Ĉlo = Clo when lo ≥ F, and CF − (F − lo)·ψF otherwise, for lo = s − lag − 1.

At the start of a generation its first symbol is repeated backwards, and at
its end the last symbol is repeated forwards. The phases are then

#. R = (Ĉhi − Ĉlo − Lm·ψs) mod 2^24, read as signed, which is the sum of
   ψ − ψs over the window,
#. off = (R·W[Lm] + 2^15) >> 16, which is R/Lm,
#. φs = (θs + off) mod 2^16, the final phase.

R cannot overflow, because each δ is at most half a turn and the window holds
at most 31 symbols. The reciprocal table W holds W[Lm] = round(2^16/Lm) for
Lm = 2 to 31, and W[1] = 65535, for which R is always 0.

Derotation and decisions
~~~~~~~~~~~~~~~~~~~~~~~~

The symbol y of lane l and polarization p is derotated with the outputs
(c, s) of pkd_sincos at OUT_W = 16 for the phase (−φs) mod 2^16, which are
cos φs and −sin φs. pkd_cmul with A_W = 12, B_W = 16, P_W = 12 and SHIFT = 15
then forms z = y·(c + j·s), which is rounded half up and saturated to 12 bits.
z leaves on m_data and φs on m_phase.

Each axis of z is sliced to the nearest level of the format of the symbol's
bank, with the levels of the specification's Levels section. A value
exactly between two levels goes to the upper one. The decided levels leave on
m_decision, packed as {Q, I}.

Decision-directed error
~~~~~~~~~~~~~~~~~~~~~~~

For every row with s_reg_valid set, the unit forms the error of the row's
regressor symbol in the equalizer's output frame. The symbol's lane λ is
TAG_GRID_LANE when TAG_GRID is set and LANES − 1 otherwise. For polarization
p, with z the derotated symbol of lane λ and φ its final phase,

#. the point v is the known point of TAG_GRID_SYM_X or TAG_GRID_SYM_Y
   (±362 on each axis) when TAG_GRID is set, and the hard decision otherwise,
#. each part of v is scaled to the reference x = v + floor((v·F + 2^8) / 2^9),
   where F is EQ_DD.REF_SCALE,
#. e = z − x, exact in 13 bits,
#. ψ = (φ + θ) mod 2^16, where θ is the row's s_reg_phase,
#. w = e·(c + j·s), where (c, s) are the outputs of pkd_sincos at OUT_W = 16
   for ψ, formed by pkd_cmul with A_W = 13, B_W = 16, P_W = 16 and
   SHIFT = 15,
#. w is conjugated, with −32768 negated to 32767, when bit 1 of
   sync_hypothesis is set,
#. and it is sent as the error of output p XOR bit 0 of sync_hypothesis.

This undoes the carrier and NCO derotations and then the conjugation and swap
of frame sync. The scale F/512 offsets the gain bias of the LMS solution,
which would otherwise settle below one at low SNR (section Tracking of the
equalizer adaptation chapter). EQ_DD.REF_SCALE is read in the cycle of
m_valid, and so is sync_hypothesis. The hypothesis cannot
change within a lock generation, and the rows of an older generation are
flushed at a change. m_dd_pilot is TAG_GRID, and m_dd_regressor is the row's
regressor. The regressor, its phase and its valid bit move with the row
through the stages of section Latency. m_dd_valid is high for one cycle, six cycles after the row's
m_valid, and the other m_dd outputs hold their values until the next term.

Latency
~~~~~~~

A row is held until enough later rows have arrived to cover its look-ahead.
That is A = ceil(15/LANES) rows, one row at LANES = 16 and four at LANES = 4.
The row leaves at m_valid 18 cycles after the s_valid of the row A places
after it. With rows back to back at LANES = 16 the latency is 19 cycles.

The stages are listed below.

=========  ====================================================================
Cycle      Work
=========  ====================================================================
1          wrapped differences δ
2 to 3     prefix sums of δ within the row
4          ψ, with the running value from the previous row
5 to 6     prefix sums of ψ within the row
7          C, with the running value from the previous row
8          window selection once the look-ahead row is in
9          generation extensions and Lm·ψs
10         R
11         partial products of R·W[Lm]
12         φs and −φs
13 to 14   pkd_sincos
15 to 16   pkd_cmul
17         decision compares
18         decided levels and outputs
=========  ====================================================================

The row, its tag, its EM phases and m_llr_scale move with it. A row that has
not yet seen its look-ahead rows is kept. After aresetn the held rows, the
running sums and the epoch of the previous row are cleared. A row of an earlier generation that waits when a new
generation starts leaves with the extension above once the new rows arrive.
