Vectoring CORDIC
----------------

pkd_cordic measures the angle and the magnitude of a complex number with a
pipelined vectoring CORDIC. It accepts one input per cycle. The angle is
given in the phase format, so a full circle is 2^16, and the magnitude is
corrected for the CORDIC gain.

Parameters
~~~~~~~~~~

The parameter is listed below.

==========  =======  ========================================================
Parameter   Default  Meaning
==========  =======  ========================================================
IN_W        13       width of in_re and in_im, 8 to 14
==========  =======  ========================================================

Ports
~~~~~

The ports are listed below.

==========  ===  ==========  ==================================================
Port        Dir  Width       Meaning
==========  ===  ==========  ==================================================
clk         in   1           clock
aresetn     in   1           synchronous reset of the valid pipeline, active low
in_valid    in   1           input valid
in_re       in   IN_W        real part, two's complement
in_im       in   IN_W        imaginary part, two's complement
out_valid   out  1           output valid
out_phase   out  16          angle of the input, full circle 2^16
out_mag     out  IN_W + 1    magnitude of the input, unsigned
==========  ===  ==========  ==================================================

Only the valid pipeline is reset. The outputs of a cycle with out_valid low
are not defined.

Arithmetic
~~~~~~~~~~

The iterations work on integers. In the steps below, a >> s is an arithmetic
shift right, which rounds toward minus infinity, and every sum is exact in the
stated width. The internal width is W = IN_W + 7 bits, two's complement, and
the angle accumulator z has 18 bits, that is 16 bits of phase and two
fraction bits, taken modulo 2^18.

#. Half-plane fold. If in_re < 0, then x = −in_re, y = −in_im and
   z = 2^17 (a half circle). Otherwise x = in_re, y = in_im and z = 0.
#. Guard bits. x and y are multiplied by 2^5.
#. Iterations. For i = 0 to 14, if y ≥ 0 then x' = x + (y >> i),
   y' = y − (x >> i) and z' = z + A(i), else x' = x − (y >> i),
   y' = y + (x >> i) and z' = z − A(i).
#. Angle. out_phase = ((z + 2) >> 2) mod 2^16.
#. Magnitude. With u = x >> 5, out_mag = (u·39797 + 2^15) >> 16.

The angle constants are A(i) = round(atan(2^−i)·2^18 / (2π)), listed below.

====  =======  ====  =======  ====  =======
i     A(i)     i     A(i)     i     A(i)
====  =======  ====  =======  ====  =======
0     32768    5     1303     10    41
1     19344    6     652      11    20
2     10221    7     326      12    10
3     5188     8     163      13    5
4     2604     9     81       14    3
====  =======  ====  =======  ====  =======

The constant 39797 is round(2^16·0.607253), the inverse of the CORDIC gain
of 15 iterations. x never goes negative and stays below 2^(IN_W + 6), so
W bits hold every intermediate value. out_mag stays below 2^IN_W. An input of
zero gives out_mag = 0 and out_phase = 18182, the rounded sum of the
constants, so a caller that can present zero must ignore its angle.

A sweep of 20,000 random angles through a Python model of this arithmetic
gave a worst angle error, against the exact angle of the integer input, of
2.2 phase units at magnitude 700 and 1.6 at magnitude 2,000. The error grows
for smaller inputs because the input itself is quantized.

Pipeline
~~~~~~~~

Stage 1 holds the fold and iteration 0. Stages 2 to 15 hold one iteration
each (1 up to 14). Stage 16 rounds the angle and forms the magnitude. An input
presented with in_valid in cycle t appears with out_valid in cycle t + 16.
