Sine and cosine table
---------------------

pkd_sincos returns the cosine and sine of a 16-bit phase from one
quarter-wave table. It has no reset and no valid bit, so a caller delays its
own qualifiers by two cycles.

Parameters and ports
~~~~~~~~~~~~~~~~~~~~

The parameter and ports are listed below.

==========  ===  ==========  ==================================================
Name        Dir  Width       Meaning
==========  ===  ==========  ==================================================
OUT_W       \-   \-          output width, 4 to 18, default 16
clk         in   1           clock
phase       in   16          phase, full circle is 2^16
cos_out     out  OUT_W       cosine, two's complement, 1.0 is 2^(OUT_W−1)
sin_out     out  OUT_W       sine, two's complement, 1.0 is 2^(OUT_W−1)
==========  ===  ==========  ==================================================

Table
~~~~~

The table holds 1,024 unsigned 19-bit entries for the first quadrant. Entry k
is taken at the centre of its bin:

T[k] = floor(2^18 · sin(π/2 · (k + 0.5) / 1024) + 0.5),  k = 0 to 1023.

The entries rise from 201 to 262,144. The table is the module pkd_sincos_rom,
written by the script dv/tools/gen_sincos_rom.py, which evaluates the formula
above in double precision. The generated file must not be edited by hand.

Arithmetic
~~~~~~~~~~

The phase is split into the quadrant q = phase[15:14] and the index
k = phase[13:4]. The four low bits are not used, so every phase inside a bin of
16 codes returns the value at the bin centre. The magnitudes are

* ms = min(floor((T[k] + 2^(D−1)) / 2^D), 2^(OUT_W−1) − 1)
* mc = min(floor((T[1023 − k] + 2^(D−1)) / 2^D), 2^(OUT_W−1) − 1)

with D = 19 − OUT_W. The outputs follow from the quadrant as listed below.

=====  ===========  ===========
q      cos_out      sin_out
=====  ===========  ===========
0      mc           ms
1      −ms          mc
2      −mc          −ms
3      ms           −mc
=====  ===========  ===========

Against the exact values at the phase itself, the bin width limits the error
to sin(π/4096), about 7.7·10^−4 of full scale, and the rounding adds at most
2^−OUT_W.

Latency
~~~~~~~

The table lookup and rounding form the first stage and the quadrant fold the
second. The values for the phase present in cycle t appear in cycle t + 2.
