// ============================================================================
// lint/verilator.vlt : Verilator lint waivers
// ============================================================================
`verilator_config
