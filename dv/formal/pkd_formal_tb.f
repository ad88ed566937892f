+incdir+../../rtl
../../rtl/pkd_ram_sp.v
../../rtl/pkd_pair_fifo.v
../../rtl/pkd_out_fifo.v
../../rtl/pkd_gearbox.v
../../rtl/pkd_seq_div.v
../../rtl/pkd_ctrl_commit.v
pkd_fifo_track_formal.sv
pkd_pair_fifo_formal.sv
pkd_out_fifo_formal.sv
pkd_gearbox_formal.sv
pkd_ctrl_commit_formal.sv
pkd_formal_tb.sv
