+incdir+../../rtl
../../rtl/pkd_ram_sp.v
../../rtl/pkd_pair_fifo.v
../../rtl/pkd_out_fifo.v
../../rtl/pkd_gearbox.v
pkd_pair_fifo_formal.sv
pkd_out_fifo_formal.sv
pkd_gearbox_formal.sv
pkd_formal_tb.sv
