// ============================================================================
// lint_waivers.vlt : Verilator lint waivers for every build
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Every build
// ----------------------------------------------------------------------------

// Each build uses only part of the shared package constants.
lint_off -rule UNUSEDPARAM -file "*rtl/mr_pkg.sv"

// ----------------------------------------------------------------------------
// Unit as top (scripts/lint.sh defines MR_LINT_UNIT)
// ----------------------------------------------------------------------------

`ifdef MR_LINT_UNIT
// A unit linted alone leaves the far side of its interface ports open.
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
// A unit linted alone leaves the far side of its interface ports open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
`endif
