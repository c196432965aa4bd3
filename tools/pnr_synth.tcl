# =============================================================================
# pnr_synth.tcl : layout synthesis that keeps its stages
# =============================================================================

# Same arguments as synth.tcl. The stages go to out_dir/stages, where the
# equivalence check takes them as hints.
lassign $argv top out_dir
set stages_dir [file join $out_dir stages]
file delete -force $stages_dir

rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages -stages $::stages_dir {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
