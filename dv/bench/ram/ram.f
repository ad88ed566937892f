// ============================================================================
// ram.f : RAM wrapper bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_ram_sp.v
../../sim_models/fakeram7_64x256.v
pkd_ram_bench.v
