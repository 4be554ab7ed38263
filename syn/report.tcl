set_cmd_units -time ps

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set lines {}

# cells and area, physical-only cells left out
set cells 0
set area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    lappend macros "[$inst getName] [$master getName]"
  }
}
lappend lines "cells $cells"
lappend lines "area [format %.1f $area]"
lappend lines "macros [llength $macros]"
foreach macro [lsort $macros] {
  lappend lines "macro $macro"
}

# worst slack of each corner
foreach corner $::env(CORNERS) {
  lappend lines "setup $corner [format %.1f [worst_slack -max -corner $corner]]"
  lappend lines "hold $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# Every signal net of two or more pins must carry a wire, so a net whose pins
# only touch would be counted as unrouted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
lappend lines "nets $nets"
lappend lines "unrouted $unrouted"
lappend lines "routed [expr { [design_is_routed] ? "yes" : "no" }]"

set channel [open $::env(REPORTS_DIR)/6_signoff.txt w]
puts $channel [join $lines "\n"]
close $channel
