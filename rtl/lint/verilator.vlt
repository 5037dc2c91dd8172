// ============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// The package holds the configuration of every build and constants shared by
// all units, so any one build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/chf_pkg.sv"

// The record view functions take a whole instance record and return the
// fields that one lane needs, so the other fields are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chf_pkg.sv" -match "*function variable*'record'*"

// Concurrent assertions are disabled with disable iff (!rst_ni), and the
// linter counts that as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"

// The synchronized reset drives every unit's rst_ni, so the same assertion
// use is reported on the synchronizer's flop that drives it.
lint_off -rule SYNCASYNCNET -file "*rtl/common/chf_reset_sync.sv" -match "*: 'chf_top.u_reset_sync.sync_q'"
