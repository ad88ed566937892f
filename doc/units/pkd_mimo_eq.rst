MIMO equalizer and tap bank
---------------------------

pkd_mimo_eq is a 2x2 butterfly FIR on T/2 samples that produces one output
per symbol in every valid lane. It forms

* xout = hxx∗x + hxy∗y
* yout = hyx∗x + hyy∗y

with up to 15 complex taps per filter. pkd_eq_adapt holds the tap bank, serves
the register window and performs the bank operations on the second row
(hyx, hyy). Its adaptation, which also writes the bank, is given in chapter
Equalizer adaptation.

Filter
~~~~~~

Let u_i[n] be the T/2 sample stream of input i (0 for X, 1 for Y), counted from
reset, so that u_i[2s + h] is half h of symbol s. The output of symbol s on
output o (0 for X, 1 for Y) is

   v_o[s] = Σ_i Σ_k h_oi[k] · u_i[2s + 1 − k],   k = 0 to 14,

where h_oi[k] is tap k of the filter from input i to output o. Tap 0 therefore
meets the later half of the symbol's own pair, and tap 7 meets the earlier half
of symbol s − 3. With the reset taps the filter passes the earlier half of
each pair through with a delay of three symbols. Samples before the first
after reset count as zero.

Each complex product of a 16-bit tap in S1.14 and a 10-bit sample is exact,
with real part hr·ur − hi·ui and imaginary part hr·ui + hi·ur.
The 30 products of an output component are summed exactly in 32 bits, which
cannot overflow. The component is then

   out = sat12(floor((v + 2^11) / 2^12)),

where sat12 clamps to −2048 to 2047. A tap of 1.0 (16384) therefore multiplies
by 4.

Lanes and history
~~~~~~~~~~~~~~~~~

The output of a valid lane stays in that lane, and m_lane_valid and
m_head_lane are the input's, delayed. Lanes whose lane_valid bit is low carry
zero. The filter reaches back seven symbols, which may lie in earlier beats.
For each lane the unit keeps the symbols that last occupied it in earlier beats
(one per lane at LANES = 16, two per lane at LANES = 4), both halves and both
polarizations, and they are reset to zero by aresetn. The lane rule must hold
at the input, because the history is found by lane and not by symbol number.

Taps
~~~~

The tap bus holds tap k of filter (o, i) at bit offset ((o·2 + i)·15 + k)·32
as {Q, I}. The unit copies the bus into its own register in every cycle in
which taps_load is high. Taps loaded in cycle t apply to the beat whose s_valid
is in cycle t and to every later beat, and a beat never sees two tap sets. aresetn sets the
copy to the reset state of the tap bank.

Tap bank
~~~~~~~~

The bank holds the 60 taps that drive the tap bus, as registers. Only the taps
in the window of the programmed count N (CFG_EQ_TAPS of cfg_active) are used.
They are the positions 7 − (N − 1)/2 to 7 + (N − 1)/2, with the division
truncating, and every other tap is held at zero. The mask is applied after
every operation, and when N changes the taps outside the new window are cleared
one cycle later.

After aresetn or bank_reset, hxx[7] and hyy[7] are 1.0 (16384 + 0j) and every
other tap is zero. This centre spike lies inside every window, so the copy in
pkd_mimo_eq and the bank agree out of reset without a load.

Register window
~~~~~~~~~~~~~~~

The register window addresses one tap with tap_addr, whose fields are given
below.

=============  ========================================================
Bits           Meaning
=============  ========================================================
tap_addr[3:0]  tap k, 0 to 14
tap_addr[4]    input i, 0 for X and 1 for Y
tap_addr[5]    output o, 0 for X and 1 for Y
tap_addr[7:6]  must be 0
=============  ========================================================

A write with k = 15 or a nonzero tap_addr[7:6] is ignored, and a read of such
an address returns zero. A write outside the window is stored and then masked,
so it leaves the tap at zero. tap_rdata is registered. In cycle t + 1 it holds
the tap that tap_addr selected in cycle t, as the tap bus showed it in cycle t.

Bank operations
~~~~~~~~~~~~~~~

Requests are registered on arrival and act on the bank as the tap bus shows it
in the next cycle. The operations are listed below with the cycle in which the
result first shows on the tap bus, for a request in cycle t. taps_load is high
in that cycle for every operation, even one that leaves the bank unchanged. It
is also high in cycle t + 1 when N in cycle t differs from N in cycle t − 1,
but not on leaving reset.

=============  =========  ===================================================
Request        Result in  Effect
=============  =========  ===================================================
tap_write      t + 2      tap at tap_addr set to tap_wdata
bank_reset     t + 2      bank returned to the centre spike
row_shift      t + 2      second row shifted by row_shift_symbols
row_reload     t + 10     second row rebuilt from the first row
=============  =========  ===================================================

Let n be row_shift_symbols, read as signed (−8 to 7). A shift sets
hyx[k] = hyx[k + 2n] and hyy[k] = hyy[k + 2n] for every k, with zero where
k + 2n lies outside 0 to 14. A positive n makes the Y output show the stream n
symbols earlier, which cancels a Y lag of n symbols (sync_xy_offset).

A reload writes the conjugate-reversed orthogonal complement of the first row,
mirrored about the first row's tap centroid c:

* hyy[k] = conj(hxx[2c − k])
* hyx[k] = −conj(hxy[2c − k])

with zero where 2c − k lies outside 0 to 14. Negating −32768 gives 32767, both
in the conjugate and in the sign change. The centroid is computed as follows.

1. For each k, e[k] = floor((\|hxx[k]\|² + \|hxy[k]\|²) / 2^10), where each
   squared magnitude is the exact sum of the squared I and Q parts.
2. E = Σ e[k] and W = Σ k·e[k], both exact.
3. c is the number of values j from 0 to 13 for which 2W ≥ (2j + 1)·E, which
   is floor(W/E + 1/2). When E is zero, c is 7.

The energies are taken from the bank as it stands in cycle t + 1, and the
mirror reads the first row as it stands in cycle t + 8. Reloads are pipelined,
so a new reload can be requested in every cycle.

Operations meet when their results are due in the same cycle, which happens
for requests made in one cycle and for a reload requested eight cycles before
them. bank_reset then wins over all others, a reload result wins over a shift,
and a tap write is applied after the reload or shift, so the written tap keeps
the written value. A tap write that meets a bank reset is lost. A request that
loses is dropped, not held.

Latency
~~~~~~~

A beat whose s_valid is in cycle t appears at m_valid in cycle t + 7. The first
cycle registers the beat and the lane selects, the second registers the
window of symbols that each lane's filter reads, the next two form the complex
products in pkd_cmul, two more sum 30 products down to two, and the last adds
the pair, rounds and saturates.
