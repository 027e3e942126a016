# Clearwater-OLT unit constraints, one 360 MHz clock, times in ps

set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# port drive and load
# Every port of a unit faces another unit inside the chip, so we drive inputs
# with the platform's smallest standard buffer and load outputs with about four
# gate inputs and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# input delays
# The driving unit launches from a register and may spend up to 30% of the
# cycle in logic and wire before our port (833 ps). The earliest change is the
# clock-to-output of that register at the fast corner, about 34 ps, taken as 30.
set_input_delay -clock clk -max 833 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs

# output delays
# The receiving unit keeps 30% of the cycle for its own input logic and setup,
# so our outputs must settle by 70% of the period. For hold the receiving
# register needs under 10 ps at the fast corner, and we add 10 ps for skew
# between the two units, so outputs must not change before 20 ps.
set_output_delay -clock clk -max 833 [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# RAM wrapper pins
# Synthesis keeps the RAM wrappers as black boxes, which have no timing of
# their own. We time their pins like the platform's fakeram macros: read data
# is out 218 ps after the clock, and address, enables and write data are due
# 50 ps before it.
set ram_cells [get_cells -hierarchical -quiet -filter "ref_name =~ cw_ram_*"]
if {[llength $ram_cells] > 0} {
  set ram_inputs [get_pins -quiet -of_objects $ram_cells -filter "direction == input && name != clk"]
  set ram_outputs [get_pins -quiet -of_objects $ram_cells -filter "direction == output"]
  set_max_delay -to $ram_inputs [expr {$clock_period - 50}]
  set_max_delay -from $ram_outputs [expr {$clock_period - 218}]
}

# reset release
# The reset net has no buffer tree before placement, so synthesis does not
# time its recovery paths. Layout sets TIME_RESET to time them once the tree is
# built.
if {![info exists ::env(TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
