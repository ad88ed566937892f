Sequential divider
------------------

pkd_seq_div divides two unsigned integers by restoring division, one quotient
bit per cycle. It is used where a quotient is needed rarely, such as the gain
engine of the Kalman smoother, because no divide operator is allowed on
signals.

Parameters
~~~~~~~~~~

The parameters are listed below.

==========  =======  ========================================================
Parameter   Default  Meaning
==========  =======  ========================================================
NUM_W       32       width of the numerator and the quotient
DEN_W       16       width of the denominator
==========  =======  ========================================================

Ports
~~~~~

The ports are listed below. Every operand is unsigned.

==========  ===  ==========  ==================================================
Port        Dir  Width       Meaning
==========  ===  ==========  ==================================================
clk         in   1           clock
aresetn     in   1           synchronous reset, active low
start       in   1           take numer and denom and start a division
numer       in   NUM_W       numerator, sampled with start
denom       in   DEN_W       denominator, sampled with start
busy        out  1           a division is in progress
done        out  1           the quotient is ready, one-cycle pulse
quot        out  NUM_W       floor(numer / denom)
==========  ===  ==========  ==================================================

Operation
~~~~~~~~~

A start in a cycle where busy is low samples numer and denom. busy is high
from the next cycle for NUM_W + 1 cycles, and done is high in the cycle after
busy falls, which is NUM_W + 2 cycles after the start. quot changes only in
the cycle done is high and then holds its value until the next division ends.
A start while busy is high is ignored. A start in the cycle done is high
begins a new division. Reset clears busy, done and quot.

The divider keeps a remainder of DEN_W + 1 bits and shifts the numerator
through it from the top bit down. In each of NUM_W steps the remainder takes
the next numerator bit, and the denominator is subtracted when it fits, which
sets that quotient bit. The result is exactly floor(numer / denom). A
denominator of zero gives a quotient of all ones.

Latency
~~~~~~~

With start high in cycle t, done is high and quot valid in cycle t + NUM_W + 2.
