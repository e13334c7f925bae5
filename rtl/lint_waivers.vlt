`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

// Package helpers take whole structs and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/sst_pkg.sv" -match "Bits of function variable*"

// The synchronizer output is the asynchronous reset of every other flop, and
// its own chain is clocked; this is the intended structure.
lint_off -rule SYNCASYNCNET -file "*rtl/common/sst_reset_sync.sv"

// The full AXI response code set is kept for testbenches and checkers.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sst_pkg.sv" -match "*AXI_RESP_*"
