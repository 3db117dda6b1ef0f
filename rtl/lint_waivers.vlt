// ----------------------------------------------------------------------------
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Shared packages hold constants for every unit, so a single build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/hrs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/macros/hrs_macro_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/hrs_frame_pkg.sv"

// The bound checkers sample the core reset in disable iff clauses, and
// lint reads that as a synchronous use of an asynchronous reset net
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// Checkers are never synthesized and start their first-edge flag from a
// declared value, because the design's own reset gives no edge at time zero
lint_off -rule PROCASSINIT -file "*rtl/checkers/*" -match "*clocked*"
