Alias check
-----------

pkd_alias_check tells a true frequency lock from a false lock at a multiple
of 1/(P·Ts). At such an alias every pilot sees a whole number of turns, so the
pilots, the pilot phases and the fine loop look clean, while the data of a
block turn against the pilots by 2π·k·n/P at position n. The check raises
data symbols, derotated by the pilot-interpolated phase, to the fourth power
and averages them. At true lock the mean is a clear negative real value for
every square QAM format. At a false lock it cancels, because the rotation
4·2π·k·n/P runs k times around the circle over a block.

The check must use the pilot-interpolated phase, the Kalman prior mean. A
fourth power cannot see a quadrant error, and EM or the moving average may
pull a false lock onto a neighbouring quadrant of the data, which would make
the data look clean again.

In the text, a >> s is an arithmetic shift right by s bits, which rounds
toward minus infinity.

Ports
~~~~~

The unit sits at the top level and reads the rows that leave the lookahead
store with their records. Its ports besides clk and aresetn are listed
below.

==================  ===  ==============  ========================================
Port                Dir  Width           Meaning
==================  ===  ==============  ========================================
s_valid             in   1               row valid, store output
s_data              in   48·LANES        symbol row
s_tag               in   TAG_W           frame tag of the row
s_rec_head          in   REC_W           record of block TAG_BLOCK_SEQ
s_rec_next          in   REC_W           record of the next block
cfg_bank0           in   CFG_W           settings bank 0
cfg_bank1           in   CFG_W           settings bank 1
alias_run           in   1               the check runs (section Modes of
                                         frequency recovery)
alias_restart       in   1               restart the average, one-cycle pulse
alias_length        in   4               FREQ_CTRL.ALIAS_LENGTH
alias_threshold     in   4               FREQ_CTRL.ALIAS_THRESHOLD
alias_valid         out  1               an average gave a verdict, one-cycle pulse
alias_false         out  1               with alias_valid, false lock
alias_down          out  1               with alias_valid, step the NCO down
alias_metric        out  16              mean of m0 of the last average
==================  ===  ==============  ========================================

Frequency recovery drives alias_run and alias_restart. alias_restart is
high in the cycle after seq_restart and in the cycle after every step change
that the fine loop did not make.

Sample choice
~~~~~~~~~~~~~

One lane λ of every row is looked at, in both polarizations. λ is the low
log2(LANES) bits of a 7-bit LFSR with polynomial x^7 + x^6 + 1, which starts
at 1 after aresetn and steps at every row at s_valid (b = s[6] ^ s[5] and the
state becomes {s[5:0], b}). A row takes λ from the state before its own
step, so the first row after aresetn looks at lane 1. A lane chosen at random, rather than a fixed
lane, keeps the positions n spread over the block when P is a multiple of
LANES.

The lane is a sample when the row has TAG_SYNC high and TAG_SF_START low,
bit λ of TAG_TRAIN_MASK is clear and the lane is not the grid lane. Its
position n and record are found as in the EM chapter. When TAG_GRID is set,
TAG_GRID_LANE g is not 0 and λ > g, the lane lies in the next block with
n = λ − g and the record s_rec_next. Otherwise n = TAG_BLOCK_OFS + λ and the
record is s_rec_head. P and CFG_RECIP_P come from the bank of TAG_EPOCH.

Arithmetic
~~~~~~~~~~

For polarization p, with y the symbol of lane λ and m, Δ, J0 and J1 the
record fields REC_MEAN, REC_DELTA, REC_J0 and REC_J1 of p:

#. Pilot-interpolated phase. μ = (m + (((J0 + n·J1)·Δ) >> 24)) mod 2^16.
#. Derotation. pkd_sincos with OUT_W = 16 turns (−μ) mod 2^16 into c and s,
   and pkd_cmul with A_W = 12, B_W = 16, P_W = 12 and SHIFT = 15 forms
   v = y·(c + j·s) as the derotator of frequency recovery does.
#. Square. w_re = (v_re² − v_im²) >> 8 and w_im = (2·v_re·v_im) >> 8.
#. Fourth power. q_re = (w_re² − w_im²) >> 12, q_im = (2·w_re·w_im) >> 12 and
   a = (w_re² + w_im²) >> 12.
#. Alias hypotheses. h = ((n·CFG_RECIP_P) >> 3) mod 2^16, the rotation
   8π·n/P of the fourth power at one alias. pkd_sincos with OUT_W = 16 turns
   h into c_h and s_h.
#. Metrics. m0 = −q_re, m_down = −((q_re·c_h − q_im·s_h) >> 15) and
   m_up = −((q_re·c_h + q_im·s_h) >> 15).

m_down is the true-lock metric of a step one alias too high, whose data turn
by −2π·n/P against the pilots, and m_up that of a step one alias too low.

Average and verdict
~~~~~~~~~~~~~~~~~~~

While alias_run is high the unit sums m0, m_down and m_up over both
polarizations of the samples of N = 2^ALIAS_LENGTH rows that hold a sample,
into S0, S_down and S_up, and sums T·a into the limit S_t, with T the value
of ALIAS_THRESHOLD taken for each sample through a register at the port.
After the N-th such row it decides with the margin of the
NCO's alias over the better neighbour, D = S0 − S_down when S_down > S_up and
D = S0 − S_up otherwise:

* true lock when 16·D ≥ S_t, with alias_valid high and alias_false low,
* false lock when 16·D ≤ −S_t, with alias_valid and alias_false high,
* no verdict otherwise, with alias_valid low,

and alias_down = 1 when S_down > S_up. The next average starts at once in
every case. alias_metric is S0 >> (ALIAS_LENGTH + 1), limited to −32,768 to
32,767. alias_false, alias_down and alias_metric follow every completed
average and are read with alias_valid. The sums are exact.

At true lock D is S0 less a neighbour whose rotation averages out, and at a
false lock one alias off it is the negative of the same quantity, so the rule
needs the data to show a clean constellation at one alias and not at the
other. When the data show none, because the taps have not yet separated the
polarizations or the signal is too weak, the check makes no verdict. A
compare of S0 alone with the threshold would read such data as a false lock
at the true frequency and step the NCO away from it.

The table below gives the ratio S0/S_a of a true lock in double precision,
where S_a is the sum of a, so the reset threshold of 2/16 = 0.125 leaves room
at every format.

==========  =================  ========================
Format      Without noise      At the SNR given
==========  =================  ========================
QPSK        1.00               0.70 at 10 dB
16-QAM      0.51               0.43 at 12 dB
64-QAM      0.45               0.34 at 10 dB
256-QAM     0.43               0.42 at 20 dB
==========  =================  ========================

The chance of a wrong verdict, false lock at the true alias or true lock one
alias off, is the chance that 16·(S_n − S0) ≥ S_t for the neighbour S_n
that is not the true alias. It was found from the mean and variance of the
per-sample terms m_n − m0 − T·a/16, taken over 10^6 samples in double
precision with a phase error of 0.1 rad rms on the pilot-interpolated phase
and positions uniform over the block, and a normal law for their sum over the
2·N samples of an average. The table below gives it for the reset average of
256 rows and threshold of 2, with the rule of comparing S0 alone with the
threshold over 1,024 rows beside it. The normal law understates the tail of
a sum of fourth powers somewhat, so the figures are estimates.

==========  ======  =========  ========================  ======================
Format      SNR     P          Wrong verdict, 256 rows   S0 alone, 1,024 rows
==========  ======  =========  ========================  ======================
QPSK        10 dB   32, 256    below 10^-40              2.7·10^-13, 3.0·10^-10
16-QAM      12 dB   32, 256    1.9·10^-13, 2.5·10^-13    2.4·10^-9, 3.2·10^-8
64-QAM      10 dB   32, 256    7.1·10^-9, 8.7·10^-9      8.4·10^-8, 4.7·10^-7
64-QAM      14 dB   32, 256    8.5·10^-12, 1.2·10^-11    5.5·10^-9, 6.3·10^-8
256-QAM     20 dB   32, 256    5.6·10^-13, 8.9·10^-13    1.3·10^-9, 4.3·10^-8
==========  ======  =========  ========================  ======================

At true lock the chance of no verdict, which costs one more average, is
4.8·10^-3 at 64-QAM and 10 dB and 1.4·10^-4 at 14 dB for P = 32. The
testbench tool alias_verdict_odds.py prints these figures.

The check only reports. In FINE the sequencer steps the NCO by one alias in
the direction of alias_down when alias_false is set, and runs FINE again. In
MANUAL software does the same through FREQ_CTRL.STEP_ALIAS.

Restart
~~~~~~~

The sums and the row count are cleared when alias_run rises and when
alias_restart is high. A row at s_valid in that cycle and the 256 rows after
it are not used. The 256 rows
cover the store and the Kalman windows, so that no row derotated or
interpolated with the old step enters the new average. While alias_run is low
the sums are held at 0 and no verdict is made. aresetn acts as a restart and
loads the LFSR with 1. Loss of frame does not restart the average, and rows
with TAG_SYNC low hold no sample.

Latency
~~~~~~~

The last sample of an average at s_valid in cycle t gives alias_valid in
cycle t + 17. The verdict takes two stages after the sums, the margins and
the direction in the first and the compare with the limit in the second.
