==========================
pkd_rx Interface Datasheet
==========================

.. sectnum::

Ports
=====

pkd_rx has one clock, two synchronous active-low resets, an input stream, an
output stream, an APB4 slave and an interrupt. Its ports are listed below for
the parameter LANES, which is 16 in the product and 4 in the reduced build.

==================  ===  ==========  ===================================================
Port                Dir  Width       Meaning
==================  ===  ==========  ===================================================
clk                 in   1           clock, 333.33 MHz
aresetn             in   1           datapath and stream reset
presetn             in   1           register reset
s_axis_tdata        in   64·LANES    input samples
s_axis_tvalid       in   1           input valid
s_axis_tready       out  1           high whenever aresetn is high, one cycle after release
m_axis_tdata        out  80·LANES    LLRs
m_axis_tuser        out  40          markers
m_axis_tlast        out  1           last beat of a superframe
m_axis_tvalid       out  1           output valid
m_axis_tready       in   1           FEC ready
psel                in   1           APB select
penable             in   1           APB enable
pwrite              in   1           APB write
paddr               in   12          APB byte address
pwdata              in   32          APB write data
pstrb               in   4           APB byte strobes
pprot               in   3           APB protection, ignored
prdata              out  32          APB read data
pready              out  1           APB ready
pslverr             out  1           APB error
irq                 out  1           interrupt, level, active high
==================  ===  ==========  ===================================================

Input stream
============

The input stream cannot be stalled. s_axis_tready is low while aresetn is low
and in the first cycle after its release, and high otherwise. A beat carries
2·LANES samples of each polarization. Sample j of polarization p (0 for X, 1
for Y) is at bit offset (p·2·LANES + j)·16, with I in the low byte and Q in the
high byte, both two's complement. Sample 0 is the earliest. A cycle with
s_axis_tvalid low carries no samples and leaves a gap in nothing, so the source
must send the samples of one subcarrier back to back.

Output stream
=============

Each output beat is one row of LANES consecutive symbols, and symbol s of the
stream is in lane s mod LANES. The LLR of label bit k of the symbol in lane l of
polarization p is at bit offset ((p·LANES + l)·8 + k)·5. Slots past the
format's 2m bits are zero, and so are lanes whose lane_valid bit is low. An LLR
is positive when the bit is more likely 0. A pilot lane holds the LLRs of its
derotated pilot symbol, demapped in the beat's format like a data symbol.

The tuser fields are listed below. tuser and tlast read as zero while tvalid
is low.

==============  ======  =====================================================
Field           Bits    Meaning
==============  ======  =====================================================
lane_valid      15:0    lanes holding a symbol
pilot           31:16   lanes holding a pilot symbol
sf_start        32      the superframe's first payload symbol is in this beat
sf_lane         36:33   lane of that symbol
format          38:37   format of the beat's symbols
discard         39      the superframe was discarded and is void
==============  ======  =====================================================

Training symbols are not sent, so the first beat of a superframe carries the
symbols after the training. tlast marks the last beat of every superframe.

When m_axis_tready stays low too long, the block discards superframes and
keeps lock. Every discarded superframe is flagged by one beat with tlast and
discard set and all other fields and tdata zero except format. The beat either
ends the beats already sent of a cut superframe or stands alone in place of a
superframe of which nothing was sent. The specification gives the rules in its
chapter Demapper and output stage, section Cut superframes.

Registers
=========

Access
------

The registers sit on the APB4 slave and are reset by presetn. Every register
is 32 bits wide at a word-aligned byte offset, and bits not listed read as
zero. A transfer has one wait state, so it takes a setup cycle and two access
cycles, with pready low in the first access cycle and high in the second. Only
the tap window (section Tap window) adds wait states. A write
takes effect at the clock edge that ends the first access cycle, and a read
returns the value held in the first access cycle. pprot is ignored, and so is
pstrb on reads. pready is low while presetn is low.

The access types used in the map are listed below.

======  ======================================================================
Type    Behaviour
======  ======================================================================
RW      read and write
RO      read only, a write gives PSLVERR and changes nothing
WO      write only, a write of 1 to a bit starts its action, reads return 0
W1C     read, and a write of 1 to a bit clears it
======  ======================================================================

Register map
------------

The registers are listed below by byte offset.

======  ====================  ======  ==============================================
Offset  Name                  Type    Contents
======  ====================  ======  ==============================================
0x000   BUILD                 RO      build parameters
0x004   ID                    RO      block identifier and release
0x010   CFG_FRAME             RW      programmed pilot spacing and superframe length
0x014   CFG_MODE              RW      programmed format, K, EM, moving average, taps
0x018   CFG_PN_VAR            RW      programmed phase-noise variance
0x01C   COMMIT                WO      commit request
0x020   COMMIT_STATUS         RO      commit progress and active epoch
0x024   COMMIT_ERROR          RO      reasons of the last refused commit
0x030   ACTIVE_FRAME          RO      active bank, layout of CFG_FRAME
0x034   ACTIVE_MODE           RO      active bank, layout of CFG_MODE
0x038   ACTIVE_PN_VAR         RO      active bank, layout of CFG_PN_VAR
0x03C   ACTIVE_RECIP_P        RO      active bank, reciprocal of P
0x040   COND_CTRL             RW      input conditioning controls
0x044   TIM_STEP              RW      timing NCO step
0x048   SYNC_CTRL             RW      frame sync controls
0x04C   SYNC_THRESHOLD        RW      frame sync peak threshold
0x050   FREQ_STEP             RW      frequency NCO step
0x054   N0_DEFAULT            RW      noise density before the first estimate
0x060   SYNC_STATUS           RO      frame sync state
0x070   TAP_INDEX             RW      tap window index
0x074   TAP_DATA              RW      tap window data
0x078   TAP_CTRL              WO      tap bank requests
0x080   IRQ_ENABLE            RW      interrupt enables
0x084   IRQ_STATUS            W1C     interrupt status
0x090   LOF_COUNT             RO      loss-of-frame events
0x094   DISCARD_COUNT         RO      discarded superframes
0x098   COMMIT_ACCEPT_COUNT   RO      accepted commits
0x09C   COMMIT_REFUSE_COUNT   RO      refused commits
0x0A0   COUNTER_CLEAR         WO      counter clears
0x0A4   STORE_LOSS_COUNT      RO      rows lost by the lookahead store
0x0A8   SF_SENT_COUNT         RO      superframes sent complete
0x0AC   ACQ_RESTART_COUNT     RO      acquisition restarts
0x0B0   SING_RESTART_COUNT    RO      singularity restarts
0x0B4   ALIAS_FIX_COUNT       RO      alias corrections
0x0B8   PILOT_SLIP_COUNT      RO      pilot quadrant slips
0x0BC   COUNTER_SNAPSHOT      RW      counter snapshot control
0x0C0   SEQ_CTRL              RW      sequencer control
0x0C4   SEQ_STATUS            RO      sequencer state
0x0C8   SEQ_TIMEOUT_SETTLE    RW      SETTLE timeout
0x0CC   SEQ_TIMEOUT_CMA       RW      CMA timeout
0x0D0   SEQ_TIMEOUT_RDE       RW      RDE timeout
0x0D4   SEQ_TIMEOUT_FINE      RW      FINE timeout
0x0D8   SEQ_TIMEOUT_FRAME     RO      FRAME timeout derived from L
0x0DC   SEQ_ALIAS             RW      alias search limit
0x0E0   TIM_LOOP              RW      timing loop enable and gains
0x0E4   TIM_STATUS            RO      timing loop lock and integrator
0x0F0   FREQ_CTRL             RW      frequency acquisition controls
0x0F4   FREQ_LOOP             RW      fine loop gains
0x0F8   FREQ_STATUS           RO      NCO step and acquisition state
0x0FC   ALIAS_STATUS          RO      last alias check verdict
0x100   EQ_CTRL               RW      equalizer adaptation mode and freeze
0x104   EQ_STEP               RW      adaptation step shifts
0x108   EQ_BLOCK              RW      adaptation block length
0x10C   EQ_SING               RW      singularity detector controls
0x110   EQ_STATUS             RO      adaptation mode, last detection, updates
0x114   EQ_CONV               RW      convergence measure controls
0x118   EQ_CONV_STATUS        RO      convergence measure state
0x11C   EQ_DD                 RW      DD reference scale and tap tracking
0x120   MON_CTRL              RW      monitor window and N0 feedback
0x124   MON_SNR               RO      pilot SNR of both polarizations
0x128   MON_EVM_PILOT         RO      pilot EVM of both polarizations
0x12C   MON_EVM_DATA          RO      data EVM of both polarizations
0x130   N0_ESTIMATE           RO      last N0 estimate
0x134   MON_STATUS            RO      completed monitor windows
======  ====================  ======  ==============================================

Build
-----

BUILD gives the sizes that the commit check uses, as in the table below.

======  ================  ======  =======================================================
Bits    Field             Reset   Meaning
======  ================  ======  =======================================================
4:0     LANES             build   lanes per beat, 16 or 4
12:8    MIN_SYMBOLS       build   fewest symbols in a beat S, 14 at 16 lanes, 3 at 4 lanes
23:16   STORE_BEATS       128     rows held by the lookahead store
======  ================  ======  =======================================================

ID identifies the block and its release, as in the table below. Software reads
it before it relies on any other register.

======  ================  ======  =======================================================
Bits    Field             Reset   Meaning
======  ================  ======  =======================================================
7:0     MINOR             0x00    minor release number
15:8    MAJOR             0x01    major release number
31:16   BLOCK             0x504B  block identifier
======  ================  ======  =======================================================

Programmed settings
-------------------

CFG_FRAME, CFG_MODE and CFG_PN_VAR hold the next set of settings. Writing them
changes nothing in the datapath until a commit accepts them. A field can hold
any value that fits, and the commit check refuses values outside the ranges of
the specification. The fields are listed below.

==========  ======  =========  =======  ======================================================
Register    Bits    Field      Reset    Meaning
==========  ======  =========  =======  ======================================================
CFG_FRAME   8:0     P          32       pilot spacing in symbols, 16 to 256
CFG_FRAME   27:16   M          64       blocks per superframe, L = M·P from 1,024 to 32,768
CFG_MODE    1:0     FORMAT     2        0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
CFG_MODE    6:4     K          2        pilots each side, 1 to 4
CFG_MODE    9:8     EM_ITER    2        EM iterations, 0 to 3
CFG_MODE    13:12   EM_CAND    1        EM candidate set, 0 for 1 point, 1 for 4, 2 for 9
CFG_MODE    20:16   MA_LEN     7        moving-average length, 1 to 31
CFG_MODE    27:24   EQ_TAPS    15       equalizer taps, 3 to 15, odd
CFG_PN_VAR  23:0    PN_VAR     2698608  σ² = 2π·Δν·Ts, LSB 2^-32 rad², reset for Δν·Ts = 1e-4
==========  ======  =========  =======  ======================================================

Commit
------

A write of 1 to COMMIT bit 0 requests a commit. The request takes a copy of
CFG_FRAME, CFG_MODE and CFG_PN_VAR in the cycle of the write, so later writes
to them do not change it. The request waits while any of the conditions below
holds, and COMMIT_STATUS.HELD is set meanwhile:

* an earlier commit is still waiting for its epoch flip,
* frame sync is in lock and the output stage has not yet reported a beat of
  the active epoch (out_epoch differs from the active epoch),
* the gain engine is busy,
* aresetn is low or was released less than eight cycles before.

The second condition also holds after frame sync locks, until the first row of
the lock reaches the output stage. The specification gives the timing and the
bound of this hold in its section Commit and epochs.

The check then runs on the copy. It refuses the set if any rule of the table
below fails, and every failed rule sets its bit in COMMIT_ERROR. Here P_old and
K_old are the fields of the active bank, S is BUILD.MIN_SYMBOLS and
STORE_BEATS is BUILD.STORE_BEATS.

======  ==============  ====================================================================
Bit     Name            Refused when
======  ==============  ====================================================================
0       P_RANGE         P < 16 or P > 256
1       K_RANGE         K < 1 or K > 4
2       EM_CAND         EM_CAND = 3
3       MA_LEN          MA_LEN = 0
4       EQ_TAPS         EQ_TAPS < 3 or EQ_TAPS even
5       L_RANGE         M·P < 1,024 or M·P > 32,768
6       L_SHORT         M·P < 64 + P
7       CAPACITY        ceil((X + 31) / S) + 44 > STORE_BEATS, X = max(K·P, P_old + (K_old − 1)·P)
======  ==============  ====================================================================

The capacity rule refuses X > 1,145 at 16 lanes and X > 221 at 4 lanes. A
refused set leaves both banks, the epoch and the last accepted set unchanged,
sets IRQ_STATUS.COMMIT_REFUSED and increments COMMIT_REFUSE_COUNT. An
accepted set clears COMMIT_ERROR, is written with RECIP_P = round(2^21 / P)
into the free bank and into the last accepted set, and increments
COMMIT_ACCEPT_COUNT. pkd_ctrl then pulses commit_start for that bank and raises
commit_pending until frame sync flips the epoch, which sets
IRQ_STATUS.EPOCH_FLIP. An accepted set that finds the gain engine busy at the
end of its check waits until it is idle.

Let the write to COMMIT have its first access cycle in cycle a. When no hold
applies, an accepted set shows in its bank, commit_start and commit_pending
from cycle a + 29, and a refused set shows in COMMIT_ERROR from cycle a + 29.
PENDING falls in cycle a + 29 for a refused set. The counters and IRQ_STATUS
follow one cycle later.

The fields of COMMIT_STATUS are listed below.

======  ==============  ======  ==================================================================
Bits    Field           Reset   Meaning
======  ==============  ======  ==================================================================
0       PENDING         0       a commit is held, being checked or waiting for its epoch flip
1       HELD            0       a requested commit waits for one of the hold conditions to clear
2       FLIP_WAIT       0       an accepted commit waits for its epoch flip (commit_pending)
4       ACTIVE_EPOCH    0       bank in use by units before frame sync
5       GAINS_BUSY      0       the gain engine is working
======  ==============  ======  ==================================================================

ACTIVE_FRAME, ACTIVE_MODE and ACTIVE_PN_VAR show the bank selected by
ACTIVE_EPOCH in the layouts of the programmed registers. ACTIVE_RECIP_P holds
its RECIP_P in bits 17:0 (65,536 after reset for P = 32).

Live controls
-------------

The live controls take effect in the cycle after the write and are not
banked. Their fields are listed below.

===============  ======  ==============  ========  =====================================
Register         Bits    Field           Reset     Meaning
===============  ======  ==============  ========  =====================================
COND_CTRL        2:0     ENABLE          7         DC, I/Q and AGC loop enables (bit 0 DC)
COND_CTRL        7:4     DC_SHIFT        8         DC loop gain shift at gear 0
COND_CTRL        11:8    IQ_SHIFT        8         I/Q loop gain shift at gear 0
COND_CTRL        15:12   AGC_SHIFT       6         AGC loop gain shift at gear 0
COND_CTRL        25:16   AGC_TARGET      91        target RMS per component
TIM_STEP         23:0    STEP            0x444444  nominal timing NCO step, U2.22, 16/15
SYNC_CTRL        0       ENABLE          1         frame sync enable, overridden by the sequencer in SETTLE and CMA
SYNC_CTRL        12:8    CONFIRM         8         grid points used for confirmation
SYNC_CTRL        19:16   MISS_LIMIT      3         missed peaks before loss of frame
SYNC_THRESHOLD   15:0    THRESHOLD       16384     normalized peak threshold
FREQ_STEP        15:0    STEP            0         frequency NCO step, signed
N0_DEFAULT       23:0    N0              10436     N0 before the first estimate
===============  ======  ==============  ========  =====================================

Signal monitors
---------------

The demapper measures the error power of the derotated pilots against their
known symbols and of the data symbols against their hard decisions, over
windows of 2^A pilots. MON_SNR and N0_ESTIMATE take the signal power from the
correlation of the pilots with their known symbols, so the AGC level does not
bias them. Each completed window updates every reading below in
one cycle, and the readings hold until the next window completes. The
specification gives the sums and the instant of the update in its chapter
Demapper and output stage, section Signal monitors. The fields are listed
below.

==============  ======  ============  =======  ==========================================
Register        Bits    Field         Reset    Meaning
==============  ======  ============  =======  ==========================================
MON_CTRL        3:0     AVG_LOG2      8        A, 2^A pilots a window, 6 to 12
MON_CTRL        8       N0_FEEDBACK   0        the smoother uses the N0 estimate
MON_SNR         15:0    X             0        X pilot power over its noise power, U10.6
MON_SNR         31:16   Y             0        the same for Y
MON_EVM_PILOT   15:0    X             0        pilot error power of X over Es, U0.16
MON_EVM_PILOT   31:16   Y             0        the same for Y
MON_EVM_DATA    15:0    X             0        data error power of X over Es, U0.16
MON_EVM_DATA    31:16   Y             0        the same for Y
N0_ESTIMATE     23:0    N0            0        N0 of both polarizations, units of N0_DEFAULT
N0_ESTIMATE     31      VALID         0        a window has completed since aresetn
MON_STATUS      15:0    COUNT         0        completed windows, wraps
==============  ======  ============  =======  ==========================================

An AVG_LOG2 below 6 acts as 6 and one above 12 as 12. MON_CTRL takes effect
in the cycle after the write, and a window samples A at its first pilot.
Software turns the readings into dB as listed below, with v the field value.

==============  ==================================
Reading         dB
==============  ==================================
MON_SNR         10·log10(v / 64)
MON_EVM_PILOT   10·log10(v / 65536)
MON_EVM_DATA    10·log10(v / 65536)
N0_ESTIMATE     SNR = 10·log10(262144 / v)
==============  ==================================

An EVM in percent is 100·sqrt(v / 65536). MON_SNR saturates at 65,535
(30.1 dB) and an EVM field at 65,535 (an error power of Es). The readings are
cleared by aresetn and kept through presetn, and COUNT shows when a new set
has arrived. The monitors count only the rows that arrive while the output
is enabled, in LOCKED or, with the sequencer off, in frame lock, and a window
in progress is dropped whenever the output is disabled, so no reading mixes
pilots taken before carrier recovery with those after it. With N0_FEEDBACK
set, the Kalman smoother takes N0 from
N0_ESTIMATE once VALID is set, and N0_DEFAULT applies before that and
whenever N0_FEEDBACK is clear. A new N0 takes effect at a superframe start
fixed by the stream, which the specification gives in its chapter Kalman
smoother, section Gain slots and epochs.

Frame sync status
-----------------

SYNC_STATUS shows the frame sync outputs, as in the table below. It reads as
zero while aresetn is low.

======  ==============  ======  ==================================================
Bits    Field           Reset   Meaning
======  ==============  ======  ==================================================
1:0     STATE           0       0 hunt, 1 confirm, 2 lock
5:4     HYPOTHESIS      0       bit 4 swap, bit 5 conjugation
11:8    XY_OFFSET       0       signed Y peak lag behind X, symbols
18:16   LOCK_GEN        0       current lock generation
======  ==============  ======  ==================================================

Frequency recovery
------------------

FREQ_CTRL and FREQ_LOOP are live controls of frequency recovery and the
alias check. Their fields are listed below. The ACQUIRE, LOOP and ALIAS bits
act only while the sequencer state is MANUAL, which it always is in this
release.

===========  ======  ===============  ======  ==============================================
Register     Bits    Field            Reset   Meaning
===========  ======  ===============  ======  ==============================================
FREQ_CTRL    0       ACQUIRE          0       apply a training estimate in each new lock
FREQ_CTRL    1       LOOP             0       run the fine loop
FREQ_CTRL    2       ALIAS            0       run the alias check
FREQ_CTRL    4       STEP_ALIAS       0       write 1 to step the NCO by one alias, reads 0
FREQ_CTRL    5       STEP_DOWN        0       direction of STEP_ALIAS, 1 for −1/(P·Ts)
FREQ_CTRL    11:8    ALIAS_LENGTH     8       log2 of the rows per alias average
FREQ_CTRL    15:12   ALIAS_THRESHOLD  2       verdict margin in sixteenths
FREQ_LOOP    3:0     KP               0       proportional gain 2^-KP, 0 turns it off
FREQ_LOOP    11:8    KI               6       integral gain 2^-KI, 0 turns it off
===========  ======  ===============  ======  ==============================================

A write of 1 to STEP_ALIAS pulses alias_step in the next cycle with
alias_step_down taken from the STEP_DOWN bit of the same write. The NCO step
moves by one alias, 2^24/P in step units, at the clock edge after that.

The NCO is held in reset by aresetn. While aresetn is low, a FREQ_CTRL write
with STEP_ALIAS set is refused with PSLVERR and changes no field of FREQ_CTRL.
A write with STEP_ALIAS clear completes normally and sets the other fields,
which frequency recovery uses from the release of aresetn.

FREQ_STATUS and ALIAS_STATUS show the state of frequency recovery and the
alias check, as in the table below. Both read as zero while aresetn is low,
and their counts are reset by aresetn.

=============  ======  ===============  ======  ==============================================
Register       Bits    Field            Reset   Meaning
=============  ======  ===============  ======  ==============================================
FREQ_STATUS    23:0    STEP             0       NCO step, signed, 2^-8 phase units per symbol
FREQ_STATUS    24      ACQ_PENDING      0       a training estimate is pending
FREQ_STATUS    25      LOOP_ACTIVE      0       the fine loop runs
FREQ_STATUS    31:28   ACQ_COUNT        0       training estimates applied, modulo 16
ALIAS_STATUS   0       FALSE            0       the last verdict said false lock
ALIAS_STATUS   1       DOWN             0       the last verdict said step down
ALIAS_STATUS   15:8    COUNT            0       verdicts made, modulo 256
ALIAS_STATUS   31:16   METRIC           0       mean fourth-power metric of the last verdict
=============  ======  ===============  ======  ==============================================

STEP counts 2^-24 of a turn per symbol, so an offset of Δf gives
STEP = Δf·Ts·2^24 (1,677,722 at +500 MHz and 5.0 GBd). The frequency
recovery chapter of the specification gives the arithmetic.

Tap window
----------

The equalizer taps are reached through an index and a data register, and the
tap bank requests through TAP_CTRL. Their fields are listed below. The index
selects tap k of the filter from input i to output o, with i and o 0 for X
and 1 for Y.

=========  ======  ==============  ======  ==============================================
Register   Bits    Field           Reset   Meaning
=========  ======  ==============  ======  ==============================================
TAP_INDEX  3:0     TAP             0       tap k, 0 to 14
TAP_INDEX  4       INPUT           0       input i
TAP_INDEX  5       OUTPUT          0       output o
TAP_DATA   15:0    I               bank    real part, S1.14
TAP_DATA   31:16   Q               bank    imaginary part, S1.14
TAP_CTRL   0       BANK_RESET      0       return the tap bank to its reset state
TAP_CTRL   1       ROW_RELOAD      0       reload the second row from the first
TAP_CTRL   2       ROW_SHIFT       0       shift the second row by SHIFT_SYMBOLS
TAP_CTRL   11:8    SHIFT_SYMBOLS   0       signed shift in symbols
=========  ======  ==============  ======  ==============================================

A write to TAP_INDEX with TAP = 15 gives PSLVERR and leaves the index
unchanged. TAP_INDEX drives tap_addr. A write to TAP_DATA passes pwdata to the
tap bank as one tap_write, and a read returns tap_rdata. A write to TAP_CTRL
passes one request to the tap bank as a one-cycle pulse. When more than one
bit is set, only the first in the order BANK_RESET, ROW_RELOAD, ROW_SHIFT is
passed, and a write with none of them set passes nothing. TAP_DATA has no
storage of its own, so after aresetn it reads the centre-spike state of the
tap bank.

The tap bank takes up to ten cycles to apply a request. An access to TAP_DATA
or TAP_CTRL is therefore given further wait states until at least 12 cycles
have passed since the previous request reached the tap bank, and it is then
performed on the changed bank.

aresetn holds the tap bank in reset. While aresetn is low, a read or write of
TAP_DATA and every write to TAP_CTRL are refused with PSLVERR, without
further wait states, and change nothing. TAP_INDEX and reads of TAP_CTRL are
not affected. aresetn ends the busy time of an earlier request.
An access to TAP_DATA or TAP_CTRL whose first access cycle is the first cycle
after the release of aresetn is given one further wait state, because the
read register of the tap bank still holds its reset value in that cycle. It
is then performed on the reset bank, and a read returns the centre-spike
state.

Equalizer adaptation
--------------------

The adaptation registers are live controls, read by the datapath in the cycle
after the write. Their fields are listed below. The specification's chapter
Equalizer adaptation gives their arithmetic.

=========  ======  ==============  ======  ==============================================
Register   Bits    Field           Reset   Meaning
=========  ======  ==============  ======  ==============================================
EQ_CTRL    1:0     MODE            0       0 follow the sequencer, 1 CMA, 2 RDE, 3 DD
EQ_CTRL    4       FREEZE          0       stop adaptation, the bank keeps its taps
EQ_STEP    4:0     CMA_SHIFT       4       update shift in CMA
EQ_STEP    12:8    RDE_SHIFT       5       update shift in RDE
EQ_STEP    20:16   DD_SHIFT        8       update shift in DD
EQ_STEP    25:24   PILOT_GAIN      2       pilot errors weighted by 2^PILOT_GAIN in DD
EQ_BLOCK   9:0     LENGTH          15      terms per block, minus one
EQ_SING    0       ENABLE          1       correlation rule of the singularity detector
EQ_SING    1       TRAINING        1       training rule of the singularity detector
EQ_SING    7:4     LOG_TERMS       8       log2 of the terms per statistic block, 4 to 10
EQ_SING    15:8    THRESHOLD       128     squared correlation threshold, units of 1/256
EQ_STATUS  1:0     MODE            0       0 FROZEN, 1 CMA, 2 RDE, 3 DD
EQ_STATUS  11:8    LAG             0       signed lag of the last detection, symbols
EQ_STATUS  12      RULE            0       the last detection came from the training rule
EQ_STATUS  31:16   UPDATES         0       updates applied, modulo 2^16
EQ_DD      5:0     REF_SCALE       12      DD reference scale 1 + REF_SCALE/512
EQ_DD      12:8    TRACK_SHIFT     6       tap velocity gain 2^−TRACK_SHIFT, 0 for none
EQ_DD      23:16   SETTLE          1       DD blocks at DD_SHIFT − 2 after a clear, units of 16
=========  ======  ==============  ======  ==============================================

The convergence measure that moves the sequencer from CMA to RDE is set and
observed through the registers below. EQ_CONV is a live control like the
other adaptation registers. CMA has converged when HOLD blocks in a row pass
THRESHOLD, or when the smoothed mean of the blocks has made no new low for
SETTLE blocks and lies at or below CEILING. The second rule ends CMA at the
low end of the 64-QAM SNR window, where the mean of a separated output lies
near THRESHOLD, once CMA has stopped improving the taps. The specification
gives both rules in its chapter Equalizer adaptation, section Convergence
measure.

==============  ======  ==========  ======  ==============================================
Register        Bits    Field       Reset   Meaning
==============  ======  ==========  ======  ==============================================
EQ_CONV         3:0     LOG_TERMS   7       log2 of the cost terms per block, 4 to 10
EQ_CONV         15:8    THRESHOLD   84      highest mean CMA cost of a passing block
EQ_CONV         19:16   HOLD        4       passing blocks in a row for convergence, 0 acts as 1
EQ_CONV         22:20   SETTLE      4       blocks without a new low of the smoothed mean, 0 acts as 1
EQ_CONV         31:24   CEILING     94      highest smoothed mean at which the measure may settle
EQ_CONV_STATUS  15:0    MEAN        0       mean CMA cost of the last block
EQ_CONV_STATUS  19:16   RUN         0       passing blocks in a row, saturating at 15
EQ_CONV_STATUS  20      CONVERGED   0       eq_converged: the run has reached HOLD, or the measure has settled
EQ_CONV_STATUS  23:21   STALL       0       blocks since the last new low of the smoothed mean, saturating at 7
EQ_CONV_STATUS  31:24   AVG         0       integer part of the smoothed mean, saturating at 255
==============  ======  ==========  ======  ==============================================

With MODE = 0 the mode follows the sequencer state, and the bank is frozen in
SETTLE and in MANUAL. MANUAL is the state after aresetn in this release, so
the taps keep the values written through the tap window until software sets a
mode. ENABLE on its own does not start the detector, which runs only in CMA
and RDE. EQ_STATUS and EQ_CONV_STATUS read as zero while aresetn is low. REF_SCALE acts on the
DD error of each row that leaves phase output after the write, and
TRACK_SHIFT and SETTLE on each DD block that completes after it.

Each detection pulses sing_restart to the interrupt and counter logic.

Interrupts
----------

IRQ_STATUS records events, and IRQ_ENABLE selects those that drive irq. irq is
high in the cycle after a status bit and its enable are both set, and stays
high until the bit is cleared or disabled. A status bit is set by its event
whatever the enable, in the cycle after the event. The bits of both registers
are listed below, and bits 31:11 read as zero.

======  ==================  ======  =====================================================
Bit     Name                Reset   Event
======  ==================  ======  =====================================================
0       COMMIT_REFUSED      0       the commit check refused a set
1       EPOCH_FLIP          0       frame sync flipped the settings epoch
2       LOSS_OF_FRAME       0       frame sync declared loss of frame
3       SF_DISCARD          0       the output stage wrote a discard beat
4       SINGULARITY         0       equalizer adaptation reloaded the second row (sing_restart)
5       SEQ_LOCKED          0       the sequencer entered LOCKED
6       SEQ_TIMEOUT         0       a sequencer timeout restarted acquisition
7       STORE_LOSS          0       the lookahead store lost a row
8       LOCK_LOSS           0       the sequencer left LOCKED
9       COMMIT_ACCEPTED     0       the commit check accepted a set
10      ALIAS_FIX           0       the sequencer stepped the NCO to correct an alias
======  ==================  ======  =====================================================

STORE_LOSS reports an error. The lookahead store loses no row in legal
operation, and the specification gives what counts as a lost row in its
chapter Lookahead store, section Losses. The symbols of a lost row are
missing from the output stream.

The events of bits 5, 6, 8 and 10 are those of the acquisition sequencer, and
the specification gives them in its chapter Acquisition sequencer. LOCK_LOSS
is set whenever the sequencer leaves LOCKED, which includes a clear of
SEQ_CTRL.ENABLE and a write of SEQ_CTRL.RESTART in LOCKED, but not a reset.
A restart or a timeout that returns the sequencer to SETTLE while frame sync
is locked also sets LOF, because frame sync is held in hunt in SETTLE.

Counters
--------

The counters are 32 bits and saturate at 0xFFFFFFFF. Each counts the events
listed below, and a write of 1 to a bit of COUNTER_CLEAR clears the counter of
that bit.

======================  =============  ===================================================
Counter                 Clear bit      Counts
======================  =============  ===================================================
LOF_COUNT               0              sync_lof pulses
DISCARD_COUNT           1              sf_discard pulses
COMMIT_ACCEPT_COUNT     2              accepted commits
COMMIT_REFUSE_COUNT     3              refused commits
STORE_LOSS_COUNT        4              rows lost by the lookahead store
SF_SENT_COUNT           5              superframes that left the output complete (sf_sent)
ACQ_RESTART_COUNT       6              restarts (seq_restart and seq_eq_restart pulses)
SING_RESTART_COUNT      7              singularity restarts (sing_restart pulses)
ALIAS_FIX_COUNT         8              alias corrections of the sequencer
PILOT_SLIP_COUNT        9              pilot quadrant slips of both polarizations
======================  =============  ===================================================

A counter adds one in every cycle with its event. STORE_LOSS_COUNT adds the
number of rows lost in a cycle and PILOT_SLIP_COUNT the number of bits set in
pilot_slip, so both can add two in one cycle, and both saturate in the same
way. pilot_slip comes from the rows that the signal monitors count, so pilot
slips are counted only while the output is enabled. A cleared counter is loaded with the count of its own event in the cycle
of the clear, so no event is lost. An alias correction counts once, whatever
the number of alias_step pulses it sends.

COUNTER_SNAPSHOT gives software a consistent set of counts. Its fields are
listed below.

======  ======  ======  ====  ===========================================================
Bits    Field   Reset   Type  Meaning
======  ======  ======  ====  ===========================================================
0       HOLD    0       RW    counter reads return the snapshot instead of the live count
1       CLEAR   0       WO    clear every counter in the cycle of the snapshot
======  ======  ======  ====  ===========================================================

A write with HOLD = 1 takes a snapshot of all ten counters in the cycle of the
write, including a write made while HOLD is already 1. A snapshot holds each
counter's value before the events of that cycle. While HOLD is 1, a read of
any counter returns its snapshot, and the live counters keep counting. A write
with CLEAR = 1 clears every counter in the same way as COUNTER_CLEAR, so a
write of 3 reads and clears the whole set in one cycle without losing an
event. A write with HOLD = 0 returns the reads to the live counts.

Acquisition sequencer
---------------------

The sequencer is controlled and observed through the registers below. Its
states, transitions and timers are given in the specification, chapter
Acquisition sequencer. Timeouts are counted in units of 256 symbols, and a
timeout of 0 disables the timeout of its state.

===================  ======  ============  ========  ======================================================
Register             Bits    Field         Reset     Meaning
===================  ======  ============  ========  ======================================================
SEQ_CTRL             0       ENABLE        0         run the sequencer, MANUAL when 0
SEQ_CTRL             1       RESTART       0         write 1 to restart acquisition from SETTLE, reads 0
SEQ_STATUS           2:0     STATE         7         0 SETTLE, 1 CMA, 2 RDE, 3 FRAME, 4 FINE, 5 LOCKED, 7 MANUAL
SEQ_STATUS           4       FREQ_DONE     0         frequency acquired since frame sync left hunt
SEQ_STATUS           5       SHIFT_WAIT    0         an X/Y row shift waits for the tap bank
SEQ_STATUS           6       AGC_SETTLED   0         AGC settled, needed with the timing lock to leave SETTLE
SEQ_STATUS           11:8    ALIAS_FIXES   0         alias corrections since FINE was entered from FRAME
SEQ_STATUS           14:12   COND_GEAR     0         conditioning loop gear, 0 settle, 1 to 5 track
SEQ_STATUS           31:16   TIMER         0         units of 256 symbols counted in the current state
SEQ_TIMEOUT_SETTLE   15:0    TIMEOUT       40        SETTLE timeout (10,240 symbols)
SEQ_TIMEOUT_CMA      15:0    TIMEOUT       192       CMA timeout (49,152 symbols)
SEQ_TIMEOUT_RDE      15:0    TIMEOUT       160       RDE timeout (40,960 symbols)
SEQ_TIMEOUT_FINE     15:0    TIMEOUT       96        FINE timeout (24,576 symbols)
SEQ_TIMEOUT_FRAME    9:0     TIMEOUT       32        ceil(L / 128) + 16 of the active bank
SEQ_ALIAS            3:0     LIMIT         4         alias corrections allowed before a restart
===================  ======  ============  ========  ======================================================

ENABLE resets to 0 in this release, so the sequencer is in MANUAL after
presetn and the output is enabled by frame lock alone. RESTART acts only when
ENABLE is 1 after the write. The sequencer is held in reset by aresetn, so a
SEQ_CTRL write with both ENABLE and RESTART set is refused with PSLVERR while
aresetn is low and changes nothing. Any other SEQ_CTRL write completes
normally, and with ENABLE set the release of aresetn starts acquisition from
SETTLE. A restart returns the taps to the centre spike and the frequency NCO
to FREQ_STEP, clears the loops and passes through every state from SETTLE
as acquisition from reset does: SETTLE waits for the cleared timing loop to
lock again, CMA adapts the reset taps until the convergence measure is met,
and frame sync is held in hunt through SETTLE and CMA, so a frame lock held
at the restart ends as a loss of frame (LOF) and the first training is found
in RDE. A timeout in CMA or RDE returns the taps to the
centre spike and repeats CMA, and one in another state restarts acquisition
from SETTLE. AGC_SETTLED and COND_GEAR come from input conditioning and
are shown in MANUAL too. At gear g the DC, I/Q and AGC loops step 2^g times
finer than COND_CTRL sets. The RDE timeout includes the wait for a training,
so it must cover one superframe L beyond the adaptation time, and its reset value does
so for every legal L. The FINE timeout must cover one alias average, which
is 512 rows with the reset FREQ_CTRL (256 skipped and 256 averaged), so
8,192 symbols at LANES = 16. SEQ_TIMEOUT_FRAME follows the
active bank two cycles after it changes, so it changes with an epoch flip,
and it reads 32 with the reset settings.

Timing loop
-----------

TIM_LOOP holds the controls of the Gardner timing loop, and TIM_STATUS shows
its state. Their fields are listed below. The gains take effect in the cycle
after the write. In MANUAL the loop runs only while ENABLE is set, and with
the sequencer enabled it runs from SETTLE on, whatever ENABLE.

==========  ======  ==========  ======  ==================================================
Register    Bits    Field       Reset   Meaning
==========  ======  ==========  ======  ==================================================
TIM_LOOP    0       ENABLE      0       run the loop in MANUAL
TIM_LOOP    12:8    KP_SHIFT    1       proportional gain 2^-KP_SHIFT, after 1/LANES
TIM_LOOP    20:16   KI_SHIFT    13      integral gain 2^-KI_SHIFT
TIM_STATUS  0       LOCK        0       timing lock indicator, tim_lock
TIM_STATUS  31:16   INTEGRAL    0       integrator in step LSBs, signed
==========  ======  ==========  ======  ==================================================

INTEGRAL is the loop's estimate of the true step less TIM_STEP, so
TIM_STEP + INTEGRAL is the step that matches the symbol rate of the input,
for example 0x444444 − 447 at +100 ppm. It reads as zero while the loop does
not run. TIM_STATUS reads as zero while aresetn is low.

Errors
------

PSLVERR is high, with pready, on the transfers below. Such a transfer changes
no register and starts no action.

* A transfer to an offset that is not in the register map.
* A transfer whose paddr is not a multiple of 4.
* A write with pstrb other than 4'b1111.
* A write to an RO register.
* A write to TAP_INDEX with TAP = 15.
* A transfer whose target is held in reset by aresetn, when aresetn is low in
  the cycle before pready rises. These transfers are a read or write of
  TAP_DATA, a write to TAP_CTRL, a FREQ_CTRL write with STEP_ALIAS set and a
  SEQ_CTRL write with ENABLE and RESTART both set.

Reads of WO registers complete without error.

Ordering and collisions
=======================

The table below gives the outcome wherever two requests meet on one register
or resource in one cycle.

=====================================================  =========================================================================
Case                                                   Outcome
=====================================================  =========================================================================
W1C write to a bit in the cycle its event sets it      the bit stays set, so the event is not lost
IRQ_ENABLE write in the cycle a status bit sets        irq follows both new values one cycle later
Commit request while another commit is pending         the new request is held until the older epoch flip and the other conditions clear
Commit request while a request is already held         the new copy replaces the held one, which is never checked or counted
Write to CFG registers while a commit is held          no effect on the held commit, which uses its own copy
Counter read in the cycle its event arrives            the read returns the value before the increment
Counter clear in the cycle its event arrives           the counter takes the event's count, so the event is not lost
Counter at 0xFFFFFFFF when its event arrives           the counter stays at 0xFFFFFFFF
epoch_flip in the cycle an accepted commit writes      cannot occur, a commit is written only while no flip is awaited
Tap window access while the tap bank is being changed  wait states until 12 cycles after the previous request, then the changed bank
TAP_DATA write while adaptation runs                   an update due in the same cycle is applied first, the tap takes the written value, and later updates move on from it
TAP_DATA read while adaptation runs                    the tap as the bank holds it, including every update shown by the cycle of the read
TAP_CTRL request while adaptation runs                 BANK_RESET empties the accumulators, ROW_RELOAD and ROW_SHIFT replace the second row after an update due in the same cycle
EQ_CTRL write that changes the mode                    the accumulators empty, and no update of the old mode is applied after the next cycle
Output tready low in the cycle a superframe is cut     the cut beat takes the kept FIFO entry and waits there, so it is never lost
FREQ_STEP change, alias step and NCO update at once    the first of freq_step change, training estimate, alias step and loop update wins, and the others are lost
Counter snapshot in the cycle an event arrives         the snapshot holds the value before the event, and the live counter takes it
Snapshot with CLEAR in the cycle an event arrives      the snapshot holds the value before the event, and the counter restarts from the event's count
COUNTER_CLEAR while COUNTER_SNAPSHOT.HOLD is 1         the live counter is cleared, and reads keep returning the snapshot
SEQ_CTRL.RESTART in the cycle a timeout falls due      one restart, counted once, and SEQ_TIMEOUT is not set
SEQ_CTRL.ENABLE cleared in mid-acquisition             MANUAL from the second cycle after the write, without seq_restart, dropping a waiting row shift
Loss of frame in the cycle another transition is due   the sequencer goes to RDE, and a timeout of that cycle is not reported
Timeout in CMA or RDE                                  CMA again from the centre spike, with seq_eq_restart, while the timing loop and the NCO keep their state and frame sync is held in hunt
A training passing the threshold in CMA                no event, because frame sync is held in hunt; only the convergence measure ends CMA
SEQ_CTRL.ENABLE set while frame sync is locked         SETTLE holds frame sync in hunt, so the lock ends with LOF and the taps are kept
Sequencer row shift and a TAP_DATA or TAP_CTRL access  the access is performed first, and the shift waits until the tap bank is free
Alias verdict in the cycle of an alias_step pulse      the verdict is ignored
=====================================================  =========================================================================

The rules for resets are these. A transfer whose setup phase falls in the
first cycle after presetn is released completes normally with one wait
state. The registers are in the presetn domain, so transfers complete
normally while aresetn is low, except those that would pass a request to
logic held in reset by aresetn. These are refused with PSLVERR and change
nothing, as listed in section Errors. A transfer whose first access cycle is
the first cycle after aresetn is released completes normally, with one more
wait state for TAP_DATA and TAP_CTRL (section Tap window). A request accepted
before aresetn falls is cleared by the reset together with the state it was
sent to change. A commit requested
while aresetn is low is held, and it is checked after the bank 0 commit that
the release of aresetn implies, once the gain engine is idle. An aresetn
during a check abandons the check, and the request is checked again after the
release. presetn cancels a
held commit, a commit being checked and the wait for an epoch flip
(commit_pending falls), and it resets the last accepted set to the reset
values of the programmed registers. A cancelled check also stops the
reciprocal division of its P, so the next accepted set carries
RECIP_P = round(2^21 / P) of its own P. The datapath keeps both banks and the
epoch through presetn. aresetn clears commit_pending and loads both banks
from the last accepted set, so a commit that was accepted but not yet flipped
takes effect through aresetn.

aresetn returns the sequencer to SETTLE when SEQ_CTRL.ENABLE is 1 and to
MANUAL when it is 0, and acquisition starts after the release. presetn clears
ENABLE, so the sequencer goes to MANUAL, and the timeouts and SEQ_ALIAS take
their reset values. Neither reset pulses seq_restart or sets an interrupt.

Rows of a cut superframe that are already in the output FIFO are sent before
the cut beat, and its later rows are dropped. Frame sync flips the epoch only
in a cycle in which commit_pending is high, and pkd_ctrl changes the active
epoch on every epoch_flip.
