// ============================================================================
// phase_dd.f : phase output decision and DD error bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_sincos_rom.v
../../../rtl/pkd_sincos.v
../../../rtl/pkd_cmul.v
../../../rtl/pkd_phase_slice.v
../../../rtl/pkd_phase_dd.v
pkd_phase_dd_bench.v
