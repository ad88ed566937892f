// ============================================================================
// demap_mon.f : signal monitor bench sources
// ============================================================================
+incdir+../../../rtl
../../../rtl/pkd_delay.v
../../../rtl/pkd_seq_div.v
../../../rtl/pkd_demap_mon.v
../../checkers/pkd_demap_mon_chk.sv
