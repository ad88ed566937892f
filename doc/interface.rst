=========================
pkd_rx Interface Datasheet
=========================

.. sectnum::

Ports
=====

pkd_rx has one clock, two synchronous active-low resets, an input stream, an
output stream, an APB4 slave and an interrupt. Its ports are listed below for
the parameter LANES, which is 16 in the product and 4 in the reduced build.

==================  ===  ==========  ===================================================
Port                Dir  Width       Meaning
==================  ===  ==========  ===================================================
clk                 in   1           clock, 333.33 MHz
aresetn             in   1           datapath and stream reset
presetn             in   1           register reset
s_axis_tdata        in   64·LANES    input samples
s_axis_tvalid       in   1           input valid
s_axis_tready       out  1           high whenever aresetn is high, one cycle after release
m_axis_tdata        out  80·LANES    LLRs
m_axis_tuser        out  40          markers
m_axis_tlast        out  1           last beat of a superframe
m_axis_tvalid       out  1           output valid
m_axis_tready       in   1           FEC ready
psel                in   1           APB select
penable             in   1           APB enable
pwrite              in   1           APB write
paddr               in   12          APB byte address
pwdata              in   32          APB write data
pstrb               in   4           APB byte strobes
pprot               in   3           APB protection, ignored
prdata              out  32          APB read data
pready              out  1           APB ready
pslverr             out  1           APB error
irq                 out  1           interrupt, level, active high
==================  ===  ==========  ===================================================

Input stream
============

The input stream cannot be stalled. s_axis_tready is low while aresetn is low
and in the first cycle after its release, and high otherwise. A beat carries
2·LANES samples of each polarization. Sample j of polarization p (0 for X, 1
for Y) is at bit offset (p·2·LANES + j)·16, with I in the low byte and Q in the
high byte, both two's complement. Sample 0 is the earliest. A cycle with
s_axis_tvalid low carries no samples and leaves a gap in nothing, so the source
must send the samples of one subcarrier back to back.

Output stream
=============

Each output beat is one row of LANES consecutive symbols, and symbol s of the
stream is in lane s mod LANES. The LLR of label bit k of the symbol in lane l of
polarization p is at bit offset ((p·LANES + l)·8 + k)·5. Slots past the
format's 2m bits are zero, and so are lanes whose lane_valid bit is low. An LLR
is positive when the bit is more likely 0.

The tuser fields are listed below.

==============  ======  =====================================================
Field           Bits    Meaning
==============  ======  =====================================================
lane_valid      15:0    lanes holding a symbol
pilot           31:16   lanes holding a pilot symbol
sf_start        32      the superframe's first payload symbol is in this beat
sf_lane         36:33   lane of that symbol
format          38:37   format of the beat's symbols
discard         39      the superframe was cut and is void
==============  ======  =====================================================

Training symbols are not sent, so the first beat of a superframe carries the
symbols after the training. tlast marks the last beat of every superframe.
