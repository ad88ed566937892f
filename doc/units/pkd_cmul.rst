Complex multiplier
------------------

pkd_cmul multiplies two complex numbers in two pipeline stages. It has no
reset and no valid bit, so a caller delays its own qualifiers by two cycles.

Parameters
~~~~~~~~~~

The parameters are listed below.

==========  =======  ========================================================
Parameter   Default  Meaning
==========  =======  ========================================================
A_W         16       width of a_re and a_im
B_W         16       width of b_re and b_im
P_W         16       width of p_re and p_im
SHIFT       14       right shift applied to the exact product
==========  =======  ========================================================

Ports
~~~~~

The ports are listed below. Every operand is two's complement.

==========  ===  ==========  ==================================================
Port        Dir  Width       Meaning
==========  ===  ==========  ==================================================
clk         in   1           clock
a_re        in   A_W         real part of a
a_im        in   A_W         imaginary part of a
b_re        in   B_W         real part of b
b_im        in   B_W         imaginary part of b
p_re        out  P_W         real part of the product
p_im        out  P_W         imaginary part of the product
==========  ===  ==========  ==================================================

Arithmetic
~~~~~~~~~~

The first stage registers the four partial products a_re·b_re, a_im·b_im,
a_re·b_im and a_im·b_re, each exact in A_W + B_W bits. The second stage forms

* re = a_re·b_re − a_im·b_im + r
* im = a_re·b_im + a_im·b_re + r

exactly in A_W + B_W + 2 bits, where r is 2^(SHIFT−1), or 0 when SHIFT is 0.
It then shifts both right arithmetically by SHIFT, which rounds half up, and
saturates each to the range −2^(P_W−1) to 2^(P_W−1) − 1. When P_W is at least
A_W + B_W + 2 − SHIFT nothing can saturate and the result is sign-extended.

Latency
~~~~~~~

The product of the operands present in cycle t appears at p_re and p_im in
cycle t + 2.
