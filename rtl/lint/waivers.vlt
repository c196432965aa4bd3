// =============================================================================
// waivers.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// The package holds the whole register map, interrupt numbers and sizes for
// software and for every unit, so not every constant is read by this build.
lint_off -rule UNUSEDPARAM -file "*rtl/eru_pkg.sv"

// The trellis keeps each word's tag for its whole latency to check that the
// tag leaves unchanged. The 28 copies of one tag are a small cost in
// simulation, and the check is not synthesized.
lint_off -rule TICKCOUNT -file "*rtl/eru_trellis.sv" -match "*$past tick value*"

// burst_flag takes a word's whole flag set so that every caller passes the
// same struct, and it reads two of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/eru_pkg.sv" -match "*'flags'*"
