// =============================================================================
// waivers.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// The package holds the whole register map, interrupt numbers and sizes for
// software and for every unit, so not every constant is read by this build.
lint_off -rule UNUSEDPARAM -file "*rtl/eru_pkg.sv"
