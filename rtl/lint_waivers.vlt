`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
