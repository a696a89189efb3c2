# OPTIONS
array set option {-defines {} -dont_use {} -keep {} -threads 8 -effort medium -aim 1}
foreach {key value} $argv {
  set option($key) $value
}
foreach key {-top -out -list -sdc -libs} {
  if {![info exists option($key)]} {
    error "synth.tcl needs $key"
  }
}
set out $option(-out)
file mkdir $out

# FILE LIST
# Reads plain source names and +incdir+, relative to the list, as -F does.
proc list_sources {list_file} {
  set base [file dirname [file normalize $list_file]]
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  set sources {}
  set includes {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} {
            lappend includes [file join $base $dir]
          }
        }
      } elseif {[string index $word 0] eq "-"} {
        error "synth.tcl does not take $word in $list_file"
      } else {
        lappend sources [file join $base $word]
      }
    }
  }
  return [list $sources $includes]
}

lassign [list_sources $option(-list)] sources includes

# LIBRARIES
# The first library sets the time unit, so the cells go ahead of the macros.
set_thread_count $option(-threads)
read_liberty $option(-libs)
if {[llength $option(-dont_use)] > 0} {
  set_dont_use $option(-dont_use)
}

# DESIGN
# Each kept module is built once for all its instances, which holds the
# whole block within the memory of one machine.
set_design_rules -same_polarity -no_loops
if {[llength $option(-keep)] > 0} {
  set_keep_hierarchy $option(-keep)
}
set read_words [list -top $option(-top)]
foreach dir $includes {
  lappend read_words -include $dir
}
foreach define $option(-defines) {
  lappend read_words -define $define
}
read_rtl {*}$read_words $sources
read_sdc $option(-sdc)

# BUILD
# The aim is the share of the period that synthesis builds for. Below 1 it
# keeps the rest as margin rather than trading it for area.
if {$option(-aim) != 1} {
  set_layout_estimate -figures [list aim $option(-aim)]
}
synthesize -effort $option(-effort)

# REPORTS
report_results > $out/results.rpt
report_checks -path_count 10 > $out/paths.rpt
report_checks -path_count 200 -format end > $out/ends.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
write_netlist $out/$option(-top).v
