// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config
