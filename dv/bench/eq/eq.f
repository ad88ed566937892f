// ============================================================================
// eq.f : equalizer bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_cmul.v
../../../rtl/pkd_mimo_eq.v
../../../rtl/pkd_eq_adapt.v
../../checkers/pkd_mimo_eq_chk.sv
../../checkers/pkd_eq_adapt_chk.sv
pkd_eq_bench.sv
