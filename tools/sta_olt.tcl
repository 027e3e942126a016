# Timing of the stitched whole block in OpenSTA: the top's own netlist with
# each unit's netlist from its run alone, timed as one design with the paths
# that cross unit borders. Run as `sta -no_init -exit sta_olt.tcl` with
# STA_LIBS, STA_NETLISTS, STA_SDC, STA_TOP and STA_OUT in the environment.
# The clock is ideal and wires have no load beyond the pins they reach. The
# RAM boxes have no model here, so paths into and out of them are left to the
# unit runs, which time them against the fakeram figures.

foreach key {STA_LIBS STA_NETLISTS STA_SDC STA_TOP STA_OUT} {
  if {![info exists ::env($key)]} {
    error "sta_olt.tcl: $key is not set"
  }
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Reset release. The synchronized reset reaches every register of the block
# over a net that has no buffer tree before placement, so its paths are left
# to layout, as the constraints leave those of the reset input.
if {![info exists ::env(TIME_RESET)]} {
  set reset_sync [get_cells -quiet -hierarchical *rst_sync*]
  if {[llength $reset_sync] == 0} {
    error "sta_olt.tcl: no reset synchronizer found"
  }
  set_false_path -from $reset_sync
}

set out $::env(STA_OUT)
report_checks -path_delay max -group_path_count 2000 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/sta_paths.rpt
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 \
  -format end -digits 1 > $out/sta_endpoints.rpt
set handle [open $out/sta_summary.txt w]
puts $handle "slack_ideal [format %.0f [sta::worst_slack -max]]"
puts $handle "tns [format %.0f [sta::total_negative_slack -max]]"
close $handle
