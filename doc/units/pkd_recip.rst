Table reciprocal
----------------

pkd_recip returns the reciprocal of an unsigned integer as a mantissa and a
shift, so that a caller can divide by a variable over a wide range with one
multiply and one shift. It has no reset and no valid bit.

Parameters and ports
~~~~~~~~~~~~~~~~~~~~

The parameters and ports are listed below. SW is the width of the shift field
and MW = OUT_W − SW the width of the mantissa.

==========  ===  ==========  ==================================================
Name        Dir  Width       Meaning
==========  ===  ==========  ==================================================
IN_W        \-   \-          input width, 2 to 32, default 16
OUT_W       \-   \-          output width, SW + MW, default 19
clk         in   1           clock
in_value    in   IN_W        unsigned integer x
out_recip   out  OUT_W       {e, mantissa}, e in the upper SW bits
==========  ===  ==========  ==================================================

SW is 2 for IN_W up to 4, 3 up to 8, 4 up to 16 and 5 up to 32. With the
defaults the mantissa has 15 bits.

Format
~~~~~~

For x ≥ 1 the result satisfies

1/x ≈ mantissa · 2^−(MW + e),

where e = floor(log2 x) is the position of the leading one of x and the
mantissa lies between 2^(MW−1) and 2^MW. An input of zero gives the result of
an input of one. The relative error of the approximation is at most 2^−10.

Table
~~~~~

The fraction f is formed from the 9 bits of x that follow its leading one,
filled with zeros from the right where x has fewer bits, and the bits beyond
them are dropped. The table holds 512 entries of MW bits, taken at the centre
of each bin of the normalized input:

R[f] = floor((2^(MW + 11) + d) / (2·d)),  d = 1024 + 2f + 1,

which is 2^MW / (1 + (f + 0.5)/512) rounded half up. The table is built at
elaboration from this formula in integer arithmetic, so no file is generated
for it. The result is e together with R[f].

Latency
~~~~~~~

The first stage finds the leading one and normalizes x, and the second reads
the table. The result for the input present in cycle t appears in cycle t + 2.
