Control
-------

pkd_ctrl holds the register file of the block, the two settings banks, the
commit that fills them and the acquisition sequencer. pkd_ctrl_regs is the
APB4 slave. It decodes every access and holds the settings, the live controls
and the tap window itself. The other registers are placed in blocks of their
own below it, each of which decodes its own words and drives zero on reads
outside them: pkd_ctrl_counters (counters and snapshot), pkd_ctrl_irq,
pkd_ctrl_timing (timing loop), pkd_ctrl_freq (frequency recovery and alias
check), pkd_ctrl_adapt (equalizer adaptation), pkd_ctrl_monitor (signal
monitors) and pkd_ctrl_seq_fields (sequencer settings and status).
pkd_ctrl_commit holds a requested set, checks it, computes its reciprocal of
P, writes it into the free bank and tracks the settings epoch. pkd_ctrl_seq
is the sequencer of chapter Acquisition sequencer. The register map and the
outcome of every collision are given in the pkd_rx Interface Datasheet,
sections Registers and Ordering and collisions, and are not repeated here.

Register file
~~~~~~~~~~~~~

An access is performed in the first access cycle (psel and penable high and
pready low) unless the tap window is busy. Decode, the write and the capture
of the read value all happen in that cycle, and pready, prdata and pslverr are
registered, so they are seen in the next cycle. prdata is zero whenever pready
is low, and pready, prdata and pslverr are forced low while presetn is low.

The live controls are driven straight from their registers, except
sync_enable, which is low while the sequencer is in SETTLE or CMA
(specification, chapter Acquisition sequencer, section Frame sync hold). Their meaning is
given in the chapters of the units that use them, as listed below.

==================  ===========================  ===============================
Output              Register field               Unit
==================  ===========================  ===============================
cond_enable         COND_CTRL.ENABLE             input conditioning
cond_dc_shift       COND_CTRL.DC_SHIFT           input conditioning
cond_iq_shift       COND_CTRL.IQ_SHIFT           input conditioning
cond_agc_shift      COND_CTRL.AGC_SHIFT          input conditioning
cond_agc_target     COND_CTRL.AGC_TARGET         input conditioning
tim_step            TIM_STEP.STEP                timing recovery
sync_enable         SYNC_CTRL.ENABLE, low in     frame sync
                    SETTLE and CMA
sync_threshold      SYNC_THRESHOLD.THRESHOLD     frame sync
sync_confirm        SYNC_CTRL.CONFIRM            frame sync
sync_miss_limit     SYNC_CTRL.MISS_LIMIT         frame sync
freq_step           FREQ_STEP.STEP               frequency recovery
freq_acquire        FREQ_CTRL.ACQUIRE            frequency recovery
freq_loop           FREQ_CTRL.LOOP               frequency recovery
freq_alias          FREQ_CTRL.ALIAS              frequency recovery
freq_kp             FREQ_LOOP.KP                 frequency recovery
freq_ki             FREQ_LOOP.KI                 frequency recovery
alias_length        FREQ_CTRL.ALIAS_LENGTH       alias check
alias_threshold     FREQ_CTRL.ALIAS_THRESHOLD    alias check
n0_default          N0_DEFAULT.N0                Kalman smoother
==================  ===========================  ===============================

A write of 1 to FREQ_CTRL.STEP_ALIAS pulses alias_step in the next cycle,
with alias_step_down registered from STEP_DOWN of the same write. FREQ_STATUS
shows nco_step, freq_acq_pending and freq_loop_active with a count of
freq_acq_done pulses, and ALIAS_STATUS latches alias_false, alias_down and
alias_metric at each alias_valid and counts them. Both counts are reset by
aresetn.

tap_addr is {2'b00, TAP_INDEX}. A write to TAP_DATA registers pwdata as
tap_wdata and pulses tap_write in the next cycle. A write to TAP_CTRL pulses
one of bank_reset, row_reload and row_shift in the next cycle and registers
SHIFT_SYMBOLS as row_shift_symbols. Every such request loads a busy counter
with 12, which counts down once per cycle. An access to TAP_DATA or TAP_CTRL
is not performed while the counter is nonzero, which covers the ten cycles
that the tap bank needs for a row reload.

IRQ_STATUS takes its events in the cycle they arrive, and a W1C write cannot
clear an event of the same cycle. irq is registered from the status and enable
registers. Each counter adds the count of its event in the cycle, 0 or 1, or
0 to 2 for STORE_LOSS_COUNT and PILOT_SLIP_COUNT, saturates at 2^32 − 1, and
is loaded with that count when it is cleared. A write to COUNTER_SNAPSHOT with
HOLD set copies the ten counter registers into a snapshot register at the
same edge as the counters take the events of that cycle, so the snapshot
holds the values before them. The counter reads select the snapshot while
HOLD is set. CLEAR of COUNTER_SNAPSHOT drives all ten clear bits.

The sequencer's events reach pkd_ctrl_regs as registered one-cycle pulses
(seq_restart, seq_eq_restart, and the SEQ_LOCKED, SEQ_TIMEOUT, LOCK_LOSS and ALIAS_FIX events)
and are counted and recorded like the other events. SEQ_CTRL.ENABLE is a
register of pkd_ctrl_seq_fields, and a write of RESTART with ENABLE is
registered as a one-cycle restart request, so both reach the sequencer in the
cycle after the write.

The sequencer's row shift request is passed to the tap bank in a cycle in
which aresetn is high, the busy counter is zero and no access to TAP_DATA or
TAP_CTRL is performed. It then pulses row_shift with its own shift, loads the busy
counter with 12 and is acknowledged to the sequencer in the same cycle.

Sequencer
~~~~~~~~~

pkd_ctrl_seq holds the state register, the symbol timer, the FRAME timeout,
FREQ_DONE, the row shift request and the alias fixes, each with a _next value
formed in one combinational block and registered at every edge.

The timer is three registers. The first holds the lane count of the beat at
the equalizer output in the previous cycle, formed by a tree of additions. The
second is an 8-bit prescaler of symbols, and the third counts its carries,
saturating at 65,535. All three are cleared at the edge at which the state
changes or an alias fix repeats FINE, which drops the lane count of the beat
of that cycle. The beats counted are therefore those from the first cycle of
the new state. The timeout compare of the current state's limit against the
unit count feeds the next-state logic directly.

The FRAME timeout is computed in two stages from the active bank, L = M·P
in the first and ceil(L / 128) + 16 in the second. These two registers follow the
bank without a reset of their own, because the banks are driven while aresetn
is low.

A timeout in CMA or RDE sets the next state to CMA and registers
seq_eq_restart in place of seq_restart, and it clears the timer like a change
of state. pkd_ctrl passes both restart pulses to ACQ_RESTART_COUNT.

The restart pulses are registered, so the cleared timing loop and
convergence measure show only after them. The SETTLE exit is therefore
masked in the cycle of seq_restart, and the CMA exit in the cycle of either
pulse and in the next, through one register that delays the pulses by a
cycle. seq_sync_hold is a decode of the state register, high in SETTLE and
CMA, and masks SYNC_CTRL.ENABLE on its way to frame sync.

An alias fix registers alias_step for one cycle and alias_step_down from
alias_down of the verdict, so the step reaches frequency recovery in the
cycle after the verdict.

Commit check
~~~~~~~~~~~~

A write of 1 to COMMIT bit 0 is registered as commit_write. In the next cycle
the request flag is set and the request copy takes the programmed fields,
replacing any copy that is still held. The flag stays set until the check of
that copy ends, and a write that arrives during a check sets it again for
another check. The commit sequence runs through the states below.

=============  ==================================================================
State          Action
=============  ==================================================================
IDLE           waits for a request that no hold condition stops, then takes the
               copy into the check register
MULTIPLY       forms K·P, P_old + (K_old − 1)·P and M·P, and starts the divider
DIVIDE         waits for the divider's done pulse
APPLY          refuses the set, or writes it once the gain engine is idle
=============  ==================================================================

The hold conditions are commit_pending, sync_state = 2 with out_epoch not
equal to the active epoch, gains_busy, and fewer than eight cycles since the
release of aresetn. P_old and K_old are read from the active bank. When K_old
is 0, which no accepted set can hold, K_old − 1 is taken as 0.

The products are exact. K·P is at most 7·511 and fits 12 bits, P_old +
(K_old − 1)·P is at most 511 + 6·511 and fits 12 bits, and M·P is at most
4,095·511 and fits 21 bits. The check compares them with the limits of the
table below, where X_MAX = (STORE_BEATS − 44)·S − 31. Because ceil(a / S) ≤ n
holds exactly when a ≤ n·S, the rule max(K·P, P_old + (K_old − 1)·P) ≤ X_MAX
equals the capacity rule of the specification without a divide.

==========  ============  ============
Build       S             X_MAX
==========  ============  ============
LANES = 16  14            1,145
LANES = 4   3             221
==========  ============  ============

Note that at LANES = 16 no set that passes the range rules exceeds X_MAX,
because K·P and the transition are both at most 1,024. The capacity rule
refuses sets only in the reduced build.

RECIP_P is the quotient of pkd_seq_div with NUM_W = 22 and DEN_W = 9, numer =
2^21 + floor(P / 2) and denom = P. The quotient equals round(2^21 / P) for
every P from 16 to 256, since 2^21 / P never lies exactly halfway between two
integers in that range, and it fits 18 bits (131,072 at P = 16). A P outside
the range still runs the divider, and its quotient is discarded with the
refused set.

Banks and epoch
~~~~~~~~~~~~~~~

An accepted set goes into the bank that the active epoch does not select, and
into the last accepted set. In the same clock edge commit_start is set for one
cycle with commit_bank naming that bank, and commit_pending is set.
epoch_flip toggles active_epoch and clears commit_pending. A bank is written
only while commit_pending is low, so neither the active bank nor a bank
waiting for its flip ever changes.

The timing of a commit without hold is fixed. With the first access cycle of
the write to COMMIT in cycle a, the bank, commit_start and commit_pending
change in cycle a + 29, of which the divider takes 24 cycles. A refused set
updates COMMIT_ERROR in the same cycle, and the counters and IRQ_STATUS change
one cycle later.

Resets
~~~~~~

The registers of pkd_ctrl are reset by the domains listed below.

========================================  ===========================================
State                                     Reset by
========================================  ===========================================
register file, request copy and flag      presetn
tap window busy counter                   presetn, and held at 1 while aresetn is low
last accepted set                         presetn, to the programmed reset values
commit sequence, divider, commit_pending  presetn or aresetn
banks, active_epoch, commit_start         aresetn
sequencer state, timer and requests       presetn or aresetn
========================================  ===========================================

While aresetn is low both banks load the last accepted set, or the reset
values of the programmed registers when presetn is low in the same cycle.
The release of aresetn acts as a commit of bank 0 without a commit_start
pulse, because the Kalman smoother computes bank 0 by itself after its own
reset. The divider is reset with the commit sequence by either reset, so a
reset in the middle of a check abandons the division too, and the next check
always finds the divider idle. After an aresetn the request stays held,
because its flag is reset only by presetn, and the check runs again after
the release.

While aresetn is low, pkd_ctrl_regs refuses the transfers that would pass a
request to a unit held in reset: a read or write of TAP_DATA, a write to
TAP_CTRL, a FREQ_CTRL write with STEP_ALIAS set and a SEQ_CTRL write with
ENABLE and RESTART set. The refusal is decided in the first access cycle,
like the other errors. The tap window busy counter is held at 1 while aresetn
is low, so a tap window access in the first cycle after the release waits
one cycle for the read register of the tap bank.
