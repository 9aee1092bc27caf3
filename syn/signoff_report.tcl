# Sign-off figures of a finished layout, one "name value" line each

set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Setup and hold by corner. The slack is printed to 0.1 ps, so whether it is
# negative is decided here on the unrounded figure: -0.04 ps prints as 0.0.
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner_name -path_delay $delay -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $signoff_file "${check}_slack_$corner_name none"
      puts $signoff_file "${check}_negative_$corner_name none"
    } else {
      set slack [[lindex $paths 0] slack]
      puts $signoff_file "${check}_slack_$corner_name [sta::format_time $slack 1]"
      puts $signoff_file "${check}_negative_$corner_name [expr {$slack < 0.0 ? 1 : 0}]"
    }
  }
}

# Routing
# A signal net with two or more terminals and no wire is unrouted.
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "signal_nets $signal_nets"
puts $signoff_file "unrouted_nets $unrouted"
# A net with some wire can still stop short of a pin, which the count above
# does not see: the database's own check follows every wire to every pin.
puts $signoff_file "open_nets_found [expr {[design_is_routed -verbose] ? 0 : 1}]"

# Cells and area, physical-only cells left out
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $signoff_file "cells $cells"
puts $signoff_file [format "cell_area_um2 %.1f" $area]

close $signoff_file
