set check_file $::env(REPORTS_DIR)/layout_checks.txt
set checks [open $check_file w]
set failed 0

proc record {channel text} {
  puts $text
  puts $channel $text
}

record $checks "layout checks of $::env(DESIGN_NAME)"

# size
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
record $checks [format "die size %.1fx%.1f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
set logic_count 0
set macro_count 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macro_count
  } elseif {[$master getType] eq "CORE"} {
    incr logic_count
  }
}
record $checks "cells $logic_count"
record $checks "flip-flops [llength [all_registers -cells -edge_triggered]]"
record $checks "macros $macro_count"

# setup and hold at every corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  record $checks [format "setup slack %s %.1f" $corner $setup]
  record $checks [format "hold slack %s %.1f" $corner $hold]
  if {$setup < 0 || $hold < 0} {
    set failed 1
  }
}

# routing, counting signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
record $checks "unrouted nets $unrouted"
if {$unrouted > 0 || ![design_is_routed]} {
  set failed 1
}
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  record $checks "router drc violations $violations"
  if {$violations > 0} {
    set failed 1
  }
} else {
  record $checks "router drc report missing"
  set failed 1
}

if {$failed} {
  record $checks "result: fail"
} else {
  record $checks "result: pass"
}
close $checks
