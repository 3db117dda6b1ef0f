// ----------------------------------------------------------------------------
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Shared packages hold constants for every unit, so a single build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/hrs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/macros/hrs_macro_pkg.sv"
