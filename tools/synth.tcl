# arguments: top, file list, SDC, output folder, threads, kept modules
# (comma-separated, or none), then the Liberty files with the cells first,
# because the first file sets the units

lassign $argv top file_list sdc_file out_dir threads kept_modules
set liberty_files [lrange $argv 6 end]
set path_count 200
set endpoint_count 50000
set all_endpoint_count 5000000
set summary_count 15

file mkdir $out_dir
set_thread_count $threads

# libraries
foreach liberty $liberty_files {
  read_liberty $liberty
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# sources
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle
read_rtl -top $top {*}$sources

foreach module [split $kept_modules ","] {
  if {$module ne "none"} {
    set_keep_hierarchy $module
  }
}

# registers keep their polarity so that the equivalence check can pair them
set_design_rules -same_polarity
read_sdc $sdc_file

synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count $path_count > $out_dir/paths.rpt
report_checks -path_count $endpoint_count -slack_max 0 -format end > $out_dir/endpoints.rpt
report_checks -path_count $all_endpoint_count -format end > $out_dir/all_endpoints.rpt

proc read_lines {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return [split $text "\n"]
}

# the paths of a report written with -format end, as slack, start and end
proc endpoint_paths {path} {
  set paths {}
  foreach line [read_lines $path] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> endpoint slack startpoint]} {
      lappend paths [list $slack $startpoint $endpoint]
    }
  }
  return $paths
}

# paths of the layout estimate, by module
set estimate_paths {}
foreach line [read_lines $out_dir/estimate.rpt] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> startpoint endpoint slack]} {
    lappend estimate_paths [list $slack $startpoint $endpoint]
  }
}
set estimate_paths [lsort -real -index 0 $estimate_paths]

# paths between units: kept units are flattened into names with a slash
# behind the instance, the engines count as one unit, and the registers of
# the top form a unit of their own
set boundary_paths {}
if {$kept_modules ne "none"} {
  set unit_registers [dict create]
  foreach register [all_registers] {
    set name [get_name $register]
    set slash [string first / $name]
    set unit [expr {$slash < 0 ? "" : [string range $name 0 [expr {$slash - 1}]]}]
    regsub {^g_engine\[[0-9]+\]} $unit {g_engine[*]} unit
    dict lappend unit_registers $unit $register
  }
  dict for {unit registers} $unit_registers {
    set others {}
    dict for {other other_registers} $unit_registers {
      if {$other ne $unit} {
        lappend others {*}$other_registers
      }
    }
    if {[llength $others] == 0} {
      continue
    }
    set report $out_dir/boundary.rpt
    report_checks -from $registers -to $others -path_count 200 -format end > $report
    lappend boundary_paths {*}[endpoint_paths $report]
  }
  file delete $out_dir/boundary.rpt
  set boundary_paths [lsort -real -index 0 $boundary_paths]
}

# logic depth of each reported path
set paths {}
set endpoint ""
foreach line [read_lines $out_dir/paths.rpt] {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> endpoint slack]} {
    set depth -1
    set startpoint ""
  } elseif {[regexp {^Startpoint (\S+),} $line -> startpoint]} {
  } elseif {[regexp {^\s+[-0-9.]+\s+[-0-9.]+ [v^]\s} $line]} {
    incr depth
  } elseif {$endpoint ne "" && [regexp -nocase {slack \((met|violated)\)} $line]} {
    lappend paths [list $slack $depth $startpoint $endpoint]
    set endpoint ""
  }
}

# counts
set cells [get_cells *]
set flop_count 0
set gate_count 0
set macro_count 0
foreach cell $cells {
  set reference [get_property $cell ref_name]
  if {[get_property $cell is_macro]} {
    incr macro_count
  } elseif {[string match "ICG*" $reference]} {
    incr gate_count
  } elseif {[string match "*DFF*" $reference]} {
    incr flop_count
  }
}

# worst slack, ideal clocks
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
set output_worst 1e30
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {$slack < $output_worst} {
    set output_worst $slack
  }
}
set worst [worst_slack -max]

# bits of one register or macro pin count as one path
proc signal_name {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$_[A-Za-z0-9_]+(/[A-Z]+)?$} $name {} name
  return $name
}
set depths {}
foreach path $paths {
  lassign $path slack depth startpoint endpoint
  set key "[signal_name $startpoint] -> [signal_name $endpoint]"
  if {![dict exists $depths $key]} {
    dict set depths $key $depth
  }
}

# paths of an endpoint report, worst first, grouped by start and end signal:
# key -> worst slack, endpoint count and the endpoint of the worst path
proc path_groups {paths} {
  set groups {}
  foreach path $paths {
    lassign $path slack startpoint endpoint
    set key "[signal_name $startpoint] -> [signal_name $endpoint]"
    if {![dict exists $groups $key]} {
      dict set groups $key [list $slack 0 $endpoint]
    }
    dict set groups $key [lreplace [dict get $groups $key] 1 1 \
      [expr {[lindex [dict get $groups $key] 1] + 1}]]
  }
  return $groups
}
set groups [path_groups [endpoint_paths $out_dir/endpoints.rpt]]
set all_paths [endpoint_paths $out_dir/all_endpoints.rpt]
set all_groups [path_groups $all_paths]
file delete $out_dir/all_endpoints.rpt

# every group of the design with its worst slack
set handle [open $out_dir/groups.rpt w]
puts $handle "paths with ideal clocks, one for each of [llength $all_paths] endpoints, grouped by start and end signal"
puts $handle "(worst slack ps, endpoints, start -> end)"
dict for {key value} $all_groups {
  lassign $value slack count
  puts $handle [format "%9.1f %7d  %s" $slack $count $key]
}
close $handle

# logic depth of the worst path of each group that is shown
proc path_depth {endpoint out_dir} {
  set group_file $out_dir/group.rpt
  if {[catch {report_checks -to [get_pins $endpoint] > $group_file}]
      && [catch {report_checks -to [get_ports $endpoint] > $group_file}]} {
    return -1
  }
  set depth -1
  foreach line [read_lines $group_file] {
    if {[regexp {^\s+[-0-9.]+\s+[-0-9.]+ [v^]\s} $line]} {
      incr depth
    }
  }
  file delete $group_file
  return $depth
}
foreach group_set [list $groups $all_groups] {
  set group_index 0
  dict for {key value} $group_set {
    if {$group_index == $summary_count} {
      break
    }
    incr group_index
    if {[dict exists $depths $key]} {
      continue
    }
    set depth [path_depth [lindex $value 2] $out_dir]
    if {$depth >= 0} {
      dict set depths $key $depth
    }
  }
}

# worst group ending in each unit, named as for the paths between units;
# an endpoint is a pin behind its cell or a port of the top
set unit_groups {}
dict for {key value} $all_groups {
  set cell [lindex $value 2]
  regsub {/[^/]+$} $cell {} cell
  set slash [string first / $cell]
  set unit [expr {$slash < 0 ? "(top)" : [string range $cell 0 [expr {$slash - 1}]]}]
  regsub {^g_engine\[[0-9]+\]} $unit {g_engine[*]} unit
  if {![dict exists $unit_groups $unit]} {
    dict set unit_groups $unit [list [lindex $value 0] $key]
  }
}

# summary
set summary [open $out_dir/summary.txt w]
proc say {channel text} {
  puts $text
  puts $channel $text
}
say $summary "synthesis summary of $top"
say $summary [format "  %-28s %d" "cells" [llength $cells]]
say $summary [format "  %-28s %d" "flip-flops" $flop_count]
say $summary [format "  %-28s %d" "clock gates" $gate_count]
say $summary [format "  %-28s %d" "macros" $macro_count]
say $summary [format "  %-28s %s" "clocks" [join $clock_names ", "]]
say $summary [format "  %-28s %.1f ps" "worst setup slack, ideal" $worst]
say $summary [format "  %-28s %.1f ps" "worst slack at outputs" $output_worst]
proc say_groups {channel group_set depths count} {
  set shown 0
  dict for {key value} $group_set {
    if {$shown == $count} {
      break
    }
    lassign $value slack endpoints
    set depth "-"
    if {[dict exists $depths $key]} {
      set depth [dict get $depths $key]
    }
    say $channel [format "  %9.1f %4s %6d  %s" $slack $depth $endpoints $key]
    incr shown
  }
}
say $summary "failing paths with ideal clocks (worst slack ps, cells on the worst path, endpoints, start -> end)"
say_groups $summary $groups $depths $summary_count
say $summary [format "  %d groups of failing endpoints in all" [dict size $groups]]
say $summary "worst paths with ideal clocks (worst slack ps, cells on the worst path, endpoints, start -> end)"
say_groups $summary $all_groups $depths $summary_count
say $summary [format "  %d groups of %d endpoints in all, listed in groups.rpt" \
  [dict size $all_groups] [llength $all_paths]]
say $summary "worst path ending in each unit, ideal clocks (worst slack ps, unit, start -> end)"
foreach unit [lsort [dict keys $unit_groups]] {
  lassign [dict get $unit_groups $unit] slack key
  say $summary [format "  %9.1f  %-20s %s" $slack $unit $key]
}
say $summary "worst paths of the layout estimate (slack ps, start -> end)"
foreach path [lrange $estimate_paths 0 [expr {$summary_count - 1}]] {
  lassign $path slack startpoint endpoint
  say $summary [format "  %9.1f  %s -> %s" $slack $startpoint $endpoint]
}
if {$kept_modules ne "none"} {
  say $summary "worst paths between units, ideal clocks (worst slack ps, start -> end)"
  set shown {}
  foreach path $boundary_paths {
    lassign $path slack startpoint endpoint
    set key "[signal_name $startpoint] -> [signal_name $endpoint]"
    if {[lsearch -exact $shown $key] >= 0} {
      continue
    }
    lappend shown $key
    say $summary [format "  %9.1f  %s" $slack $key]
    if {[llength $shown] == 10} {
      break
    }
  }
  if {[llength $boundary_paths] == 0} {
    say $summary "worst slack between units: none"
  } else {
    say $summary [format "worst slack between units: %.1f ps" [lindex $boundary_paths 0 0]]
  }
}
close $summary
