[tasks]
prove

[options]
mode prove
depth 3
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top pkd_ctrl_commit_formal pkd_defines.vh pkd_seq_div.v pkd_ctrl_commit.v pkd_ctrl_commit_formal.sv
prep -top pkd_ctrl_commit_formal
flatten
opt_clean
setundef -anyseq

[files]
../../rtl/pkd_defines.vh
../../rtl/pkd_seq_div.v
../../rtl/pkd_ctrl_commit.v
pkd_ctrl_commit_formal.sv
