// ============================================================================
// timing.f : timing recovery bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_timing_nco.v
../../../rtl/pkd_farrow_horner.v
../../../rtl/pkd_farrow.v
../../../rtl/pkd_gearbox.v
../../../rtl/pkd_gardner_sum.v
../../../rtl/pkd_gardner.v
../../../rtl/pkd_gardner_loop.v
../../../rtl/pkd_timing_rec.v
../../checkers/pkd_chk_run_cycles.sv
../../checkers/pkd_timing_rec_chk.sv
