======================================
pkd_rx Coherent Receiver Specification
======================================

.. sectnum::

Design
======

pkd_rx receives one digital subcarrier of a dual-polarization coherent link at
5.0 GBd. Each input beat carries 2·LANES complex samples per polarization at
32/15 samples per symbol, and each output beat carries 5-bit max-log LLRs for up
to LANES symbols per polarization. LANES is 16 in the product and 4 in the
reduced layout build. Every size below is given for LANES = 16 unless it is
written in terms of LANES.

The shared front end ahead of the block must pass the subcarrier with both
roll-off bands at every carrier offset within ±10 % of the symbol rate, for
example with a subcarrier filter that follows the offset. The timing loop
needs the components one symbol rate apart that lie in those bands, and a
filter held at the nominal frequency removes a whole band at an offset of
500 MHz with a roll-off of 0.1.

The block runs on one clock, clk, at 333.33 MHz. The datapath never stalls.
Every unit accepts one beat per cycle, qualified by a valid bit, and only the
output port sees backpressure.

The units are listed in datapath order in the table below.

======  ======================  ====================================================
No.     Module                  Function
======  ======================  ====================================================
1       pkd_input_cond          DC removal, I/Q gain and phase correction, AGC
2       pkd_timing_rec          Timing NCO, cubic Farrow interpolator, gearbox
3       pkd_mimo_eq             2x2 butterfly FIR on T/2 samples
4       pkd_eq_adapt            Tap bank and its adaptation
5       pkd_frame_sync          Training correlator, swap and conjugation fix, tags
6       pkd_freq_rec            NCO derotator, pilot phase measurement
7       pkd_kalman              Windowed Kalman smoother, gain engine
8       pkd_sym_store           Lookahead store and record FIFO
9       pkd_em                  Prior interpolation, parallel EM
10      pkd_phase_out           Moving average, derotation, hard decisions
11      pkd_demap               Max-log demapper, output stage
12      pkd_ctrl                APB4 registers, settings banks, commit, sequencer
======  ======================  ====================================================

Samples flow through units 1, 2, 3, 5 and 6 into the lookahead store. Unit 6
also sends the phase of every pilot to the Kalman smoother, which writes one
record per block. When the records of every block that a stored beat touches
exist, the store releases the beat to units 9, 10 and 11. Unit 4 writes the
taps of unit 3. Unit 12 holds the settings and sequences acquisition.

The shared modules are pkd_ram_sp (one-port RAM wrapper), pkd_sincos
(quarter-wave table), pkd_cordic (pipelined vectoring CORDIC), pkd_recip
(table reciprocal), pkd_seq_div (sequential divider) and pkd_cmul (pipelined
complex multiplier). pkd_alias_check sits at the top level beside the store
output and tells a true frequency lock from a false one. Widths, layouts and
constants come from the include file pkd_defines.vh, and the names used below
are its macros without the PKD\_ prefix.

Clock and resets
================

Both resets are synchronous and active low. aresetn resets every datapath unit,
both settings banks, the epoch and the lock generation, and holds
s_axis_tready and m_axis_tvalid low. presetn resets the programmed registers,
interrupt enables, status, counters and any pending commit, and holds pready
low. The datapath keeps its active settings and keeps running through presetn.
After aresetn is released the active bank loads from the last accepted settings
(section 6.3), never from programmed registers that were not committed.

Every control register is reset. No logic relies on an initial value.

Formats, beats and lanes
========================

Number formats
--------------

Samples, symbols and phases use the formats in the table below. All are two's
complement unless marked unsigned.

==========================  ========  =============================================
Quantity                    Width     Scale
==========================  ========  =============================================
Input sample I or Q         8         integer
Conditioned sample I or Q   10        integer, AGC target RMS per component
Equalized symbol I or Q     12        constellation at RMS amplitude 512
Phase                       16        full circle is 2^16, read as signed
Equalizer tap I or Q        16        S1.14, 1.0 is 16384
LLR                         5         saturated to ±15
==========================  ========  =============================================

The AGC target is the RMS of each component over every conditioned sample,
with signal and noise together. With the centre-spike tap bank the symbol
centres lie at an RMS amplitude of about 4·√2 times the target, noise
included, which is 515 at the reset target of 91.

Every phase difference and innovation is taken modulo 2^16 and read as signed.
This is how the Kalman smoother, EM and the moving average cross ±π.

Beat layouts
------------

A complex value is packed as {Q, I} with I in the low half. The buses between
units have the layouts below, where p is the polarization (0 for X, 1 for Y), j
a sample index, l a lane and h the half of a T/2 pair (0 for the earlier
sample).

=================  ==================================  ===========================
Bus                Element                             Bit offset
=================  ==================================  ===========================
Input beat         sample j of pol p, 16 bits          (p·2·LANES + j)·16
Conditioned beat   sample j of pol p, 20 bits          (p·2·LANES + j)·20
T/2 beat           lane l, half h of pol p, 20 bits    ((p·LANES + l)·2 + h)·20
Symbol beat        lane l of pol p, 24 bits            (p·LANES + l)·24
Phase beat         lane l of pol p, 16 bits            (p·LANES + l)·16
Output beat        LLR slot k, lane l, pol p, 5 bits   ((p·LANES + l)·8 + k)·5
=================  ==================================  ===========================

Sample 0 of an input beat is the earliest.

Lane rule
---------

Symbol s of the stream, counted from reset, travels in lane s mod LANES from the
gearbox to the output port. A beat therefore holds a run of consecutive lanes
that may wrap from lane LANES − 1 to lane 0. The run is given by lane_valid and
by head_lane, the lane of the earliest symbol of the beat. At LANES = 16 a beat
holds 14, 15 or 16 symbols, and at LANES = 4 it holds 3 or 4. No unit after the
gearbox moves a symbol to another lane. Units with cross-lane windows keep a
short history of the stream in symbol order.

The store packs the beats it receives into rows. Row r holds the symbols
LANES·r to LANES·r + LANES − 1, so a row's head lane is 0 and every lane is
valid. Rows enter the store at 15/16 of a row per cycle on average and can
leave at one row per cycle, so a backlog in the store drains after K·P falls.
Every unit after the store works on rows, and the idle cycle in sixteen lets the
output FIFO drain.

Frame
=====

Superframe
----------

A superframe holds M blocks of P symbols, so its length is L = M·P. Its first 64
symbols are the training sequence. The pilot grid is every P-th symbol from the
superframe start, so every block starts on a grid point. A grid point inside the
training holds a training symbol, which is that block's pilot. Every other grid
point holds a pilot symbol, and all remaining symbols are data.

Known symbols
-------------

Training and pilot symbols are QPSK. A known symbol is given by a 2-bit code
{q, i}, and a bit of 0 maps to −362 and a bit of 1 to +362 on its axis, which is
the QPSK point of section 4.4.

The training of each polarization is a fixed 128-bit value, given below in
hexadecimal. Training symbol t (0 to 63) takes bit 2t as i and bit 2t + 1 as q,
counting from the least significant bit.

============  ======================================
Training      Bits 127 to 0
============  ======================================
X             0xFF45D75305EB902BEB33CB7763957D82
Y             0x652B32FCB78D898683F800461DEC91A1
============  ======================================

The two sequences were chosen by a search so that frame sync tells them apart
at any delay between its outputs. Every response of the training correlator
(section Frame sync, Correlation and peak test) to the training alone stays at
or below half of the peak in magnitude, except the peak itself. This holds for
every lag of either sequence against itself and against the other, plain and
conjugated, with only the products that both overlap counted.

The pilots of each polarization come from a 9-bit Fibonacci LFSR with polynomial
x^9 + x^5 + 1. At each step b = s[8] ^ s[4] and the state becomes {s[7:0], b}.
The code bit of each step is b. The LFSR starts from its seed at every
superframe start and takes two steps, i then q, at every grid point outside
the training. The seeds are 0x1A5 for X and 0x0F3 for Y.

Data constellations
-------------------

Data symbols use Gray-mapped square QAM with m bits per dimension (1, 2, 3 or 4
for QPSK, 16-QAM, 64-QAM and 256-QAM). A symbol's label holds 2m bits, b0 to
b(2m−1), in transmission order. Bits b0 to b(m−1) select the I level and bits bm
to b(2m−1) the Q level, each group MSB first. The group is read as a Gray code g,
its index is i = gray_to_binary(g), and the level is (2i − 2^m + 1)·d.

Levels
------

The level spacing d puts the constellation at RMS amplitude 512, so
d = 512·sqrt(3 / (2·(2^(2m) − 1))). The double-precision model uses d exactly.
The fixed-point datapath uses the rounded positive levels of the table below.

==========  ===========================================================
Format      Positive levels, 12-bit symbol scale
==========  ===========================================================
QPSK        362
16-QAM      162, 486
64-QAM      79, 237, 395, 553
256-QAM     39, 118, 196, 275, 353, 432, 510, 589
==========  ===========================================================

Frame tag
=========

Frame sync attaches a tag to every beat it sends. The tag fields are listed
below with their macro names. Lane masks are 16 bits in every build.

================  ======  ====================================================
Field             Bits    Meaning
================  ======  ====================================================
TAG_LANE_VALID    16      lanes holding a symbol
TAG_HEAD_LANE     4       lane of the earliest symbol
TAG_SYNC          1       the beat lies in frame lock and the other fields hold
TAG_SF_START      1       a superframe starts in this beat
TAG_SF_LANE       4       lane of the superframe's first symbol
TAG_TRAIN_MASK    16      lanes holding training symbols
TAG_TRAIN_INDEX   6       training index of the earliest training lane
TAG_GRID          1       a grid point lies in this beat
TAG_GRID_LANE     4       lane of the grid point
TAG_GRID_SYM_X    2       known symbol code of the X grid point
TAG_GRID_SYM_Y    2       known symbol code of the Y grid point
TAG_BLOCK_OFS     8       position of the head lane's symbol in its block
TAG_BLOCK_SEQ     10      block number of the head lane's symbol, modulo 1024
TAG_EPOCH         1       settings bank that applies to this beat
TAG_GEN           3       lock generation, modulo 8
================  ======  ====================================================

A beat holds at most one grid point, because P ≥ 16 and a beat holds at most 16
symbols. It therefore touches at most two blocks: block TAG_BLOCK_SEQ and, when
the grid point is not at the head lane, the next one. Block numbers restart at 0
in each new lock generation at the first superframe start after confirmation.
While TAG_SYNC is low only TAG_LANE_VALID, TAG_HEAD_LANE, TAG_EPOCH and TAG_GEN
are defined.

An epoch flips only at a superframe start. In a beat or row with TAG_SF_START
set, TAG_EPOCH is the epoch of the symbols from TAG_SF_LANE on, and the symbols
before TAG_SF_LANE take the epoch of the previous beat or row. The first beat
or row after aresetn, and the first of a new lock generation, has no previous
one, and all its lanes take TAG_EPOCH. Every unit that reads a bank per beat
applies this rule lane by lane.

Settings
========

Settings banks
--------------

The run-time settings are held in two banks. Each bank is a CFG_W-bit bus with
the fields below.

============  ======  ===========================================================
Field         Bits    Meaning
============  ======  ===========================================================
CFG_FORMAT    2       0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
CFG_P         9       pilot spacing, 16 to 256
CFG_M         12      blocks per superframe, L = M·P from 1,024 to 32,768
CFG_K         3       pilots each side, 1 to 4
CFG_EM_ITER   2       EM iterations, 0 to 3
CFG_EM_CAND   2       EM candidate set, 0 for 1 point, 1 for 4, 2 for 9
CFG_MA_LEN    5       moving-average length, 1 to 31
CFG_EQ_TAPS   4       equalizer taps, 3 to 15, odd
CFG_PN_VAR    24      σ² = 2π·Δν·Ts, unsigned, LSB 2^-32 rad²
CFG_RECIP_P   18      round(2^21 / P), written by the commit
============  ======  ===========================================================

Commit and epochs
-----------------

Software writes the programmed registers and sets the commit bit. pkd_ctrl
checks the set and refuses an invalid one with an error bit, keeping the old
settings. The check covers every range in section 6.1, the odd tap count,
L ≥ 64 + P, L ≤ 32,768 and the store capacity. With X the larger of K_new·P_new
and the transition P_old + (K_old − 1)·P_new, the set is accepted only if
ceil((X + 31) / S) + 44 ≤ STORE_BEATS, where S is the fewest symbols in a beat
(14 at LANES = 16 and 3 at LANES = 4). The 31 symbols cover the grid point's
own beat and the moving-average look-ahead, and the 44 beats the pilot path and
the word pairing.

A valid set is copied into the free bank and pkd_ctrl pulses commit_start with
the bank index, so that the gain engine computes that bank's coefficients. Frame
sync flips the epoch at the first superframe start that begins at least 8,192
symbols after commit_start and pulses epoch_flip. Every beat from that
superframe start carries the new epoch, and each unit reads the bank of the beat
it is working on. Units before frame sync read the active bank. Status shows the
commit as pending from the commit until epoch_flip. Before frame lock a commit
applies at once, and frame sync flips the epoch in the next cycle. Frame sync
then starts no confirmation until 8,192 symbols after the commit, so the gain
engine has finished before the first window of the new epoch. The release of
aresetn counts as a commit of bank 0.

A commit made while another is pending, or while beats of the older epoch are
still in the datapath, is held. It is checked and applied once the output stage
reports a beat of the newer epoch (out_epoch), which shows that every beat of
the older epoch has left, and status shows it as pending meanwhile.

The same wait applies after frame sync locks, because out_epoch keeps the epoch
of the last row that the output stage received before the lock, or 0 after
aresetn. A commit made in lock with no commit pending and the gain engine idle
can therefore be held until the first row of the active epoch reaches the
output stage. The check starts in the cycle after out_epoch changes, so HELD
falls 2 cycles after that row enters the output stage. The hold ends at most
(K + 1)·P/R + 189 cycles after the input beat that carries the row's first
symbol, with K and P of the active bank and R = 15·LANES/16 the symbols of an
input beat (15 at LANES = 16, 3.75 at LANES = 4). This is the latency limit of
(K + 1)·P/R + 200 cycles less the 13 cycles of the output stage, plus the 2
cycles to the start of the check. At LANES = 16, P = 256 and K = 4 the bound is
274 cycles. The limit of (K + 1)·P/15 + 200 cycles holds at LANES = 16 only.

After a flip, that row holds the first training symbol of the superframe that
starts the new epoch. With the output FIFO empty and m_axis_tready high, HELD
falls 11 cycles before that row's beat would be taken on m_axis. The training
rows are not sent, so the beat with sf_start follows 64/LANES rows later,
which pass the output stage in 64/LANES cycles at the fastest and in the
ceil(64·16 / (15·LANES)) cycles of their arrival at the slowest. After a
lock, the row is the first that the store releases in the lock. The output
stage sends only from a superframe start, so it can drop that row and the rows
after it, and the first beat on m_axis can follow the end of the hold by up to
one superframe. Software that commits at once after it reads the lock in
SYNC_STATUS sees this hold. A commit made after the first output beat of the
lock sees none.

Store backlog after a change
----------------------------

When a flip lowers K·P, the rows of the old epoch that wait in the store for
their look-ahead pilots are released once the pilots of the transition have
arrived. Rows leave the store in order, none may be dropped, and the output
stage takes one row per cycle. The rows of the new epoch therefore queue behind
that backlog, and only the output's headroom over the input can remove it.
Rows arrive at 15.015/16 of a row per cycle at the nominal symbol rate, so the
output can take 6.7 % more rows than arrive and the queue shrinks by 0.0616 rows
a cycle (0.0615 at +100 ppm).

Let B be the rows of the old epoch held in the store at the flip, at most
ceil((K_old·P_old + 31) / S). The last of them need pilots of the new epoch up
to (K_old − 1)·P symbols after the superframe start, so they can leave up to
(K_old − 1)·P/R cycles after a row of the new epoch would otherwise be ready.
The first rows of the new epoch therefore leave at most
E = B + (K_old − 1)·P/R cycles later than the latency limit of the new
settings allows, and this excess falls by 0.0615 cycles per cycle. A
superframe whose first payload symbol enters t cycles after the flip has a
latency of at most (K + 1)·P/R + 200 + max(0, E − 0.0615·t) cycles, with K
and P of the new settings, and the latency is within its limit again after at
most 16.3·E cycles. For K·P falling from 1,024 (P = 256, K = 4) to 16 (P = 16,
K = 1) at LANES = 16, B is at most 76 rows, E at most 80 cycles and the
transient at most 1,300 cycles.

Last accepted settings
----------------------

pkd_ctrl keeps a copy of the last accepted set, which only presetn resets. After
aresetn both banks load from that copy, so a refused set or a half-written one
never becomes active through a reset.

Live controls
-------------

The controls below are not banked. They take effect when written.

==================  ======  ====================================================
Signal              Bits    Unit
==================  ======  ====================================================
cond_enable         3       input conditioning: DC, I/Q and AGC loop enables
cond_dc_shift       4       input conditioning
cond_iq_shift       4       input conditioning
cond_agc_shift      4       input conditioning
cond_agc_target     10      input conditioning, target RMS per component
tim_step            24      nominal timing NCO step, U2.22 input samples per T/2 sample
tim_enable          1       timing loop enable in MANUAL
tim_kp_shift        5       timing loop proportional shift
tim_ki_shift        5       timing loop integral shift
sync_enable         1       frame sync, held low by the sequencer in SETTLE and CMA
sync_threshold      16      frame sync, normalized peak threshold
sync_confirm        5       frame sync, grid points used for confirmation
sync_miss_limit     4       frame sync, missed peaks before loss of frame
freq_step           16      frequency NCO step, phase units per symbol
freq_acquire        1       frequency recovery, training estimate in MANUAL
freq_loop           1       frequency recovery, fine loop in MANUAL
freq_alias          1       frequency recovery, alias check in MANUAL
freq_kp             4       frequency recovery, proportional gain shift
freq_ki             4       frequency recovery, integral gain shift
alias_length        4       alias check, log2 of the rows per average
alias_threshold     4       alias check, threshold in sixteenths
n0_default          24      N0 before the first estimate, amplitude squared
n0_feedback         1       Kalman smoother, use the N0 estimate
mon_avg_log2        4       signal monitors, 2^A pilots a window
==================  ======  ====================================================

The unit chapters give each control's meaning.

Kalman record
=============

The Kalman smoother writes one record per block and polarization pair. A record
is self-contained, so that every symbol of its block can be processed from the
record alone. Its fields are listed below. Phases use the phase format.
Variances are normalized by R = N0/(2·Es), where Es = 512², so that
V0 + n·V1 − Jn²·V2 is the prior variance σn²/R of a symbol n positions after
the block's pilot.

==============  ======  ====================================================
Field           Bits    Meaning
==============  ======  ====================================================
REC_BLOCK_SEQ   10      block number
REC_GEN         3       lock generation
REC_EPOCH       1       settings bank of the window
REC_MEAN_X      16      forward mean m_K of X
REC_DELTA_X     16      wrap(μs,K+1 − m_K) of X
REC_MEAN_Y      16      forward mean m_K of Y
REC_DELTA_Y     16      wrap(μs,K+1 − m_K) of Y
REC_J0          24      J at n = 0, v_K / (v_K + P·σ²), U0.24
REC_J1          24      J step per symbol, σ² / (v_K + P·σ²), U0.24
REC_V0          24      v_K / R, U5.19
REC_V1          24      σ² / R, U5.19
REC_V2          30      (v_K + P·σ² − v_s) / R, U11.19
REC_LLR_SCALE   28      round(2^34 / N0) of the N0 that the window used
==============  ======  ====================================================

The prior of symbol n of the block is μn = m_K + Jn·Δ with Jn = J0 + n·J1, and
its normalized variance is an = V0 + n·V1 − Jn²·V2. REC_LLR_SCALE serves as
1/N0 wherever EM and the demapper need it. The same variances apply to
both polarizations, because the smoother gains depend on K, P, R and Q only.

Unit interfaces
===============

Every datapath unit has the ports clk and aresetn and the parameter LANES. The
other ports are listed below. An s\_ port is a stream into the unit and an m\_
port a stream out of it. Widths in LANES are those of section 3.2.

Input conditioning
------------------

The ports of pkd_input_cond are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               input beat valid
s_data              in   64·LANES        input beat
cond_enable         in   3               live control
cond_dc_shift       in   4               live control
cond_iq_shift       in   4               live control
cond_agc_shift      in   4               live control
cond_agc_target     in   10              live control
m_valid             out  1               conditioned beat valid
m_data              out  80·LANES        conditioned beat
agc_settled         out  1               AGC settled, to the sequencer
cond_gear           out  3               loop gear, 0 while settling
==================  ===  ==============  ========================================

Timing recovery
---------------

The ports of pkd_timing_rec are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               conditioned beat valid
s_data              in   80·LANES        conditioned beat
tim_step            in   24              live control, nominal step
tim_enable          in   1               live control
tim_kp_shift        in   5               live control
tim_ki_shift        in   5               live control
seq_state           in   3               sequencer state, 7 for MANUAL
seq_restart         in   1               acquisition restart, one-cycle pulse
tim_lock            out  1               timing loop lock indicator
tim_integral        out  16              integrator I >> 16, signed
m_valid             out  1               T/2 beat valid
m_lane_valid        out  16              lanes holding a symbol
m_head_lane         out  4               lane of the earliest symbol
m_data              out  80·LANES        T/2 beat
==================  ===  ==============  ========================================

MIMO equalizer and adaptation
-----------------------------

The ports of pkd_mimo_eq are listed below. The tap bus holds 60 complex taps,
tap k of the filter from input i to output o at offset ((o·2 + i)·15 + k)·32,
with o and i 0 for X and 1 for Y.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               T/2 beat valid
s_lane_valid        in   16              lanes holding a symbol
s_head_lane         in   4               lane of the earliest symbol
s_data              in   80·LANES        T/2 beat
taps                in   1920            tap bank
taps_load           in   1               taps changed, apply between beats
m_valid             out  1               symbol beat valid
m_lane_valid        out  16              lanes holding a symbol
m_head_lane         out  4               lane of the earliest symbol
m_data              out  48·LANES        symbol beat
==================  ===  ==============  ========================================

The ports of pkd_eq_adapt are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
cfg_active          in   CFG_W           active settings bank
tap_addr            in   8               register window address
tap_wdata           in   32              register window write data {Q, I}
tap_write           in   1               register window write strobe
tap_rdata           out  32              register window read data {Q, I}
row_shift           in   1               shift the second row, one-cycle request
row_shift_symbols   in   4               signed shift in symbols
row_reload          in   1               reload the second row, one-cycle request
bank_reset          in   1               return the bank to its reset state
taps                out  1920            tap bank
taps_load           out  1               tap bank changed
s_valid             in   1               T/2 beat valid, as at pkd_mimo_eq
s_lane_valid        in   16              lanes holding a symbol
s_head_lane         in   4               lane of the earliest symbol
s_data              in   80·LANES        T/2 beat
y_valid             in   1               symbol beat valid, m_valid of pkd_mimo_eq
y_data              in   48·LANES        symbol beat, m_data of pkd_mimo_eq
seq_state           in   3               sequencer state
seq_restart         in   1               acquisition restart, one-cycle pulse
seq_eq_restart      in   1               CMA restart, one-cycle pulse
eq_ctrl             in   5               EQ_CTRL bits 4:0
eq_step             in   26              EQ_STEP bits 25:0
eq_block            in   10              EQ_BLOCK bits 9:0
eq_sing             in   16              EQ_SING bits 15:0
eq_conv             in   32              EQ_CONV bits 31:0
eq_dd_track         in   5               EQ_DD.TRACK_SHIFT
eq_dd_settle        in   8               EQ_DD.SETTLE
eq_status           out  32              EQ_STATUS
eq_conv_status      out  32              EQ_CONV_STATUS
eq_converged        out  1               CMA has converged, level
sync_same_training  in   1               both outputs matched one training, pulse
sing_restart        out  1               second row reloaded, one-cycle pulse
dd_valid            in   1               DD term valid, from pkd_phase_out
dd_pilot            in   1               the DD term used a known symbol
dd_error            in   64              error of X at 0 and Y at 32, {Q, I}
dd_regressor        in   360             regressor of the DD term
st_valid            in   1               beat valid at the store input
st_tag              in   TAG_W           frame tag of that beat
st_reg_valid        out  1               st_regressor belongs to the beat
st_regressor        out  360             regressor for the store
==================  ===  ==============  ========================================

st_reg_valid and st_regressor are combinational from st_valid and st_tag, so
the store takes them with the beat. They are given by the chapter Equalizer
adaptation, section Store regressor.

Frame sync
----------

The ports of pkd_frame_sync are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               symbol beat valid
s_lane_valid        in   16              lanes holding a symbol
s_head_lane         in   4               lane of the earliest symbol
s_data              in   48·LANES        symbol beat
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
active_epoch        in   1               bank that the next flip leaves
commit_pending      in   1               a committed bank waits for its flip
sync_enable         in   1               live control
sync_threshold      in   16              live control
sync_confirm        in   5               live control
sync_miss_limit     in   4               live control
epoch_flip          out  1               epoch flipped, one-cycle pulse
m_valid             out  1               symbol beat valid
m_data              out  48·LANES        symbol beat, swap and conjugation fixed
m_tag               out  TAG_W           frame tag
sync_state          out  2               0 hunt, 1 confirm, 2 lock
sync_hypothesis     out  2               bit 0 swap, bit 1 conjugation
sync_xy_offset      out  4               signed Y peak lag behind X, symbols
sync_lof            out  1               loss of frame, one-cycle pulse
lock_gen            out  3               current lock generation
sync_same_training  out  1               both outputs passed for one training, pulse
==================  ===  ==============  ========================================

sync_same_training is high for one cycle when, in one row of the correlator,
output X and output Y both pass the peak threshold for the same training
sequence, plain or conjugated, in any lanes. It feeds the training rule of the
singularity detector.

Frequency recovery
------------------

The ports of pkd_freq_rec are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               symbol beat valid
s_data              in   48·LANES        symbol beat
s_tag               in   TAG_W           frame tag
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
freq_step           in   16              live control
freq_acquire        in   1               live control
freq_loop           in   1               live control
freq_alias          in   1               live control
freq_kp             in   4               live control
freq_ki             in   4               live control
seq_state           in   3               sequencer state, 7 MANUAL
seq_restart         in   1               acquisition restart, one-cycle pulse
alias_step          in   1               step by one alias, one-cycle request
alias_step_down     in   1               with alias_step, step down
m_valid             out  1               symbol beat valid
m_data              out  48·LANES        derotated symbol beat
m_tag               out  TAG_W           frame tag
pilot_valid         out  1               pilot phase valid
pilot_phase_x       out  16              arg(y·conj(x_pilot)) of X
pilot_phase_y       out  16              arg(y·conj(x_pilot)) of Y
pilot_block_seq     out  10              block that the pilot starts
pilot_sf            out  1               the pilot is a superframe's first symbol
pilot_epoch         out  1               epoch of the pilot's beat
pilot_gen           out  3               lock generation of the pilot's beat
nco_step            out  24              NCO step, 2^-8 phase units per symbol
freq_acq_done       out  1               training estimate applied, pulse
freq_acq_pending    out  1               a training estimate is pending
freq_loop_active    out  1               the fine loop runs
alias_run           out  1               the alias check runs
alias_restart       out  1               restart the alias average, pulse
m_nco_phase         out  16·LANES        NCO phase of each lane of m_data
==================  ===  ==============  ========================================

The ports of pkd_alias_check are given in its own chapter. It reads the rows
and records at the output of the lookahead store.

Kalman smoother
---------------

The ports of pkd_kalman are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
pilot_valid         in   1               pilot phase valid
pilot_phase_x       in   16              pilot phase of X
pilot_phase_y       in   16              pilot phase of Y
pilot_block_seq     in   10              block that the pilot starts
pilot_sf            in   1               the pilot is a superframe's first symbol
pilot_epoch         in   1               epoch of the pilot
pilot_gen           in   3               lock generation of the pilot
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
commit_start        in   1               compute a bank's coefficients, pulse
commit_bank         in   1               bank to compute
n0_default          in   24              live control
n0_feedback         in   1               live control, use the N0 estimate
n0_update           in   1               an N0 estimate is complete, pulse
n0_update_value     in   24              the estimate
n0_update_block     in   10              block of its completing pilot
n0_update_gen       in   3               lock generation of that pilot
lock_gen            in   3               current lock generation
rec_valid           out  1               record valid
rec_data            out  REC_W           Kalman record
gains_busy          out  1               gain engine working
==================  ===  ==============  ========================================

Lookahead store
---------------

The ports of pkd_sym_store are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               symbol beat valid
s_data              in   48·LANES        derotated symbol beat
s_tag               in   TAG_W           frame tag
rec_valid           in   1               record valid
rec_data            in   REC_W           Kalman record
lock_gen            in   3               current lock generation
m_valid             out  1               beat valid
m_data              out  48·LANES        symbol beat
m_tag               out  TAG_W           frame tag
m_rec_head          out  REC_W           record of block TAG_BLOCK_SEQ
m_rec_next          out  REC_W           record of the next block
loss_rows           out  2               rows lost in the previous cycle, 0 to 2
s_nco_phase         in   16·LANES        NCO phase of each lane, from pkd_freq_rec
s_reg_valid         in   1               s_regressor belongs to the beat
s_regressor         in   360             regressor of the beat, from pkd_eq_adapt
m_reg_valid         out  1               the row's regressor is valid
m_regressor         out  360             regressor of the row
m_reg_phase         out  16              NCO phase of the regressor symbol
==================  ===  ==============  ========================================

pkd_freq_rec drives s_nco_phase as m_nco_phase, aligned with its m_valid. The
phase of lane l is the NCO phase φ of that lane, so the symbol of lane l was
multiplied by e^(−jφ).

Prior and EM
------------

The ports of pkd_em are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               beat valid
s_data              in   48·LANES        symbol beat
s_tag               in   TAG_W           frame tag
s_rec_head          in   REC_W           record of block TAG_BLOCK_SEQ
s_rec_next          in   REC_W           record of the next block
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
m_valid             out  1               beat valid
m_data              out  48·LANES        symbol beat
m_tag               out  TAG_W           frame tag
m_phase             out  32·LANES        EM phase per lane and polarization
m_llr_scale         out  24              ⌊REC_LLR_SCALE / 16⌋ of the head record
==================  ===  ==============  ========================================

Phase output
------------

The ports of pkd_phase_out are listed below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               beat valid
s_data              in   48·LANES        symbol beat
s_tag               in   TAG_W           frame tag
s_phase             in   32·LANES        EM phase per lane and polarization
s_llr_scale         in   24              ⌊REC_LLR_SCALE / 16⌋ of the head record
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
m_valid             out  1               beat valid
m_data              out  48·LANES        derotated symbol beat
m_tag               out  TAG_W           frame tag
m_phase             out  32·LANES        final phase per lane and polarization
m_decision          out  48·LANES        hard decisions, symbol beat layout
m_llr_scale         out  24              ⌊REC_LLR_SCALE / 16⌋ of the head record
s_reg_valid         in   1               the row's regressor is valid
s_regressor         in   360             regressor of the row
s_reg_phase         in   16              NCO phase of the regressor symbol
sync_hypothesis     in   2               swap and conjugation of frame sync
dd_ref_scale        in   6               EQ_DD.REF_SCALE
m_dd_valid          out  1               DD term valid, one-cycle pulse
m_dd_pilot          out  1               the DD term used a known symbol
m_dd_error          out  64              error of X at 0 and Y at 32, {Q, I}
m_dd_regressor      out  360             regressor of the DD term
==================  ===  ==============  ========================================

The regressor of a row reaches pkd_phase_out beside pkd_em, whose pipeline
delays every row by 58 cycles. pkd_rx delays the store's m_reg_valid,
m_reg_phase and m_regressor by the same 58 cycles, so s_reg_valid,
s_reg_phase and s_regressor arrive with the row at s_valid.

Demapper and output stage
-------------------------

The ports of pkd_demap are listed below. The m_axis ports are the block's own.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               beat valid
s_data              in   48·LANES        derotated symbol beat
s_tag               in   TAG_W           frame tag
s_llr_scale         in   24              ⌊REC_LLR_SCALE / 16⌋ of the head record
s_decision          in   48·LANES        hard decisions, symbol beat layout
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
out_enable          in   1               frame lock, output may start
lock_gen            in   3               current lock generation
mon_avg_log2        in   4               live control, 2^A pilots a window
m_axis_tdata        out  80·LANES        LLRs
m_axis_tuser        out  TUSER_W         markers
m_axis_tlast        out  1               last beat of a superframe
m_axis_tvalid       out  1               output valid
m_axis_tready       in   1               FEC ready
out_epoch           out  1               epoch of the last beat that reached the stage
sf_discard          out  1               a discard beat was written, pulse
sf_sent             out  1               a superframe left complete, pulse
pilot_slip          out  2               pilot in the wrong quadrant, bit 0 X, pulse
mon_snr             out  32              pilot SNR, X in 15:0, Y in 31:16
mon_evm_pilot       out  32              pilot EVM, X in 15:0, Y in 31:16
mon_evm_data        out  32              data EVM, X in 15:0, Y in 31:16
mon_count           out  16              completed windows, wraps
n0_estimate         out  24              last N0 estimate
n0_estimate_valid   out  1               a window has completed since aresetn
n0_update           out  1               an N0 estimate is complete, pulse
n0_update_value     out  24              the estimate
n0_update_block     out  10              block of its completing pilot
n0_update_gen       out  3               lock generation of that pilot
==================  ===  ==============  ========================================

Control
-------

pkd_ctrl has the APB4 slave ports of the block, clk, aresetn and presetn. It
drives cfg_bank0, cfg_bank1, active_epoch, commit_pending, commit_start,
commit_bank, every live control, the tap window, the row requests and irq. It
reads epoch_flip, out_epoch, gains_busy, the frame sync status, sf_discard,
the store's loss_rows (as store_loss), tap_rdata, tim_integral, the monitor
readings and the status of frequency recovery and the alias check, and it
drives the live controls mon_avg_log2 and n0_feedback. The register map is given in the pkd_rx
Interface Datasheet, section Registers.

The ports of the acquisition sequencer and of the events that pkd_ctrl counts
are listed below.

==================  ===  ==============  ================================================
Port                Dir  Width           Meaning
==================  ===  ==============  ================================================
eq_valid            in   1               symbol beat valid at the pkd_mimo_eq output
eq_lane_valid       in   16              lanes holding a symbol in that beat
tim_lock            in   1               timing loop lock indicator, level
agc_settled         in   1               AGC settled, level, from pkd_input_cond
cond_gear           in   3               conditioning loop gear, shown in SEQ_STATUS
eq_converged        in   1               CMA has converged, level
sing_restart        in   1               singularity restart, one-cycle pulse
freq_acq_done       in   1               coarse and refined frequency applied, pulse
alias_valid         in   1               alias check average complete, pulse
alias_false         in   1               with alias_valid, the average shows false lock
alias_down          in   1               with alias_valid, the average says step down
sf_sent             in   1               a superframe left the output complete, pulse
pilot_slip          in   2               pilot in the wrong quadrant, bit 0 X, pulse
seq_state           out  3               sequencer state
seq_restart         out  1               acquisition restarts from SETTLE, pulse
seq_eq_restart      out  1               taps return to the centre spike in CMA, pulse
seq_out_enable      out  1               output may start at a superframe start
alias_step          out  1               step the NCO by one alias, pulse
alias_step_down     out  1               with alias_step, step by −1/(P·Ts) when 1
==================  ===  ==============  ================================================

seq_out_enable drives out_enable of pkd_demap.

Latency budget
==============

Each unit's latency, from a beat at its s_valid to the same beat at its
m_valid, stays within the budget below. The unit chapters give the exact
figures.

====================  ========  ===============================================
Unit                  Cycles    Path
====================  ========  ===============================================
pkd_input_cond        6         input to conditioned beat
pkd_timing_rec        12        conditioned beat to T/2 beat
pkd_mimo_eq           8         T/2 beat to symbol beat
pkd_frame_sync        6         symbol beat to tagged beat
pkd_freq_rec          8         tagged beat to derotated beat
pkd_freq_rec          21        tagged beat to its pilot phase
pkd_kalman            24        last pilot of a window to its record
pkd_em                58        store output to EM phases
pkd_phase_out         19        EM phases to derotated symbols, rows back to back
pkd_demap             13        derotated symbols to m_axis, FIFO empty
====================  ========  ===============================================

Shared module interfaces
========================

The shared modules have the interfaces below. Each module's chapter gives its
arithmetic.

pkd_ram_sp has the parameters WIDTH and DEPTH and the ports clk, ce, we, addr
(clog2(DEPTH) bits), wdata and rdata (WIDTH bits). A read returns rdata one
cycle after ce with we low. An array of more than 4,096 bits is built from
fakeram7_64x256 macros, 64 words of 256 bits, and a smaller one from flops.

pkd_cmul has the parameters A_W, B_W, P_W and SHIFT and the ports clk, a_re,
a_im, b_re, b_im (signed) and p_re, p_im (signed, P_W bits). It returns
p = a·b, rounded by adding 2^(SHIFT−1) and shifting right arithmetically by
SHIFT, then saturated to P_W bits, two cycles after its inputs.

pkd_sincos has the parameter OUT_W and the ports clk, phase (16 bits) and
cos_out, sin_out (signed, OUT_W bits), two cycles after phase.

pkd_cordic has the parameter IN_W and the ports clk, aresetn, in_valid, in_re,
in_im (signed, IN_W bits), out_valid, out_phase (16 bits) and out_mag (IN_W + 1
bits, unsigned). Its chapter gives the latency.

pkd_recip has the parameters IN_W and OUT_W and the ports clk, in_value and
out_recip. Its chapter gives the format and the latency.

pkd_seq_div has the parameters NUM_W and DEN_W and the ports clk, aresetn,
start, numer, denom (unsigned), busy, done (one-cycle pulse) and quot (NUM_W
bits, unsigned), with quot = floor(numer / denom). It takes NUM_W + 2 cycles
and a new start while busy is ignored.

Acquisition functions
=====================

The timing loop, frequency acquisition with its alias check, equalizer
adaptation and the acquisition sequencer are built in this release. Their
rules are given in the chapters of timing recovery, frequency recovery, the
alias check and equalizer adaptation, and in the chapter below. In MANUAL each
follows its own register controls (TIM_LOOP, FREQ_CTRL, EQ_CTRL), and until
SEQ_CTRL.ENABLE is set the output is enabled by frame lock.

Acquisition sequencer
=====================

The acquisition sequencer in pkd_ctrl takes the receiver from the release of
aresetn to an enabled output. It runs while SEQ_CTRL.ENABLE is 1 and
broadcasts its state on seq_state, which every unit reads to choose what it
adapts. While ENABLE is 0 the sequencer is in MANUAL. ENABLE resets to 0 in
this release.

States
------

The states and the functions that run in each are listed below. Equalizer
adaptation stays radius-directed from RDE until LOCKED.

======  ========  ==================================================================
Code    State     Active
======  ========  ==================================================================
0       SETTLE    DC, I/Q and AGC loops, timing loop, frame sync held in hunt
1       CMA       CMA adaptation, convergence measure, frame sync held in hunt
2       RDE       radius-directed adaptation, frame hunt
3       FRAME     X/Y alignment, confirmation on pilots, coarse and refined frequency
4       FINE      fine frequency, alias check, Kalman smoother and EM, output held
5       LOCKED    decision-directed and pilot LMS, output enabled
7       MANUAL    every unit follows its own register controls
======  ========  ==================================================================

In MANUAL nothing adapts or loops unless its register says so, the sequencer
sends no request, and seq_out_enable equals frame lock (sync_state = 2), so
the output behaves as it does without a sequencer.

Conditions
----------

The transitions use the conditions below. Each is evaluated in every cycle
from the inputs of that cycle.

* The front end has settled when tim_lock and agc_settled are both high in
  a cycle in which seq_restart is low. In the cycle of a seq_restart pulse
  tim_lock still shows the lock of the timing loop that the pulse clears, so
  after a restart SETTLE waits until the cleared loop has locked again.
  agc_settled says that the AGC error of every component has stayed within
  a quarter of the target power for 128 updates (chapter Input
  conditioning, section AGC settling and loop gears). It reaches the
  sequencer when the beat of that update reaches the equalizer input, so
  CMA adapts only on beats conditioned at a settled gain. Without it, a
  timing lock gained while the AGC still overdrives the input would start
  CMA on clipped samples, from which CMA may not converge.
* A training is found when sync_state is not 0, or when sync_state is 0 and
  sync_xy_offset is not 0. The second case is an offset event of frame sync,
  which stays in hunt until the second row is shifted.
* Frame sync falls to hunt when sync_state is 0 and was not 0 in the previous
  cycle. A loss of frame in lock, a failed confirmation and a clear of
  SYNC_CTRL.ENABLE all do so.
* FREQ_DONE is set by a freq_acq_done pulse. It is cleared in every cycle in
  which sync_state is 0 and freq_acq_done is low, on every restart, in MANUAL
  and by aresetn.
* An alias verdict is an alias_valid pulse. It says true lock when alias_false
  is 0 and false lock when alias_false is 1. The alias check runs in FINE only,
  so no verdict arrives in LOCKED.
* CMA has converged when eq_converged is high in a cycle that is neither
  the cycle of a seq_restart or seq_eq_restart pulse nor the cycle after
  it. pkd_eq_adapt raises eq_converged after EQ_CONV.HOLD measurement blocks
  in a row with a mean CMA cost at or below EQ_CONV.THRESHOLD, or once a
  smoothed mean of the blocks has made no new low for EQ_CONV.SETTLE blocks
  and lies at or below EQ_CONV.CEILING (chapter Equalizer adaptation,
  section Convergence measure), and it is low in every mode other than CMA. A restart pulse clears the measure two cycles later,
  so in those two cycles eq_converged may still show the measure of the taps
  that the pulse discards.

Transitions
-----------

The transitions are listed below. A transition takes effect at the end of the
cycle in which its condition holds, so the new state shows on seq_state in the
next cycle, together with seq_restart and the sequencer's interrupt events.

==========================  ==================================================  ========  =====================================
From                        Condition                                           To        Actions
==========================  ==================================================  ========  =====================================
MANUAL                      ENABLE = 1                                          SETTLE
SETTLE                      tim_lock = 1 and agc_settled = 1                    CMA
CMA                         CMA has converged                                   RDE
RDE                         a training is found                                 FRAME     row shift on an offset event
FRAME                       sync_state = 2, FREQ_DONE = 1, no shift waiting     FINE      alias fixes set to 0
FINE                        alias verdict of true lock, no alias_step pulse     LOCKED    SEQ_LOCKED
FINE                        alias verdict of false lock, fixes below LIMIT      FINE      alias fix
FRAME, FINE, LOCKED         frame sync falls to hunt                            RDE       LOCK_LOSS when leaving LOCKED
CMA, RDE                    the timer reaches the timeout                       CMA       seq_eq_restart, SEQ_TIMEOUT
SETTLE, FRAME, FINE         the timer reaches the timeout                       SETTLE    seq_restart, SEQ_TIMEOUT
FINE                        alias verdict of false lock, fixes not below LIMIT  SETTLE    seq_restart, SEQ_TIMEOUT
any                         SEQ_CTRL.RESTART written with ENABLE = 1            SETTLE    seq_restart
any but MANUAL              ENABLE = 0                                          MANUAL
==========================  ==================================================  ========  =====================================

When more than one condition holds in a cycle, the first that applies in the
order below is taken, and the others have no effect.

1. ENABLE = 0.
2. A write of SEQ_CTRL.RESTART.
3. Frame sync falls to hunt, in FRAME, FINE or LOCKED.
4. An alias verdict, in FINE.
5. The progress conditions of the table.
6. A timeout.

A restart is counted in ACQ_RESTART_COUNT, and LOCK_LOSS is set by every
transition out of LOCKED. Loss of frame keeps the taps, because the
equalizer had converged. A restart pulses seq_restart, which returns the taps
to the centre spike, the frequency NCO to FREQ_STEP and clears the loops,
and SETTLE holds frame sync in hunt, so acquisition after a restart passes
through the same states and conditions as acquisition from reset.

A timeout in CMA or RDE is a CMA restart. It pulses seq_eq_restart instead
of seq_restart, which returns the taps to the centre spike and clears the
adaptation as seq_restart does, and keeps the timing loop and the frequency
NCO as they are, because they do not depend on the taps. Frame sync is held
in hunt in CMA as always. The timer starts again from zero in CMA. A CMA
restart counts in ACQ_RESTART_COUNT and sets SEQ_TIMEOUT like any other
timeout.

Frame sync hold
---------------

In SETTLE and CMA pkd_ctrl drives sync_enable low, whatever SYNC_CTRL.ENABLE
holds, and in every other state sync_enable follows SYNC_CTRL.ENABLE. Frame
sync therefore takes no event and shows sync_xy_offset = 0 until the taps
have converged: a training can pass the peak threshold on outputs that still
mix the polarizations, and a lock or an X/Y offset found on such outputs
would not hold for the taps that CMA goes on to form. Only the convergence
measure ends CMA, and the first training is found in RDE, on the converged
taps. With seq_state changing in cycle c, sync_enable changes in cycle c and
frame sync is in hunt from cycle c + 1 (chapter Frame sync).

A lock or confirmation that frame sync holds when SETTLE is entered, by a
restart or by setting ENABLE from MANUAL, ends there. Leaving lock this way
pulses sync_lof and counts as a loss of frame, as a clear of
SYNC_CTRL.ENABLE does. In MANUAL sync_enable follows SYNC_CTRL.ENABLE alone.

QPSK has a single ring, so RDE forms the same errors as CMA. It passes
through the same states, and RDE then continues CMA at the RDE step.
RESTART and ENABLE are registered, so with the first access cycle of the
write to SEQ_CTRL in cycle a, seq_state shows the new state in cycle a + 2.

Timers
------

Every state from SETTLE to FINE has a timer that counts the symbols of the
beats at the output of pkd_mimo_eq, one for each lane set in eq_lane_valid
while eq_valid is high. The timer counts the beats from the first cycle of
the state and is cleared when the state changes, on every restart and when
an alias fix repeats FINE. It counts in units of 256 symbols and saturates
at 65,535 units, which SEQ_STATUS.TIMER shows. In LOCKED the timer counts
without a timeout, and in MANUAL it stays at zero.

The state times out when the timer reaches its timeout, that is when the
symbols counted reach 256 times the timeout. Let the beat that brings the
count there leave the equalizer in cycle c. Then seq_state shows SETTLE and
seq_restart is high in cycle c + 3, or CMA and seq_eq_restart for a timeout
in CMA or RDE, unless a condition of higher order acts first. A timeout of 0 never expires. The timeouts of SETTLE, CMA, RDE and
FINE are programmed in SEQ_TIMEOUT_SETTLE, SEQ_TIMEOUT_CMA, SEQ_TIMEOUT_RDE
and SEQ_TIMEOUT_FINE. The FRAME timeout is ceil(L / 128) + 16 units, where
L = M·P of the active bank. The first part lasts at least two superframes,
which covers an X/Y shift, the next training and the confirmation on its
pilots. The 16 units (4,096 symbols) cover the latency of the training
estimate, which is counted in cycles and reaches about 2,600 symbols at
LANES = 16.

Acquisition must reach LOCKED within 100,000 symbols of the release of
aresetn. The states share that time as listed below, which leaves room for
one CMA restart. The timeouts are failure limits and lie above these times.

==========================  ====================================================
States                      Symbols
==========================  ====================================================
SETTLE, CMA and RDE         40,000
RDE to the first training   up to one superframe, L
FRAME                       the confirmation and the next training, up to 2·L
FINE                        one alias average, 256 skipped and 256 averaged
                            rows with FREQ_CTRL at reset (2,048 at LANES = 4,
                            8,192 at LANES = 16)
==========================  ====================================================

X/Y alignment
-------------

When FRAME is entered on an offset event, the sequencer requests a shift of
the second equalizer row by sync_xy_offset symbols, as taken in the cycle of
the event. pkd_ctrl accepts the request in the first cycle in which no
earlier tap bank request is within its 12-cycle busy time and no access to
TAP_DATA or TAP_CTRL is performed, so the register window keeps its own wait
states. row_shift is registered, so it is high for one cycle in the cycle
after the acceptance, with row_shift_symbols set to the offset. When FRAME is
entered with the tap bank idle, the request is accepted in the first cycle of
FRAME and row_shift is high in the second.
SEQ_STATUS.SHIFT_WAIT is high while the request waits, and FRAME is not left
for FINE until the shift has been passed. A waiting shift is dropped when
the state changes. FRAME sends at most one shift, and frame sync then finds
the training again at the next superframe.

Alias correction
----------------

An alias fix moves the NCO by one alias in the direction that the alias check
reports and repeats FINE. The fix sends one alias_step pulse in cycle v + 1,
where v is the cycle of the verdict, with alias_step_down equal to alias_down
of cycle v. alias_step_down holds its value from cycle v + 1 until the next
fix. At a false lock one alias too high the check reports down, and one alias
too low it reports up, so each fix moves toward the true frequency. A false
alarm at the true frequency moves the NCO one alias away, and the verdict that
follows reports the way back.

An average that shows a clean constellation neither at the NCO's alias nor at
a neighbour gives no verdict (chapter Alias check, section Average and
verdict). FINE then goes on with the next average and its timer keeps
counting. When the taps have not separated the polarizations no verdict
comes, and the FINE timeout restarts acquisition with the taps at the centre
spike.

Each fix sets ALIAS_FIX, counts once in ALIAS_FIX_COUNT and clears the FINE
timer. SEQ_STATUS.ALIAS_FIXES shows the number of fixes made, and a verdict of
false lock when that number is SEQ_ALIAS.LIMIT or more restarts acquisition as
a timeout does. ALIAS_FIXES is cleared when FINE is entered from FRAME, on a
restart and in MANUAL. A verdict in the cycle of an alias_step pulse is
ignored, and so are verdicts in other states.

Output enable
-------------

seq_out_enable is high in LOCKED and low in every other state except MANUAL,
where it equals frame lock. The output stage starts a superframe only at a
superframe start that reaches it while seq_out_enable is high, so the output
begins at the first such superframe start after LOCKED is entered. When
seq_out_enable falls, the superframe being sent is cut as on a loss of frame.

Resets
------

aresetn returns the state to SETTLE when ENABLE is 1 and to MANUAL when it is
0, and clears the timers, FREQ_DONE, a waiting shift, the alias fixes and
the pulses still to be sent. presetn clears ENABLE, so the state becomes
MANUAL, and the timeouts and SEQ_ALIAS take their reset values. Neither reset
pulses seq_restart, sets an interrupt or counts.

Product configuration and accuracy
==================================

The product runs at LANES = 16 and acquires from reset with the sequencer on,
the equalizer adapting from the centre spike and the Kalman gains following
the block's own N0 estimate. The reset values of SEQ_CTRL and MON_CTRL leave
the sequencer and the N0 feedback off in this release, so software must set
them. Software must also write EQ_DD with TRACK_SHIFT = 8 and SETTLE = 0 in
place of the reset values 6 and 1. At LANES = 16 about half the DD terms are
pilot terms and the delay of the store and EM spans several DD blocks, and
with the larger settling step and velocity gain of reset the loop gives a
higher BER after lock. The acquiring twin of section Reference model was run
from reset at the points of section Accuracy targets with both settings. At
the 11 points where it locks, its BER after lock is 1.10 to 1.48 times that
of the perfectly equalized twin with EQ_DD written and 1.19 to 2.06 times
with EQ_DD at reset, and the written value is lower at every point.
TRACK_SHIFT = 6 with SETTLE = 0 gave 1.13 and 1.57 at 64-QAM 14 dB and at
QPSK, against 1.10 and 1.44.

Product configuration
---------------------

After presetn, software writes the registers below in the order given and
leaves every other register at its reset value. TIM_STEP, FREQ_STEP, the
taps and the loop controls are therefore those of reset, and N0_DEFAULT
applies until the first N0 estimate arrives. The signal monitors count rows
only while the output is enabled, so the first estimate is formed from the
pilots of LOCKED and describes the signal that the output carries (chapter
Demapper and output stage, section Signal monitors).

=====  ===============================  ================================================
Step   Register                         Value
=====  ===============================  ================================================
1      CFG_FRAME, CFG_MODE, CFG_PN_VAR  frame settings of the link, σ² of its lasers
2      COMMIT                           1, with the input idle
3      MON_CTRL                         N0_FEEDBACK = 1, AVG_LOG2 = 8 (0x108)
4      EQ_DD                            REF_SCALE = 12, TRACK_SHIFT = 8, SETTLE = 0 (0x80C)
5      SEQ_CTRL                         ENABLE = 1
=====  ===============================  ================================================

Reference model
---------------

Accuracy is measured against a double-precision model of the same algorithm
(the acquiring twin), which takes the 8-bit input samples that the block
accepted. It runs every step of the receive algorithm from reset with the
settings of the table above: input conditioning, the timing loop with its
cubic interpolator and gearbox, the equalizer with CMA, RDE, DD and pilot
LMS in blocks and the singularity detector, frame sync, the training
estimate, the fine loop, the alias check and its step, the Kalman smoother,
prior and EM, the moving average, the signal monitor with N0 feedback and
the sequencer. Its arithmetic is that of real numbers, without the widths,
roundings and saturations of the units. Every feedback path keeps the delay
that the unit chapters give in cycles, counted as one beat per cycle, so the
loops have the dynamics of the block. The twin takes N0 from its own
estimate, formed by the estimator of the signal monitors over the rows that
arrive in LOCKED, and switches at the first superframe start 8,192 symbols
after the window's last pilot.

A second reference, the perfectly equalized twin, takes the same data,
phase noise and noise without rotation, offsets or symbol-rate error, at
the programmed timing step and with the centre spike, and N0 of the
channel. The BER against it is the penalty of acquisition and adaptation,
and is reported without a limit.

Accuracy targets
----------------

The targets apply at LANES = 16 in the product configuration, over the
superframes that the block delivers after it enters LOCKED, each paired with
the twin's superframe that decodes to the same channel superframe.

* The BER is at most 1.10 times that of the acquiring twin, and the GMI lies
  within 0.05 bit per symbol of it.
* The 95 % interval of the BER ratio, paired by superframe, has a half-width
  of at most 0.10, and at least 20 superframes are compared.

Each point draws its own polarization rotation, sampling phase, carrier
offset (uniform within ±500 MHz) and symbol-rate offset (uniform within
±100 ppm). The points are listed below, with P = 32, M = 32, K = 2, two EM
iterations over four candidates and a moving average of 7. At the points of
the other formats the twin's BER must lie from 1e-3 to 5e-2.

==========  ================  ==========================
Format      SNR               Δν·Ts
==========  ================  ==========================
64-QAM      12, 14 and 16 dB  1e-5, 5e-5 and 1e-4
QPSK        8 dB              1e-4
16-QAM      14 dB             1e-4
256-QAM     24 dB             1e-5
==========  ================  ==========================

Synthesis and layout
====================

Timing targets
--------------

The block is built in ASAP7 with the RVT cells and the 64x256 SRAM macro. It
must meet the clock at the slow corner (WC) in synthesis and after routing, and
hold at both corners after routing. The targets are listed below, with times
in ps.

==================================  ========  ====================================
Quantity                            Value     Applies to
==================================  ========  ====================================
Clock period                        3,000     clk
Setup uncertainty                   60        every register and port path
Hold uncertainty                    20        every register and port path
Input delay, maximum and minimum    600, 50   every input but clk
Output delay, maximum and minimum   600, 50   every output
Output load                         2.0 fF    every output
==================================  ========  ====================================

Each input is driven by a BUFx2 cell. The resets are timed like any other
input from floorplan on. Synthesis cuts them from timing because it leaves
their nets unbuffered, and the tree that layout builds for them is timed in
full. Apart from that, the clock is never relaxed and no path is excepted to
meet a target.

Blocks
------

The product at LANES = 16 is synthesized and timed unit by unit, with each
unit's ports on the budgets above. Arrays over 4,096 bits become SRAM macros
(section RAM wrapper). Every unit and the two top-level blocks, pkd_alias_check
and the regressor delay pkd_eq_reg_delay, are laid out alone, at the sizes
in the table below. A block of more than 40,000 cells may be laid out at a
reduced size or unit by unit.

==========================  ======================  ==========================
Block                       Synthesized and timed   Laid out
==========================  ======================  ==========================
pkd_mimo_eq, pkd_em         LANES = 16              LANES = 4
Every other unit            LANES = 16              LANES = 16 and LANES = 4
pkd_alias_check             LANES = 16              LANES = 16 and LANES = 4
pkd_eq_reg_delay            one size                one size
Whole instance (pkd_rx)     LANES = 4               LANES = 4, unit by unit
==========================  ======================  ==========================

pkd_mimo_eq and pkd_em hold 1.6 and 2.6 million cells at LANES = 16, more than
one layout run can place and route in the memory of the build machine. The
whole instance at LANES = 4 is laid out as its units and top-level blocks at
LANES = 4. The pkd_rx module adds only the s_axis_tready register and the
wires between them, which are not laid out. Every laid-out block must meet
the sign-off rules below.

* Setup and hold slack are not negative at WC and BC after routing.
* Every net is routed, and the router reports no DRC violation.
* The routed netlist is proved equivalent to the RTL.
* The LANES = 4 netlist, simulated from unknown values without timing, leaves
  reset with s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, pready,
  pslverr and irq known, and passes the 64-QAM end-to-end test with every LLR
  equal to the model.

Floorplan
---------

Every block is laid out with the settings below.

==================================  ========================================
Setting                             Value
==================================  ========================================
Core utilization                    45 %
Aspect ratio                        1
Core margin                         2 µm
Placement density                   0.60
Halo around macros                  2 µm
Hold repair margin                  10 ps
Corners                             WC (SS), BC (FF)
==================================  ========================================

Utilization is reported as the area of logic cells and macros over the core
area, with fill, decap and tap cells left out.

Units
=====

.. include:: units/pkd_input_cond.rst
.. include:: units/pkd_timing_rec.rst
.. include:: units/pkd_mimo_eq.rst
.. include:: units/pkd_eq_adapt.rst
.. include:: units/pkd_frame_sync.rst
.. include:: units/pkd_freq_rec.rst
.. include:: units/pkd_alias_check.rst
.. include:: units/pkd_kalman.rst
.. include:: units/pkd_sym_store.rst
.. include:: units/pkd_em.rst
.. include:: units/pkd_phase_out.rst
.. include:: units/pkd_demap.rst
.. include:: units/pkd_ctrl.rst
.. include:: units/pkd_ram_sp.rst
.. include:: units/pkd_cmul.rst
.. include:: units/pkd_sincos.rst
.. include:: units/pkd_cordic.rst
.. include:: units/pkd_recip.rst
.. include:: units/pkd_seq_div.rst
