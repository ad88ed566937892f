// ============================================================================
// sim.vlt : simulation model build settings
// ============================================================================
`verilator_config

// Units placed once per lane or per iteration keep a single copy of their
// code, which every instance shares. Their inputs are kept as variables of
// their own, because code that reads the driving signal of the parent
// directly is different in every instance and cannot be shared.
no_inline -module "pkd_em_iter"
public -module "pkd_em_iter" -var "s_*"
public -module "pkd_em_iter" -var "mk_*"

no_inline -module "pkd_em_soft"
public -module "pkd_em_soft" -var "prod_*"
public -module "pkd_em_soft" -var "format"
public -module "pkd_em_soft" -var "cand"
public -module "pkd_em_soft" -var "scale"
public -module "pkd_em_soft" -var "use_next"
public -module "pkd_em_soft" -var "known*"
public -module "pkd_em_soft" -var "mk_*"

no_inline -module "pkd_demap_llr"
public -module "pkd_demap_llr" -var "magnitude"
public -module "pkd_demap_llr" -var "negative"
public -module "pkd_demap_llr" -var "format"
public -module "pkd_demap_llr" -var "scale"

no_inline -module "pkd_phase_slice"
public -module "pkd_phase_slice" -var "neg_phase"
public -module "pkd_phase_slice" -var "symbol"
public -module "pkd_phase_slice" -var "format"
