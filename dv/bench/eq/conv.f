// ============================================================================
// conv.f : convergence measure bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_eq_conv.v
../../checkers/pkd_eq_conv_chk.sv
