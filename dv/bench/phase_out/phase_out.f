// ============================================================================
// phase_out.f : phase output unit bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_sincos_rom.v
../../../rtl/pkd_sincos.v
../../../rtl/pkd_cmul.v
../../../rtl/pkd_phase_prefix.v
../../../rtl/pkd_phase_slice.v
../../../rtl/pkd_phase_dd.v
../../../rtl/pkd_phase_out.v
../../checkers/pkd_chk_run_cycles.sv
../../checkers/pkd_phase_out_chk.sv
