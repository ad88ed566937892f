+incdir+../../../rtl
../../../rtl/pkd_seq_div.v
../../../rtl/pkd_kalman_gain.v
../../../rtl/pkd_kalman_slots.v
../../../rtl/pkd_kalman_pilots.v
../../../rtl/pkd_kalman_fwd.v
../../../rtl/pkd_kalman_bwd.v
../../../rtl/pkd_kalman.v
../../checkers/pkd_kalman_chk.sv
