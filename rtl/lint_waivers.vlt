// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config
