// ============================================================================
// eq.f : equalizer bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_cmul.v
../../../rtl/pkd_mimo_eq.v
../../../rtl/pkd_eq_adapt.v
../../../rtl/pkd_eq_blind.v
../../../rtl/pkd_eq_conv.v
../../../rtl/pkd_eq_block_count.v
../../../rtl/pkd_eq_gradient.v
../../../rtl/pkd_eq_sing.v
../../../rtl/pkd_eq_store_reg.v
../../../rtl/pkd_eq_window.v
../../checkers/pkd_chk_run_cycles.sv
../../checkers/pkd_mimo_eq_chk.sv
../../checkers/pkd_eq_adapt_chk.sv
../../checkers/pkd_eq_conv_chk.sv
pkd_eq_bench.sv
