# Synthesis and timing of one top level at the slow corner

# Arguments as name-value pairs
array set option {threads 1 dont_use {} defines {} reset rst_n keep {} paths 3 stages {}}
array set option $argv
set top $option(top)
set out $option(out)
file mkdir $out

# Libraries, standard cells first for the time unit
read_liberty -dont_use $option(dont_use) $option(libs)

# Design
set rtl_options [list -top $top]
foreach define $option(defines) {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options $option(files)
set_reset_inputs $option(reset)
if {$option(keep) ne {}} {
  set_keep_hierarchy -in_place {*}$option(keep)
}
set_thread_count $option(threads)
set_design_rules -same_polarity
link_design
read_sdc $option(sdc)

# Inner stages guide the equivalence checker and leave the netlist as it is
if {$option(stages) ne {}} {
  synthesize -stages $option(stages)
} else {
  synthesize
}

# Reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 100 -digits 1 > $out/timing.rpt

# Name of a timing point in RTL terms: no bit index, no register tag, no pin
proc rtl_name {point} {
  regsub {/[A-Za-z_0-9]+$} $point {} point
  regsub {\$_[A-Za-z0-9_]+$} $point {} point
  regsub {(\[[0-9]+\])+$} $point {} point
  return $point
}

# Paths of the layout estimate: slack, start, end and logic depth. A module
# that was built apart names its paths from inside.
proc read_estimate {file top} {
  set paths {}
  set channel [open $file r]
  set current {}
  set prefix ""
  while {[gets $channel line] >= 0} {
    if {[regexp {^Module (\S+):} $line -> module]} {
      if {$current ne {}} {
        lappend paths $current
        set current {}
      }
      regsub {__[0-9a-f]+$} $module {} module
      set prefix [expr {$module eq $top ? "" : "$module:"}]
    } elseif {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)} $line -> startpoint endpoint slack]} {
      if {$current ne {}} {
        lappend paths $current
      }
      set current [list $slack $prefix$startpoint $prefix$endpoint 0]
    } elseif {$current ne {} && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+\d+\s+(\S+) \((.*)\)$} $line -> cell net]} {
      if {![string match {what drives*} $net] && ![regexp {^(DFF|fakeram)} $cell]} {
        lset current 3 [expr {[lindex $current 3] + 1}]
      }
    } elseif {$current ne {} && ![string match { *} $line]} {
      lappend paths $current
      set current {}
    }
  }
  if {$current ne {}} {
    lappend paths $current
  }
  close $channel
  return [lsort -real -index 0 $paths]
}

# Worst paths between distinct RTL signals
set worst {}
set seen {}
set estimate_wns none
foreach path [read_estimate $out/estimate.rpt $top] {
  lassign $path slack startpoint endpoint depth
  if {$estimate_wns eq "none"} {
    set estimate_wns $slack
  }
  set key "[rtl_name $startpoint] [rtl_name $endpoint]"
  if {[lsearch -exact $seen $key] >= 0} {
    continue
  }
  lappend seen $key
  lappend worst [list $slack [rtl_name $startpoint] [rtl_name $endpoint] $depth]
  if {[llength $worst] == $option(paths)} {
    break
  }
}

# Summary: counts from the results, macros from the netlist
set channel [open $out/results.rpt r]
set results [read $channel]
close $channel
regexp -line {^cells (\d+)} $results -> cells
regexp -line {^registers (\d+)} $results -> registers
if {![regexp -line {^worst slack (\S+)} $results -> wns]} {
  set wns none
}
if {![regexp -line {^total negative slack (\S+)} $results -> tns]} {
  set tns none
}
set macros [llength [get_cells -quiet -filter {is_macro == true} *]]

set channel [open $out/summary.txt w]
puts $channel "top $top"
puts $channel "cells $cells"
puts $channel "registers $registers"
puts $channel "macros $macros"
puts $channel "wns_estimate $estimate_wns"
puts $channel "wns_netlist $wns"
puts $channel "tns_netlist $tns"
foreach path $worst {
  puts $channel "path [join $path { }]"
}
close $channel
