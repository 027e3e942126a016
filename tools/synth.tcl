# Unit synthesis and timing at the slow corner
# Words: top=T filelist=F out=DIR sdc=FILE libs="..." lefs="..." dont_use="..."
#        params="N=V .." blackboxes="..." keep="modules" goal=balanced|speed threads=N

foreach word $argv {
  set eq [string first = $word]
  set arg([string range $word 0 [expr {$eq - 1}]]) [string range $word [expr {$eq + 1}] end]
}
foreach key {top filelist out sdc libs} {
  if {![info exists arg($key)]} {
    error "synth.tcl: missing $key="
  }
}
foreach {key default} {lefs "" dont_use "" params "" blackboxes "" keep "" goal balanced threads 2} {
  if {![info exists arg($key)]} {
    set arg($key) $default
  }
}

# file list
# Lists name files relative to themselves and nest with -F, as the simulator reads them.
proc read_list {path sources_var incdirs_var} {
  upvar $sources_var sources
  upvar $incdirs_var incdirs
  set dir [file dirname [file normalize $path]]
  set handle [open $path r]
  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$} [read $handle] ""]]
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      read_list [file join $dir [lindex $words $i]] sources incdirs
    } elseif {[string match +incdir+* $word]} {
      foreach inc [lrange [split $word +] 2 end] {
        if {$inc ne ""} {
          lappend incdirs [file normalize [file join $dir $inc]]
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: $path: option $word is not handled"
    } else {
      lappend sources [file normalize [file join $dir $word]]
    }
  }
}

set sources {}
set incdirs {}
read_list $arg(filelist) sources incdirs

# libraries
set_thread_count $arg(threads)
read_liberty -dont_use $arg(dont_use) $arg(libs)
if {$arg(lefs) ne ""} {
  read_lef $arg(lefs)
}

# design
set options [list -top $arg(top) -ignore_assertions -boxes_by_parameters]
foreach inc [lsort -unique $incdirs] {
  lappend options -include $inc
}
foreach param $arg(params) {
  lappend options -parameter $param
}
foreach box $arg(blackboxes) {
  lappend options -blackbox $box
}
read_rtl {*}$options {*}$sources
# modules kept apart are reported on their own in cells.rpt
if {$arg(keep) ne ""} {
  set_keep_hierarchy {*}$arg(keep)
}
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $arg(sdc)

synthesize -goal $arg(goal)

# results
file mkdir $arg(out)
write_netlist $arg(out)/$arg(top).v
report_results > $arg(out)/results.rpt
report_cell_usage > $arg(out)/cells.rpt
report_estimate > $arg(out)/estimate.rpt
report_checks -path_count 2000 -format full > $arg(out)/paths.rpt
report_checks -path_count 400 -format end > $arg(out)/endpoints.rpt

# RAM pins
# Paths into and out of the RAM boxes are reported apart, so that their
# timing model can be read beside the slack.
set ram_cells [get_cells -hierarchical -quiet -filter "ref_name =~ cw_ram_*"]
set ram_pins [get_pins -quiet -of_objects $ram_cells -filter "name != clk"]
if {[llength $ram_pins] > 0} {
  report_checks -through $ram_pins -path_count 20 -format full > $arg(out)/ram_paths.rpt
}

# summary
# Paths are grouped by bus, without bit indexes, so that the three listed are
# three different paths rather than bits of one bus.
proc bus_name {pin} {
  regsub {/[A-Za-z0-9_]+$} $pin "" pin
  regsub {\$_[A-Z0-9_]+_$} $pin "" pin
  regsub -all {\[[0-9]+\]} $pin "" pin
  return $pin
}

set handle [open $arg(out)/paths.rpt r]
set paths {}
set end ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
    set start ""
    set depth 0
  } elseif {[regexp {^Startpoint ([^,\s]+)} $line -> start]} {
  } elseif {[regexp {/CLK -> } $line]} {
  } elseif {[regexp { -> \S+ \(\S+\)} $line]} {
    incr depth
  } elseif {$end ne "" && [regexp -nocase {slack \((met|violated)\)} $line]} {
    lappend paths [list $slack [bus_name $start] [bus_name $end] $depth]
    set end ""
  }
}
close $handle
if {[llength $paths] == 0} {
  error "synth.tcl: no timed path in the path report"
}

set summary [open $arg(out)/summary.txt w]
puts $summary "top $arg(top)"
puts $summary "params $arg(params)"
set handle [open $arg(out)/results.rpt r]
set results [read $handle]
close $handle
foreach key {cells registers} {
  if {![regexp -line "^$key (\\d+)" $results -> count]} {
    error "synth.tcl: no $key in the results report"
  }
  puts $summary "$key $count"
}
set handle [open $arg(out)/estimate.rpt r]
set estimate_slack ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from .*, slack (\S+)$} $line -> path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
    }
  }
}
close $handle
if {$estimate_slack eq ""} {
  error "synth.tcl: no path in the layout estimate"
}
puts $summary "slack_estimate [format %.0f $estimate_slack]"
puts $summary "slack_ideal [format %.0f [worst_slack -max]]"
puts $summary "ram_boxes [llength $ram_cells]"
if {[llength $ram_pins] > 0} {
  set ram_slack 1e30
  foreach pin $ram_pins {
    set pin_slack [get_property $pin slack_max]
    if {$pin_slack < $ram_slack} {
      set ram_slack $pin_slack
    }
  }
  puts $summary "ram_slack [format %.0f $ram_slack]"
}
set seen {}
set listed 0
foreach path $paths {
  lassign $path slack start end depth
  if {[lsearch -exact $seen "$start $end"] >= 0} {
    continue
  }
  lappend seen "$start $end"
  puts $summary "path [format %.0f $slack] $start $end $depth"
  incr listed
  if {$listed == 3} {
    break
  }
}
close $summary
