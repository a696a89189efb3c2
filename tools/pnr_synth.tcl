# Synthesis as in synth.tcl, with the inner stages kept for the equivalence
# checker in the folder given by -stages.
array set pnr_option $argv
rename synthesize synthesize_alone
proc synthesize {args} {
  synthesize_alone {*}$args -stages $::pnr_option(-stages)
}
source [file join [file dirname [info script]] synth.tcl]
