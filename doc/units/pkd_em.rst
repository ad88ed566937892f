Prior and EM
------------

pkd_em estimates the carrier phase of every symbol of a row on its own. Each
lane of each polarization forms the Gaussian phase prior of its symbol from the
Kalman record of the symbol's block and then refines it with up to three
expectation-maximization (EM) iterations, following the paper "Two-Stage
Pilot-Aided Carrier Phase Estimation", section "Processing Stage 2: Estimation
of Information Symbol Phases". All 2·LANES symbols of a row are processed in
parallel, a row enters every cycle if one is offered, and the latency is fixed.
The row and its tag leave unchanged beside the phases, with ⌊REC_LLR_SCALE / 16⌋
of the head record as m_llr_scale.

Algorithm
~~~~~~~~~

A symbol is modelled as y = x·e^(jθ) + w, where x is the transmitted point and
w is circular Gaussian noise of variance N0. The smoother gives θ a Gaussian
prior with mean μn and variance σn² for the symbol n positions after its
block's pilot, as the specification's Kalman record section gives it:

* μn = m_K + Jn·Δ, with Jn = J0 + n·J1,
* σn² = R·an, with an = V0 + n·V1 − Jn²·V2 and R = N0/(2·Es), Es = 512².

EM alternates two steps from θ = μn. Both are applied to the derotated sample
u = y·e^(−jθ).

The E-step finds the posterior of x given θ. With equiprobable points the
posterior weight of a point is proportional to exp(−\|u − x\|²/N0). For a square
constellation \|u − x\|² splits into an I and a Q term, so the posterior is a
product of an I factor and a Q factor and each axis is handled alone. Only the
nearest 1, 2 or 3 levels of each axis are kept, which gives 1, 4 or 9
candidate points. The soft symbol x̄ is the posterior mean over them. Between
two adjacent levels xj and xj+1, with spacing D and midpoint mj, the
log-likelihood ratio is

Zj = (\|u − xj\|² − \|u − xj+1\|²)/N0 = 2·D·(u − mj)/N0,

so every weight follows from the ratios of the adjacent pairs inside the
window.

The M-step maximizes the expected log-posterior

Q(θ) = 2·Re(y·e^(−jθ)·x̄*)/N0 − (θ − μn)²/(2·σn²) + const,

in which \|x\|² has dropped out because it does not depend on θ. Its first
derivative is 2·Im(u·x̄*)/N0 − (θ − μn)/σn², and its second derivative is
−2·Re(u·x̄*)/N0 − 1/σn². One Newton step replaces θ by θ − Q′/Q″. Multiplying
the numerator and the denominator by σn² and using 2·σn²/N0 = an/Es gives the
normalized step

θ′ = θ + (an·s − (θ − μn)) / (1 + an·r),

with r = Re(u·x̄*)/Es and s = Im(u·x̄*)/Es. Here an is the record's own
quantity and 1/N0 enters only through the weights, where REC_LLR_SCALE =
round(2^34/N0) serves as 1/N0. When r is negative the curvature term an·r is
taken as zero, so the denominator is never below 1 and the step never leaves
the direction of the gradient. Pilot and training symbols skip the E-step and
use their known value as x̄.

Epoch of a lane
~~~~~~~~~~~~~~~

Each lane l takes CFG_FORMAT, CFG_EM_ITER and CFG_EM_CAND from the bank of its
own epoch e(l), cfg_bank1 when e(l) is 1 and cfg_bank0 otherwise. The epoch
follows the rule of the specification's Frame tag section.

* In a row with TAG_SF_START set, the lanes l < TAG_SF_LANE belong to the
  previous superframe and e(l) is the TAG_EPOCH of the previous row at
  s_valid.
* Every other lane has e(l) = TAG_EPOCH.

The first row after aresetn and a row whose TAG_GEN differs from that of the
previous row have no previous row, and all their lanes take TAG_EPOCH. The
store flushes only at a change of lock_gen, so the first row after a flush is
such a row. The unit keeps the TAG_EPOCH and TAG_GEN of the last row at s_valid for this, and
this pair is its only state between rows.

Position and record
~~~~~~~~~~~~~~~~~~~

A row holds two blocks when TAG_GRID is set and TAG_GRID_LANE is not 0. Lane
l then belongs to the next block when l ≥ TAG_GRID_LANE, and it uses
s_rec_next with position n = l − TAG_GRID_LANE. Every other lane uses
s_rec_head with position n = (TAG_BLOCK_OFS + l) mod 256, which is below CFG_P
in a row built by the store. The split does not depend on CFG_P, so the lanes
on both sides of an epoch flip are placed correctly when P changes. Lane 0
always uses s_rec_head, whose REC_LLR_SCALE gives m_llr_scale.

A superframe start is a grid point, so a row with TAG_SF_START set must also
have TAG_GRID set and TAG_GRID_LANE equal to TAG_SF_LANE. The store builds
rows this way, and the checker asserts it. Every lane of s_rec_head then has
the epoch e(0) and every lane of s_rec_next the epoch TAG_EPOCH, which the
record constants below rely on.

A lane holds a known symbol in two cases. When TAG_TRAIN_MASK[l] is set, the
lane holds training symbol t = (TAG_TRAIN_INDEX + l − f) mod 64, where f is the
lowest lane set in TAG_TRAIN_MASK, and its code is that of the training in
the specification's Known symbols section. Otherwise, when TAG_GRID is set and l
equals TAG_GRID_LANE, the lane holds a pilot whose codes are TAG_GRID_SYM_X and
TAG_GRID_SYM_Y. The training codes of both polarizations are held as the two
128-bit constants of that section.

Notation
~~~~~~~~

All values are integers in two's complement. a >> k is an arithmetic shift
right, which rounds toward minus infinity. sat16(a) limits a to −32,768 to
32,767. wrap16(a) is a mod 2^16 read as signed. A phase is an unsigned 16-bit
value modulo 2^16.

Row constants
~~~~~~~~~~~~~

The format of a lane's bank gives m = CFG_FORMAT + 1 bits per axis and
L = 2^m levels per axis.
The levels x0 < x1 < … < xL−1 are the specification's rounded levels with both
signs, and the nominal spacing D used in the ratios is given below.

==========  ======  ====================================================
Format      D       Levels xk
==========  ======  ====================================================
QPSK        724     ±362
16-QAM      324     ±162, ±486
64-QAM      158     ±79, ±237, ±395, ±553
256-QAM     79      ±39, ±118, ±196, ±275, ±353, ±432, ±510, ±589
==========  ======  ====================================================

Sample values below carry 3 fractional bits. The midpoints in that scale are
Mj = 4·(xj + xj+1) for j = 0 to L − 2. For each of the two records of a row
the unit forms the values below, with D and Mj of the format of the record's
lanes, which is that of e(0) for s_rec_head and that of TAG_EPOCH for
s_rec_next. A lane uses the values of its own record.

#. LS = min((REC_LLR_SCALE + 2^7) >> 8, 2^20 − 1),
#. K = (LS·D + 2^5) >> 6, up to 24 bits, which is close to 2^20·D/N0,
#. hK = max(0, bitlength(K) − 16) and Kc = K >> hK, a 16-bit mantissa,
#. Kj = Mj·Kc for every midpoint.

hK is 0 while N0 is above 16·D, which is an Es/N0 below 13.5 dB for QPSK,
17.0 dB for 16-QAM, 20.2 dB for 64-QAM and 23.2 dB for 256-QAM. At 30 dB K
reaches 2.90e6 for QPSK and hK is 6.

Prior
~~~~~

Each lane forms the following from its record, in this order.

#. J = J0 + n·J1, exact, and Jq = min((J + 2^8) >> 9, 65535), U1.15.
#. μp = (MEAN_p + ((Jq·DELTA_p + 2^14) >> 15)) mod 2^16 for p = X and Y, with
   DELTA_p read as signed.
#. Jsq = min((Jq·Jq + 2^14) >> 15, 65535), U1.15.
#. V2r = (V2 + 2^7) >> 8, U11.11 in up to 22 bits, hV = max(0,
   bitlength(V2r) − 16) and V2m = V2r >> hV, a 16-bit mantissa.
#. an19 = V0 + n·V1 − ((((Jsq·V2m) << hV) + 2^6) >> 7), exact, in units of
   2^−19.
#. a = min(max((an19 + 2^7) >> 8, 0), 2^20 − 1), which is an in U9.11.
#. ea = max(0, bitlength(a) − 15) and am = a >> ea, a 15-bit mantissa, so
   that an is close to am·2^(ea − 11).
#. b = (am·41722 + 2^15) >> 16, which is 2·am/π in U4.11 (41722 is
   round(2^17/π)).

hV is 0 while V2 is below 32, and ea is 0 while an is below 16. The variance
term a shares one value between the polarizations. The factor 2/π
in b turns the radian numerator into phase units, in which 2^16 is a turn.

Iterations
~~~~~~~~~~

Three iteration stages are chained on each polarization. Stage k takes θk and
gives θk+1, with θ1 = μp. Stage k updates θ only when k ≤ CFG_EM_ITER and
otherwise passes θk through, so CFG_EM_ITER = 0 returns the prior mean.
CFG_EM_ITER, like CFG_EM_CAND below, is that of the lane's bank. Every stage
does the steps below with the lane's own am, ea, b, Kc, hK, Kj, μp and y.

Derotation
''''''''''

#. d = wrap16(θ − μp).
#. (c, s) is the output of pkd_sincos with OUT_W = 16 for the phase θ.
#. uI = (yI·c + yQ·s + 2^11) >> 12 and uQ = (yQ·c − yI·s + 2^11) >> 12, both
   S12.3 in 16 bits. They cannot overflow.

Soft symbol
'''''''''''

Each axis is handled alone with u = uI or u = uQ. A known symbol skips these
steps and takes x̄ = +2896 on an axis whose code bit is 1 and −2896 where it is
0, with bit 0 of the code for I and bit 1 for Q.

#. The 2L − 1 thresholds in ascending order are 8·x0, M0, 8·x1, M1, … ,
   8·xL−1. p is the number of thresholds that are ≤ u. The nearest level is
   i = p >> 1, and t = (p + 1) >> 1 is the number of levels ≤ u.
#. The window and the reference follow from CFG_EM_CAND as listed below. The
   reference is always the nearest level i, so every other weight is at most
   one in exact arithmetic.
#. Zj = sat17((u·Kc − Kj) >> (16 − hK)) for the pairs that the window uses,
   limited to −65,536 to 65,535. Zj is 64·(log-likelihood of xj+1 −
   log-likelihood of xj). Where two values Z are added below they have the
   same sign, so the limit does not change a clamped t.
#. Each other candidate ck gets the value tk of the table below, clamped to
   0 to 1023. A candidate that does not exist gets tk = 1023.
#. wk = E[tk] from the weight table, U0.15.
#. δk = x(ck) − xi, an integer.
#. qs = (δ1·w1 + δ2·w2 + 2^11) >> 12, in units of 1/8.
#. g = (w1 + w2) >> 7, and v = INV[g] from the normalizer table, U0.15.
#. x̄ = 8·xi + ((qs·v + 2^14) >> 15), S12.3.

The window, its other candidates c1 and c2 and their values t1 and t2 are
listed below. With
CFG_EM_CAND = 2 and QPSK the window has two levels, because QPSK has only two.
CFG_EM_CAND = 3 acts as 2.

========================  ==============================  ============================
Window                    Other candidates                Values t
========================  ==============================  ============================
1 level                   none                            none
2 levels                  c1 = the level of {b, b + 1}    t1 = −Zb if c1 > i,
                          that is not i, with             t1 = Zb if c1 < i
                          b = min(max(t − 1, 0), L − 2)
3 levels, 0 < i < L − 1   c1 = i − 1, c2 = i + 1          t1 = Zi−1, t2 = −Zi
3 levels, i = 0           c1 = 1, c2 = 2                  t1 = −Z0, t2 = −Z0 − Z1
3 levels, i = L − 1       c1 = L − 2, c2 = L − 3          t1 = ZL−2, t2 = ZL−2 + ZL−3
========================  ==============================  ============================

CFG_EM_CAND = 0 uses one level, 1 uses two and 2 uses three. A missing
candidate has w = 0 and δ = 0.

Newton step
'''''''''''

#. cr = uI·x̄I + uQ·x̄Q and ci = uQ·x̄I − uI·x̄Q, exact.
#. r = sat16((cr + 2^11) >> 12) and s = sat16((ci + 2^11) >> 12), both
   S3.12, which are Re(u·x̄*)/Es and Im(u·x̄*)/Es.
#. Dn = (2^23 + ((am·max(r, 0)) << ea) + 2^11) >> 12, U13.11 in 24 bits, at
   least 2048.
#. N = ((b·s) << ea) − 512·d, exact, in units of 2^−9 phase steps.
#. {e, R} = pkd_recip(Dn) with OUT_W = 20, so e = floor(log2 Dn) lies
   between 11 and 23 and R has 15 bits.
#. Ns = sat16(N >> (e − 2)).
#. θk+1 = (θk + ((Ns·R + 2^14) >> 15)) mod 2^16.

The output m_phase of lane l and polarization p is θ4 at bit offset
(p·LANES + l)·16.

Tables
~~~~~~

The weight table E holds 1,024 entries of 15 bits:

E[t] = floor(2^15·exp(−(t + 0.5)/64) + 0.5),  t = 0 to 1023.

It falls from 32,513 at t = 0 to 1 at t = 709 and is 0 from there on. It is the
module pkd_em_exp_rom, written by the script dv/tools/gen_em_exp_rom.py, and
must not be edited by hand.

The normalizer table INV holds 512 entries of 15 bits:

INV[g] = floor((2^25 + h) / (2·h)),  h = 513 + 2·g,  g = 0 to 511,

which is 2^15/(1 + (g + 0.5)/256) rounded half up. It is built at elaboration
in integer arithmetic.

Latency
~~~~~~~

The prior takes four cycles up to μ, because the products of the position
with J1 and V1 are registered as partial products before they are summed.
Each iteration stage takes 18 cycles, as listed below. The remaining
prior terms a and b are formed while the first iteration runs.

=====  ===================================================================
Cycle  Work within an iteration stage
=====  ===================================================================
1      table lookup of pkd_sincos and quarter turn of y
2      products of the derotation
3      sums of the derotation and threshold compares
4      count of thresholds, window selection and the two partial products
       of u·Kc, one for each byte of Kc
5      level offsets δ, sum of u·Kc and selection of the products Kj
6      differences u·Kc − Kj, shifted by hK
7      limit of the ratios Zj, values t and weight indices
8      weight table lookup
9      products δ·w and the normalizer index
10     sum qs and normalizer table lookup
11     soft symbol x̄
12     partial products of u·x̄*, one for each byte of x̄
13     products of u·x̄*
14     r, s
15     partial products of Dn and N, one for each byte of am and b
16     sums of Dn and N, leading one of Dn, first stage of pkd_recip
17     shift of N, second stage of pkd_recip
18     θk+1
=====  ===================================================================

A row at s_valid in cycle t leaves at m_valid in cycle t + 58, with its phases.
The unit has no backpressure.

Reset
~~~~~

aresetn clears the valid pipeline, so no row leaves for 58 cycles after its
release, and it clears the epoch and generation of the previous row, so the
first row after it has no previous row. The data pipeline is not reset.
