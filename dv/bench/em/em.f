+incdir+../../../rtl
../../../rtl/pkd_sincos_rom.v
../../../rtl/pkd_sincos.v
../../../rtl/pkd_recip.v
../../../rtl/pkd_em_exp_rom.v
../../../rtl/pkd_em_soft.v
../../../rtl/pkd_em_iter.v
../../../rtl/pkd_em_prior.v
../../../rtl/pkd_em_lane.v
../../../rtl/pkd_em.v
../../checkers/pkd_em_chk.sv
../../checkers/pkd_em_prior_chk.sv
