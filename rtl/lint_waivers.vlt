// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Package constants serve every unit, both builds and the testbenches, so a
// single elaboration leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.svh"

// The macro models stand in for PDK cells and are not part of the design.
lint_off -file "*dv/macros/*"
