Frequency recovery
------------------

pkd_freq_rec removes the carrier frequency offset from both polarizations
with one NCO and measures the phase of every pilot for the Kalman smoother.
In this release the NCO step is the live control freq_step. The coarse
estimate from the training, the refinement, the fine pilot loop and the alias
check are not built, and freq_step must be set by software.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity. Phases are 16-bit values taken modulo 2^16.

NCO
~~~

The NCO keeps the phase φ_b of the head symbol of beat b. It starts at 0
after aresetn and advances by φ_b+1 = φ_b + n_b·f_b, where n_b is the number
of valid lanes of beat b and f_b the step that applies to it, the value of
freq_step in the cycle before the beat is at s_valid. The lane in position i
of the beat (i = (l − head) mod LANES for lane l) has the phase
φ_b + i·f_b. Every beat at s_valid advances the NCO, whether or not it is
tagged, so the phase of a symbol does not depend on frame lock.

Derotation
~~~~~~~~~~

Every lane of both polarizations is multiplied by e^(−jφ) at its own phase φ.
pkd_sincos with OUT_W = 16 turns −φ into c = cos φ and s = −sin φ, each with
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
with IN_W = 13 gives its angle a, and the pilot phase is
(a − φ_g) mod 2^16, where φ_g is the NCO phase of the grid lane. This is the
angle of the derotated pilot against its known symbol, taken before the
rounding of the derotator. An input of zero gives the angle that the
pkd_cordic chapter states.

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

Latency
~~~~~~~

A beat presented at s_valid in cycle t appears at m_valid, derotated and with
its tag, in cycle t + 7. Its pilot phases appear with pilot_valid in cycle
t + 20. The valid pipeline is reset by aresetn and the data path is not.
