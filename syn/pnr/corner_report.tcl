# Worst slacks per corner and routing counts of the final layout

proc worst_slack_at {corner path_delay} {
  set paths [find_timing_paths -corner [sta::find_corner $corner] \
    -path_delay $path_delay -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  set worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return [format %.1f $worst]
}

set block [ord::get_db_block]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"
            && [$master getType] ne "ENDCAP" && [$master getType] ne "CORE_SPACER"} {
    incr cells
  }
}

set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]

set file [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $file "cells $cells"
puts $file "macros $macros"
puts $file "core_area_um2 [format %.1f $core_area]"
puts $file "unrouted_nets $unrouted"
foreach corner {WC BC} {
  puts $file "setup_$corner [worst_slack_at $corner max]"
  puts $file "hold_$corner [worst_slack_at $corner min]"
}
close $file

foreach corner {WC BC} {
  foreach path_delay {max min} {
    report_checks -corner $corner -path_delay $path_delay -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/6_${corner}_${path_delay}.rpt
  }
}
