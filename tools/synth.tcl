# Usage: gatesyn synth.tcl TOP FILELIST SDC OUTDIR THREADS RESET DONT_USE KEEP LIB..
# Libraries in order: standard cells first (they set the time unit), macros last.
# KEEP lists modules that stay modules of their own, with the ports of the text.

lassign $argv top filelist sdc out threads reset dont_use keep
set libs [lrange $argv 8 end]
file mkdir $out

# FILE LIST
# One file or +incdir+ folder per word, relative to the list's folder;
# // and # start comments.
proc read_filelist {path} {
  set sources {}
  set includes {}
  set base [file dirname $path]
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word $line {
      if {[string match "+incdir+*" $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} { lappend includes [file join $base $dir] }
        }
      } else {
        lappend sources [file join $base $word]
      }
    }
  }
  close $fh
  return [list $sources $includes]
}

foreach lib $libs {
  read_liberty $lib
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

lassign [read_filelist $filelist] sources includes
set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
if {$keep ne ""} {
  set_keep_hierarchy -ports {*}$keep
}
read_rtl {*}$options $sources
set_reset_inputs $reset
set_design_rules -same_polarity
set_thread_count $threads
link_design $top
read_sdc $sdc

synthesize -stages $out/stages
write_netlist $out/netlist.v

# REPORTS
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
write_register_record -flat $out/registers.tsv
report_worst_slack -max > $out/slack.rpt
report_checks -path_count 20 -format end > $out/endpoints.rpt
report_checks -path_count 3 > $out/paths.rpt
