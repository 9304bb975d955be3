// ============================================================================
// lint/verilator.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// The assertion macros read rst_ni as a level in disable iff, which Verilator
// reports as a reset used both asynchronously and synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// Package constants also serve the testbench and the register header.
lint_off -rule UNUSEDPARAM -file "*kt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kt_pts_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kt_tod_pkg.sv"

// The mirror's assertions are disabled by the local reset of each end, which
// also clears that end's flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*kt_cdc_mirror.sv" -match "*.src_rst_n'"
lint_off -rule SYNCASYNCNET -file "*kt_cdc_mirror.sv" -match "*.dst_rst_n'"
