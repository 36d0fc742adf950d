`verilator_config
// -----------------------------------------------------------------------------
// waivers.vlt : Verilator lint waivers, each with its reason
// -----------------------------------------------------------------------------

// package constants
// The pin table is also linted alone, without the units that read most of the
// package constants.
lint_off -rule UNUSEDPARAM -file "*rtl/iv_pkg.sv"

// port quotas
// Builds with fewer than 16 ports read only the quotas of their own ports.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/iv_cfg_if.sv" -match "*'quota'*"
