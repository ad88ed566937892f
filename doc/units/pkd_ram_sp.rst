RAM wrapper
-----------

pkd_ram_sp is the one-port RAM that every unit uses for storage. It has the
parameters WIDTH and DEPTH and the ports given in the specification's shared
module interfaces. A cycle with ce high and we high writes wdata to addr. A
cycle with ce high and we low reads addr, and rdata shows the word in the next
cycle. rdata is defined only in the cycle after a read and until the next
cycle with ce high, so a user must not sample it after a write. The RAM has no
reset, and its contents are undefined until written.

Implementations
~~~~~~~~~~~~~~~

The wrapper chooses its implementation when it is elaborated, as listed below.

=========================================  ==========================================
Condition                                  Implementation
=========================================  ==========================================
WIDTH·DEPTH ≤ 4,096                        flop array with a registered read port
WIDTH·DEPTH > 4,096, PKD_RAM_MACROS unset  flop array with a registered read port
WIDTH·DEPTH > 4,096, PKD_RAM_MACROS set    tiles of fakeram7_64x256 macros
=========================================  ==========================================

Synthesis builds define PKD_RAM_MACROS. A simulation that defines it must also
compile the project's model of the macro, so that the tiling itself is
simulated.

Macro tiling
~~~~~~~~~~~~

A fakeram7_64x256 macro holds 64 words of 256 bits with one port and no write
mask. The wrapper places ceil(WIDTH / 256) macros side by side and
ceil(DEPTH / 64) such rows one above the other. Write data is padded with zeros
to a whole number of macros. Address bits 5:0 go to every macro, and the bits
above them select the row, whose macros alone see ce. The row of a read is
registered, and rdata is taken from that row in the next cycle, so the row
select adds a multiplexer after the macro outputs but no cycle.

The table below gives the tilings used by the block.

=================================  =======  =====  ======  =======  ======
Use                                WIDTH    DEPTH  Across  Down     Macros
=================================  =======  =====  ======  =======  ======
Lookahead store rows, LANES = 16   2,448    64     10      1        10
Lookahead store rows, LANES = 4    1,296    64     6       1        6
Record FIFO, LANES = 16            464      64     2       1        2
Record FIFO, LANES = 4             464      32     2       1        2
Training beats, LANES = 16         768      8      3       1        3
Training beats, LANES = 4          192      32     1       1        1
Output FIFO bank, LANES = 16       1,321    8      6       1        6
=================================  =======  =====  ======  =======  ======

The output FIFO has two banks of the size given, so it takes 12 macros at
LANES = 16. At LANES = 4 each of its banks (361 by 8) is built from flops. No
RAM of the block is deeper than one macro, so only the bench below uses the
row select.

Macro model
~~~~~~~~~~~

The simulation model of fakeram7_64x256 takes only the macro's pin names and
widths from the platform: clk, ce_in, we_in, addr_in (6 bits), wd_in and
rd_out (256 bits). On a rising edge of clk with ce_in high it writes wd_in
when we_in is high and otherwise drives rd_out with the addressed word. A
write drives rd_out to X, which makes a user that samples rdata after a write
fail in simulation.

Bench
~~~~~

The unit and top-level benches do not define PKD_RAM_MACROS, so the tiling
is simulated by a bench of its own (ram_macros in the test list). It builds
the wrapper with the define at every tiling of the table above and at 300 by
256, which takes four rows of macros. The bench writes every address, reads
them back and then runs 2,000 cycles of random reads, writes and idle cycles
with the same address and data at every instance. Each read is compared in
the next cycle with the last word that the bench wrote to that address. A read
of an address that has not been written is not compared.
