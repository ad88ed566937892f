[tasks]
prove

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -D FORMAL -G QUEUE=7 --top pkd_pair_fifo_formal pkd_defines.vh pkd_ram_sp.v pkd_pair_fifo.v pkd_fifo_track_formal.sv pkd_pair_fifo_formal.sv
prep -top pkd_pair_fifo_formal

[files]
../../rtl/pkd_defines.vh
../../rtl/pkd_ram_sp.v
../../rtl/pkd_pair_fifo.v
pkd_fifo_track_formal.sv
pkd_pair_fifo_formal.sv
