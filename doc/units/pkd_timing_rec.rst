Timing recovery
---------------

pkd_timing_rec resamples the conditioned stream from 32/15 samples per symbol
to two samples per symbol and packs the T/2 samples into symbol lanes. A
timing NCO places the output instants, a cubic Farrow interpolator computes
the samples at those instants, and a gearbox pairs them into symbols under
the lane rule. Both polarizations share the instants. A beat holds N = 2·LANES
input samples per polarization, and M = floor(15·N/16), which is 30 at
LANES = 16 and 7 at LANES = 4.

A Gardner timing loop closes around the NCO. The detector works on the T/2
beats that leave the gearbox, a proportional-integral filter turns its sum
into a correction, and the NCO steps by tim_step plus that correction. The loop
updates once per beat. When the loop does not run, the step is tim_step, as
programmed.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity, and sat(a) limits a to the range −511 to +511.

Timing NCO
~~~~~~~~~~

Positions are counted in input samples with 22 fraction bits. The step s is
a U2.22 number of input samples per T/2 output sample. It is tim_step while
the loop does not run and the loop's step otherwise. The nominal value of
tim_step is 0x444444 (16/15), and the step must lie from 0x43C000 to 0x44C000
(−0.76% to +0.71%). Outside that range the output is not defined. The loop
limits its own step to that range. The NCO
keeps the start phase φ, the position of the first output of the beat, with
0 ≤ φ < s.

For a beat, the output positions are p_k = φ + k·s for k = 0 to M. The beat
has n_out outputs, where n_out is the number of positions below N·2^22. In
the legal step range n_out is M − 1, M or M + 1 (29 to 31 at LANES = 16, 7 or
8 at LANES = 4). The next beat starts at φ' = φ + n_out·s − N·2^22.

The products n·s − N·2^22 for the three possible counts are computed ahead
from the step. At each beat the three candidates for φ' are formed in
parallel, and the first that is not negative is taken, so the feedback of the
NCO is one add and a sign test.

A change of the step applies to every beat that arrives two cycles or more
after it.

Output k has the base b_k = p_k >> 22 and the fractional delay
μ_k = (p_k >> 10) mod 2^12, a U0.12 number. Because φ < s and the step is
bounded, b_k is one of floor(k·s_min/2^22) + 0, 1 or 2 with s_min = 0x43C000,
so each output selects its branch values from three candidates.

Sample window
~~~~~~~~~~~~~

The interpolator works on a window W of N + 3 samples per polarization and
component. W[0] to W[2] are the last three samples of the previous beat and
W[3] to W[N + 2] are samples 0 to N − 1 of the current beat. After reset the
three history samples are zero. Base b refers to the sample W[b + 1], so
position p of beat j lies at input sample j·N − 2 + p/2^22 of the stream, and
the unit delays the stream by two input samples.

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

The interpolator is a cubic Lagrange filter in Farrow form. Its four branch
filters are evaluated at every base b from 0 to N − 1, separately for I and Q
of each polarization, with integer coefficients that are six times the
Lagrange coefficients.

====  ==================================================  ==========
Name  Branch filter                                       Width
====  ==================================================  ==========
w0    W[b+1]                                              10 bit
w1    −2·W[b] − 3·W[b+1] + 6·W[b+2] − W[b+3]              14 bit
w2    3·W[b] − 6·W[b+1] + 3·W[b+2]                        14 bit
w3    −W[b] + 3·W[b+1] − 3·W[b+2] + W[b+3]                13 bit
====  ==================================================  ==========

Output k takes the branch values at its base b_k and evaluates Horner's rule
in μ = μ_k with one guard bit.

#. h3 = 2·w3
#. h2 = ((h3·μ + 2^11) >> 12) + 2·w2
#. h1 = ((h2·μ + 2^11) >> 12) + 2·w1
#. t = (h1·μ + 2^11) >> 12
#. y = sat(w0 + ((t·10923 + 2^16) >> 17))

t approximates 12·(y − w0), and 10923/2^17 is the rounded factor 1/12. Every
intermediate value fits in 16 bits for inputs from −512 to +511. The outputs
y_0 to y_(n_out − 1) are the T/2 samples of the beat, in time order.

Gearbox
~~~~~~~

The gearbox keeps the head lane H, a carry flag c and, when c is set, one
carried T/2 sample per polarization. For each beat it forms the sequence z of
T = c + n_out samples, which is the carried sample (when c is set) followed by
y_0 to y_(n_out − 1). The beat holds S = floor(T/2) symbols, which is 14, 15
or 16 at LANES = 16 and 3 or 4 at LANES = 4. Symbol i of the beat, for i from
0 to S − 1, is the pair (z[2i], z[2i + 1]) with half 0 the earlier. It is
placed in lane (H + i) mod LANES.

The outputs of the beat are the following.

* m_head_lane is H.
* Bit (H + i) mod LANES of m_lane_valid is set for i from 0 to S − 1, and
  every other bit is clear, including bits LANES to 15 at LANES = 4.
* m_data holds the symbols at the offsets of the T/2 beat, and lanes without
  a symbol are zero.

m_lane_valid is zero in every cycle in which m_valid is low.

After the beat, H becomes (H + S) mod LANES and c becomes T mod 2. When c is
set, y_(n_out − 1) is carried into the next beat. Over any run of beats the
T/2 samples produced equal twice the symbols sent plus the carry flag, so no
sample is lost or repeated.

Timing error detector
~~~~~~~~~~~~~~~~~~~~~

The detector takes every symbol of a T/2 beat with m_valid high, in stream
order. For a symbol with halves a (half 0) and b (half 1) in polarization p,
let a' and b' be the halves of the symbol before it in the stream, in the same
polarization. For the symbol in the head lane, that is the last symbol of the
previous T/2 beat. After aresetn the symbol before the first is zero. Each
symbol and polarization gives three terms, all exact integers.

* g = (a'_I − a_I)·b'_I + (a'_Q − a_Q)·b'_Q, the Gardner term
* q = a_I² + a_Q² − b_I² − b_Q², the energy at the symbol centre less the
  energy between symbols
* w = a_I² + a_Q² + b_I² + b_Q²

The beat sums are E = Σ g, Q = Σ q and W = Σ w over both polarizations and
every valid lane. They are exact and fit in 27, 26 and 26 bits (W unsigned).
E is positive when the samples lie early, before the symbol centres, and the
loop settles with half 0 of each pair on a symbol centre, which is the half
that the equalizer's centre tap passes.

Loop filter
~~~~~~~~~~~

The filter keeps the smoothed sum F, a signed 30-bit number, and the
integrator I, a signed 32-bit number with 16 fraction bits in units of the
step LSB (2^-22 input samples). For every beat that reaches it while the loop
runs, it forms

#. F = F + E − (F >> 3)
#. e_p = (F >> (3 + log2(LANES))) >> KP, the proportional term, with
   log2(LANES) 2 at LANES = 4 and 4 at LANES = 16
#. I = sat32(I + ((E·2^16) >> KI)), with sat32 limiting to −2^31 to 2^31 − 1
#. u = sat16(e_p + (I >> 16)), the loop output, limited to −32,768 to 32,767
#. s = min(max(tim_step + u, 0x43C000), 0x44C000)

where KP and KI are the shifts tim_kp_shift and tim_ki_shift, each from 0
to 31. The proportional path is scaled by 1/LANES and the integral path is
not, so that the loop has the same natural frequency and damping in symbols
at every LANES. F averages E over about eight beats before the proportional
gain. The number of outputs in a beat falls as the step rises, so a step that
jumps from beat to beat would shift the mean step away from the true one, by
about 40 LSB at LANES = 4 without the smoothing. The step s then drives the NCO in place of tim_step. The
integrator part I >> 16 is the loop's estimate of the difference between the
true step and tim_step, and is read back in TIM_STATUS.

The correction reaches the NCO after a fixed delay. For a beat that enters
pkd_timing_rec in cycle t, F holds its update from cycle t + 17, I from cycle
t + 18, u from cycle t + 19 and s from cycle t + 20. That step is the NCO step of every beat that
enters in cycle t + 22 or later, until the next beat's result replaces it.
With a beat in every cycle the loop delay is therefore 22 beats. A write of
tim_step while the loop runs reaches the NCO three cycles after the write
instead of two.

Loop control
~~~~~~~~~~~~

The loop runs when seq_state is MANUAL and tim_enable is set, and in every
other state of seq_state, so from SETTLE on while the sequencer is enabled.
While the loop does not run, F, I, u, the lock averages and tim_lock are
zero, and the NCO step is tim_step itself, with the timing of the previous
sections. A pulse on seq_restart clears F, I, u, the averages and tim_lock in
the same way, and the loop continues from there with the next beat.

The clear of a pulse in cycle r acts at the edge that ends cycle r and wins
over the updates made at that edge. It does not empty the pipeline, so beats
already inside keep their detector terms and e_p. The beat that enters in
cycle r − 17 keeps its F update, loses its I and average updates, and gives
u = sat16(e_p). The beat that enters in cycle r − 16 loses its F update, and
its I and averages start from zero. Later beats run the loop from the
cleared state.

Lock indicator
~~~~~~~~~~~~~~

Two leaky averages follow the energy terms while the loop runs. For every
beat, with a fixed shift of 10,

* A_Q = A_Q + Q − (A_Q >> 10), signed, 36 bits
* A_W = A_W + W − (A_W >> 10), unsigned, 36 bits

tim_lock is set when 128·A_Q > A_W and cleared when 256·A_Q < A_W, and keeps
its value in between. At a symbol centre Q is near 2% of W for the roll-off
of 0.1, and it falls to zero a quarter of a symbol away, so tim_lock says that
half 0 lies within about a fifth of a symbol of the centres. The averages
take a beat's terms in the same cycle as I, and tim_lock follows them one
cycle later, with u.

Loop gains and margin
~~~~~~~~~~~~~~~~~~~~~

The reset gains are KP = 1 and KI = 13. Their margins are listed below for a
64-QAM signal at the AGC target of 91, for which the detector slope near lock
is about 8,600 per lane and beat for a timing error of one symbol, and for the
loop delay of 22 beats. Pull-in is the time from the start of the loop at a
symbol-rate offset of +100 ppm, starting from zero timing error, until the
integrator lies within 30 LSB (7 ppm) of the true value.

=====  ===============  ============  ===========  =======  ===================
LANES  Crossover        Phase margin  Gain margin  Damping  Pull-in
=====  ===============  ============  ===========  =======  ===================
4      0.0038 rad/beat  69°           24 dB        0.96     about 8,500 symbols
16     0.015 rad/beat   51°           12 dB        0.96     about 7,000 symbols
=====  ===============  ============  ===========  =======  ===================

The gain margin covers a detector slope up to four times the one assumed, for
example from a higher AGC target. The loop tracks a drift of the symbol-rate offset
with a constant timing error, which is about 0.03 symbol for a drift of
200 ppm over 34,000 symbols. The proportional path then carries part of the
correction, and I >> 16 trails the true step by about 100 LSB.

Reset and latency
~~~~~~~~~~~~~~~~~

aresetn sets φ, H and c to zero and clears the history samples. It also
clears the previous symbol of the detector, its pipeline, F, I, u, the lock
averages and tim_lock. The first output after reset lies at input sample −2,
which is interpolated from the zero history. m_valid follows s_valid after
exactly 10 cycles, and every input beat gives one output beat.
