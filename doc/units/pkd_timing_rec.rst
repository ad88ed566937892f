Timing recovery
---------------

pkd_timing_rec resamples the conditioned stream from 32/15 samples per symbol
to two samples per symbol and packs the T/2 samples into symbol lanes. A
timing NCO places the output instants, a cubic Farrow interpolator computes
the samples at those instants, and a gearbox pairs them into symbols under
the lane rule. Both polarizations share the instants. A beat holds N = 2·LANES
input samples per polarization, and M = floor(15·N/16), which is 30 at
LANES = 16 and 7 at LANES = 4.

In this release the NCO step is the live control tim_step. No timing error
detector or loop filter drives it.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity, and sat(a) limits a to the range −511 to +511.

Timing NCO
~~~~~~~~~~

Positions are counted in input samples with 22 fraction bits. The step s is
tim_step, a U2.22 number of input samples per T/2 output sample. The nominal
value is 0x444444 (16/15), and the step must lie from 0x43C000 to 0x44C000
(−0.76% to +0.71%). Outside that range the output is not defined. The NCO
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

A change of tim_step applies to every beat that arrives two cycles or more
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

Reset and latency
~~~~~~~~~~~~~~~~~

aresetn sets φ, H and c to zero and clears the history samples. The first
output after reset lies at input sample −2, which is interpolated from the
zero history. m_valid follows s_valid after exactly 10 cycles, and every
input beat gives one output beat.
