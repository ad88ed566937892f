Frequency recovery
------------------

pkd_freq_rec removes the carrier frequency offset from both polarizations
with one NCO and measures the phase of every pilot for the Kalman smoother.
The NCO step starts at the live control freq_step. A training estimate
(coarse and refined) replaces it once frame lock is confirmed, a fine loop on
the pilot phases then tracks it, and an alias step moves it by one pilot
alias on request. Section Alias check gives the check that requests the
alias step.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity, and wrap(a) is a taken modulo 2^16 and read as signed.
Phases are 16-bit values taken modulo 2^16.

NCO step
~~~~~~~~

The NCO step f is a 24-bit two's complement value in units of 2^-8 phase
units per symbol, so f = 256 is one phase unit per symbol and the range is
±2^15 phase units per symbol. The eight fraction bits give a resolution of
about 0.3 kHz at 5.0 GBd, so a step error of one LSB moves the phase by one
phase unit over 256 symbols, the largest P.

The step register is written by the sources below. When several meet in one
cycle, the first in the table wins and the others are lost.

===================================  =======================================
Event                                New step
===================================  =======================================
aresetn low or seq_restart high      freq_step·2^8
freq_step differs from its value in  freq_step·2^8
the cycle before
training estimate complete           f + E (section Training estimate)
alias_step high                      f − A when alias_step_down is 1, else
                                     f + A
fine-loop update                     f + U (section Fine loop)
===================================  =======================================

A is CFG_RECIP_P·8 of the bank of the epoch of the last pilot at pilot_valid
(bank 0 after aresetn), which is 2^24/P rounded, one alias 1/(P·Ts) in step
units. Every write of the step, whatever its source, counts as a step change
in the rules below. The write takes effect at the clock edge that ends the
cycle of its event.

A step written only by freq_step keeps the behaviour of earlier releases,
because its fraction bits are 0.

NCO
~~~

The NCO keeps the phase Φ_b of the head symbol of beat b in 24 bits, with 8
fraction bits. It starts at 0 after aresetn and advances by
Φ_b+1 = (Φ_b + n_b·f_b) mod 2^24, where n_b is the number of valid lanes of
beat b and f_b the value of the step register in the cycle before the beat is
at s_valid. The lane in position i of the beat (i = (l − head) mod LANES for
lane l) has the phase Φ_b + i·f_b. Every beat at s_valid advances the NCO,
whether or not it is tagged, so the phase of a symbol does not depend on
frame lock.

Each lane is derotated by the angle θ = ((−(Φ_b + i·f_b)) mod 2^24) >> 8,
the 16 high bits of minus its phase.

Derotation
~~~~~~~~~~

Every lane of both polarizations is multiplied by e^(jθ) at its own angle θ.
pkd_sincos with OUT_W = 16 turns θ into c = cos θ and s = sin θ, each with
amplitude 32767 as its own chapter gives them. pkd_cmul with A_W = 12,
B_W = 16, P_W = 12 and SHIFT = 15 then forms

* re = (y_re·c − y_im·s + 2^14) >> 15
* im = (y_re·s + y_im·c + 2^14) >> 15

each limited to −2048 to 2047. The lane valid bits and the tag pass through
unchanged, and lanes whose valid bit is low carry no meaning.

Pilot phases
~~~~~~~~~~~~

For every beat with TAG_SYNC and TAG_GRID high, the unit measures the phase
of the grid point in both polarizations. With y the input symbol of lane
TAG_GRID_LANE and {q, i} its known code TAG_GRID_SYM_X or TAG_GRID_SYM_Y, the
signs σ_i = 2i − 1 and σ_q = 2q − 1 form

* u_re = σ_i·y_re + σ_q·y_im
* u_im = σ_i·y_im − σ_q·y_re

which is y·conj(x)/362 for the known symbol x, exact in 13 bits. pkd_cordic
with IN_W = 13 gives its angle a, and the pilot phase is (a + θ_g) mod 2^16,
where θ_g is the derotation angle of the grid lane. This is the angle of the
derotated pilot against its known symbol, taken before the rounding of the
derotator. An input of zero gives the angle that the pkd_cordic chapter
states.

The pilot outputs are listed below. They are valid only in the cycle that
pilot_valid is high.

================  ============================================================
Output            Value
================  ============================================================
pilot_valid       one-cycle pulse per beat with TAG_SYNC and TAG_GRID high
pilot_phase_x     pilot phase of X
pilot_phase_y     pilot phase of Y
pilot_block_seq   TAG_BLOCK_SEQ + 1 modulo 1024 when TAG_BLOCK_OFS is not 0,
                  else TAG_BLOCK_SEQ
pilot_sf          TAG_SF_START, since a superframe start is a grid point
pilot_epoch       TAG_EPOCH
pilot_gen         TAG_GEN
================  ============================================================

Modes
~~~~~

The three functions run under the conditions below, where seq_state is the
sequencer state (7 is MANUAL) and FREQ_CTRL the register of the interface
document, section Frequency recovery.

=================  ===========================================================
Function           Runs when
=================  ===========================================================
Training estimate  seq_state is FRAME (3), or MANUAL with FREQ_CTRL.ACQUIRE
Fine loop          seq_state is FINE (4) or LOCKED (5), or MANUAL with
                   FREQ_CTRL.LOOP, and no training estimate is pending
Alias check        seq_state is FINE, or MANUAL with FREQ_CTRL.ALIAS
=================  ===========================================================

In MANUAL with FREQ_CTRL at its reset value nothing adapts, and the step is
freq_step·2^8 as in earlier releases.

Training estimate
~~~~~~~~~~~~~~~~~

The estimate is taken on the 64 training symbols of one superframe after
derotation, at m_data, where frame sync has fixed swap and conjugation. Taken
in that frame, the estimate is the offset that the NCO sees, with the right
sign for both plain and conjugated hypotheses, and needs no negation.

An estimate is pending while the training estimate runs and no estimate has
been applied since the later of: the start of the condition of section
Modes, aresetn, seq_restart, and the first beat of the current lock
generation. A pending estimate takes the first training that reaches m_data
whole. The training starts at a beat with TAG_SYNC and TAG_SF_START high at
lane TAG_SF_LANE and ends 64 symbols later. It is dropped, and the next one
is taken, if a beat of it has TAG_SYNC low or a different TAG_GEN, or if
the step changes from the beat that holds its first symbol until the
estimate is applied. While the estimate of a collected training is being
formed, no other training is collected, so a training that starts in that
time is taken only if the estimate in flight is dropped.

An estimate that stops being pending drops the training being collected and
the estimate being formed. This holds whatever ends it, even a condition of
section Modes that is false for one cycle, as when the sequencer leaves FRAME
and enters it again, so the next estimate takes a training that starts after
the estimate is pending again.

For training symbol t (0 to 63) of polarization p, with y its derotated
symbol and {q, i} its training code, u_p(t) is formed as in section Pilot
phases. The estimate then takes two passes over the stored symbols.

#. Coarse. Z = Σ u_p(t)·conj(u_p(t − 1)) over t = 1 to 63 and both
   polarizations, exact. Z is shifted right by the smallest k ≥ 0 that brings
   both parts into −2^13 to 2^13 − 1, and pkd_cordic with IN_W = 14 gives its
   angle θ_c, the mean phase step per symbol.
#. Refinement. pkd_cordic with IN_W = 13 gives the angle φ_p(t) of every
   u_p(t). With ρ_p(t) = wrap(φ_p(t) − φ_p(t − 1) − θ_c), the sum
   R = Σ t·(64 − t)·(ρ_X(t) + ρ_Y(t)) over t = 1 to 63 is exact.
#. Estimate. E = θ_c·2^8 + (((R >> 6)·49164) >> 18), in step units, and the
   new step is (f + E) mod 2^24.

R/87,360 is the least-squares slope of the unwrapped training phase after the
coarse correction, averaged over both polarizations, because the weights
t·(64 − t)/43,680 of the phase differences are those of a straight-line fit
to 64 points. 49,164/2^24 is 4/1,365 = 256/87,360 to within 10^-7.

The residual of the estimate must stay within ±1/(4·P·Ts), which is
±4.88 MHz or ±64 phase units per symbol at P = 256. The table below gives the
residual of this arithmetic in double precision over 20,000 trials, with
offsets uniform in ±500 MHz, random start phases, independent noise on the
two polarizations and laser phase noise common to both.

=====  ======  ==========  ===========  ===========  ================
SNR    Δν·Ts   Estimate    RMS          Largest      Beyond ±64 units
=====  ======  ==========  ===========  ===========  ================
10 dB  0       coarse θ_c  75 units     352 units    not counted
10 dB  0       refined     11.5 units   49 units     none
10 dB  1e-4    refined     38 units     158 units    9.3 %
24 dB  1e-5    refined     11.5 units   46 units     none
=====  ======  ==========  ===========  ===========  ================

Without phase noise the refined residual is at the Cramér-Rao bound of a
64-symbol fit on two polarizations, 11.2 units, a margin of 5.5 σ. Laser phase
noise adds a random walk that a 64-symbol fit cannot tell from a frequency,
so at Δν·Ts = 1e-4 the requirement is missed in 9.3 % of acquisitions at
P = 256. Only 0.09 % fall outside ±128 units, the pull-in range ±1/(2·P·Ts)
of the fine loop, and the alias check and its step recover those.

freq_acq_done is high for one cycle after the estimate is written.

Fine loop
~~~~~~~~~

The loop takes each pilot j from pilot_valid together with the pilot before
it, j − 1, and uses the pair only if every condition below holds:

* the loop runs (section Modes) in the cycle that pilot j is at pilot_valid
  and in the cycle of the update,
* both have the same pilot_gen and pilot_epoch,
* pilot_block_seq of j is that of j − 1 plus 1 modulo 1024,
* the step did not change from the cycle before the beat of pilot j − 1 was
  at s_valid until the update of pilot j.

The last condition makes every update see the step that its pair was measured
with, so the loop delay is one update whatever P and LANES are. For a pair
that is used:

#. D = wrap(ψ_X(j) − ψ_X(j − 1)) + wrap(ψ_Y(j) − ψ_Y(j − 1)), 17 bits, where
   ψ is the pilot phase.
#. e = (D·CFG_RECIP_P) >> 14, with CFG_RECIP_P of the bank of the pilots'
   epoch. e is the residual frequency in step units, D·2^7/P.
#. U = ((e + 2^(KI−1)) >> KI) + ((e − e_last + 2^(KP−1)) >> KP), with KI
   and KP from FREQ_LOOP. A shift of 0 turns its term off, and e_last is the
   e of the last pair used.
#. The step becomes (f + U) mod 2^24 and e_last becomes e.

e_last is 0 after aresetn and seq_restart, whenever the loop does not run,
and after every step change that the loop did not make.

With k_i = 2^-KI and k_p = 2^-KP, the residual frequency x of successive
updates follows x' = x − (k_i + k_p)·x + k_p·x_last, whose poles lie inside
the unit circle when k_p < 1 and k_i + 2·k_p < 2. Every legal pair of
shifts (1 to 15) meets this, so the loop is stable for every P and LANES.
Each update only adds to the step, so enabling or disabling the loop never
changes the step by itself. A frequency ramp of r step units per update is
tracked with a lag of r/k_i step units.

Alias step
~~~~~~~~~~

A one-cycle request on alias_step moves the step by −A when alias_step_down
is 1 and by +A when it is 0. pkd_ctrl drives the request from the sequencer
and from FREQ_CTRL.STEP_ALIAS.

Resets and loss of frame
~~~~~~~~~~~~~~~~~~~~~~~~

aresetn and seq_restart load the step with freq_step·2^8, clear e_last and
the stored pilot, drop a training in progress and make the estimate pending
when its condition holds. Loss of frame changes nothing in the step. The
loop uses no pair across it, because the lock generation differs, and a
pending estimate is taken again in the new lock generation.

Status
~~~~~~

The status outputs are listed below.

================  ============================================================
Output            Meaning
================  ============================================================
nco_step          the step register, 24 bits
freq_acq_done     one-cycle pulse, a training estimate was applied
freq_acq_pending  a training estimate is pending
freq_loop_active  the fine loop runs
================  ============================================================

Latency
~~~~~~~

A beat presented at s_valid in cycle t appears at m_valid, derotated and with
its tag, in cycle t + 7. Its pilot phases appear with pilot_valid in cycle
t + 20. The valid pipeline is reset by aresetn and the data path is not.

A fine-loop update for a pilot at pilot_valid in cycle t writes the step in
cycle t + 4, so it applies from the beat at s_valid in cycle t + 6. A
training estimate is written in cycle t_e + 175, where t_e is the cycle in
which the beat holding the last training symbol is at m_valid, and
freq_acq_done is high in cycle t_e + 176. An alias_step request in cycle t
writes the step in cycle t.
