`verilator_config
// -----------------------------------------------------------------------------
// waivers.vlt : Verilator lint waivers, each with its reason
// -----------------------------------------------------------------------------

// package constants
// The package holds the constants of the hash, pin, host-port and prefetch
// units as well, and those units are not all instantiated in this release.
lint_off -rule UNUSEDPARAM -file "*rtl/iv_pkg.sv"

// configuration fields of units not yet built
// Quotas are read by the pin table.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/iv_cfg_if.sv" -match "*'quota'*"
