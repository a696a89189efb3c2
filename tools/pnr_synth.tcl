# Synthesis as in synth.tcl, with the inner stages kept for the equivalence
# checker in the folder given by -stages, and the top's parameters set from
# the list given by -parameters.
array set pnr_option {-parameters {}}
array set pnr_option $argv
rename synthesize synthesize_alone
proc synthesize {args} {
  synthesize_alone {*}$args -stages $::pnr_option(-stages)
}
rename read_rtl read_rtl_alone
proc read_rtl {args} {
  set words {}
  foreach parameter $::pnr_option(-parameters) {
    lappend words -parameter $parameter
  }
  read_rtl_alone {*}$words {*}$args
}
source [file join [file dirname [info script]] synth.tcl]
