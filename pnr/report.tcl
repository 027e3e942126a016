# Sign-off figures of one unit's layout, read from the flow's results

set misses {}

proc fail {message} {
  puts stderr "report: $::env(PNR_UNIT): $message"
  exit 1
}

proc need_file {path} {
  if {![file isfile $path]} {
    fail "missing $path"
  }
  return $path
}

# Metrics files hold one "key": value pair a line between the braces; any
# other line is refused rather than skipped.
proc read_metrics {path} {
  set handle [open [need_file $path] r]
  set metrics [dict create]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || $line eq "\{" || $line eq "\}"} {
      continue
    }
    if {![regexp {^"([^"]+)":\s*(.*?),?$} $line -> key value]} {
      close $handle
      fail "cannot parse a line of $path: $line"
    }
    dict set metrics $key [string trim $value "\""]
  }
  close $handle
  return $metrics
}

proc metric {metrics key path} {
  if {![dict exists $metrics $key]} {
    fail "no $key in $path"
  }
  set value [dict get $metrics $key]
  if {![string is double -strict $value]} {
    fail "$key in $path is not a number: $value"
  }
  return $value
}

# flow metrics
set route_json $::env(PNR_LOGS)/5_2_route.json
set final_json $::env(PNR_LOGS)/6_report.json
set route [read_metrics $route_json]
set final [read_metrics $final_json]
set drc [metric $route detailedroute__route__drc_errors $route_json]
set cells [metric $final finish__design__instance__count__stdcell $final_json]
set macros [metric $final finish__design__instance__count__macros $final_json]
set cell_area [metric $final finish__design__instance__area__stdcell $final_json]
set macro_area [metric $final finish__design__instance__area__macros $final_json]
set die_area [metric $final finish__design__die__area $final_json]

# The router's DRC report is empty when it has nothing to report; each
# violation it lists starts with "violation type".
set handle [open [need_file $::env(PNR_REPORTS)/5_route_drc.rpt] r]
set drc_listed [regexp -all -line {^\s*violation type} [read $handle]]
close $handle
if {$drc != 0 || $drc_listed != 0} {
  lappend misses "DRC $drc"
}

# design and parasitics, each corner with its own cells
define_corners WC BC
foreach lib $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db [need_file $::env(PNR_RESULTS)/6_final.odb]
read_sdc [need_file $::env(PNR_RESULTS)/6_final.sdc]
read_spef [need_file $::env(PNR_RESULTS)/6_final.spef]
set_propagated_clock [all_clocks]

# routing
# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$unrouted != 0} {
  lappend misses "$unrouted nets unrouted"
}

# timing, in ps
set timing {}
foreach corner {WC BC} {
  set scene [sta::find_corner $corner]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    if {$worst < 0} {
      lappend misses "$check $corner [format %.1f $worst] ps"
    }
    lappend timing "${check}_$corner [format %.1f $worst]/[format %.1f $total]"
  }
}

# equivalence status of the routed netlist
set handle [open [need_file $::env(PNR_EQUIVALENCE)] r]
set status [string trim [read $handle]]
close $handle
if {$status eq "0"} {
  set equivalence proved
} else {
  set equivalence "failed($status)"
  lappend misses "equivalence exit $status"
}

set handle [open [need_file $::env(PNR_SECONDS)] r]
set seconds [string trim [read $handle]]
close $handle

set line [format "%-10s cells %s macros %s area %.0f (macros %.0f) die %.0f um2 %s DRC %s unrouted %s equivalence %s %s s" \
  $::env(PNR_UNIT) [expr {int($cells)}] [expr {int($macros)}] [expr {$cell_area + $macro_area}] $macro_area \
  $die_area [join $timing " "] [expr {int($drc)}] $unrouted $equivalence $seconds]
if {[llength $misses] > 0} {
  append line "  MISS: [join $misses {, }]"
}
set handle [open $::env(PNR_SUMMARY) w]
puts $handle $line
close $handle
puts $line
if {[llength $misses] > 0} {
  exit 1
}
