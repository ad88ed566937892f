[tasks]
prove

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -D FORMAL --top pkd_gearbox_formal pkd_defines.vh pkd_gearbox.v pkd_gearbox_formal.sv
prep -top pkd_gearbox_formal
flatten
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
../../rtl/pkd_defines.vh
../../rtl/pkd_gearbox.v
pkd_gearbox_formal.sv
