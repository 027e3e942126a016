# Layout constraints of every unit, one 360 MHz clock, times in ps

set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]

# The uncertainty is kept for jitter of the clock that feeds the block; the
# layout's own tree is propagated once it is built.
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# port drive and load
# Every port of a unit faces another unit inside the chip, so inputs are
# driven by the platform's smallest standard buffer and outputs carry about
# four gate inputs and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# data inputs
# Max: the driving unit launches from a register and may spend up to 30% of
# the cycle in logic and wire before our port (833 ps).
# Min: the earliest change is that register's clock-to-output at the fast
# corner, about 34 ps, taken as 30.
set_input_delay -clock clk -max 833 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs

# reset input
# These replace the data figures above on rst_n.
# Max: rst_n comes from the block's reset synchronizer, whose output crosses
# the chip to every unit, so it gets half the cycle (1,389 ps).
# Min: that synchronizer's clock-to-output at the fast corner, as for data.
set_input_delay -clock clk -max 1389 [get_ports rst_n]
set_input_delay -clock clk -min 30 [get_ports rst_n]

# outputs
# Max: the receiving unit keeps 30% of the cycle for its own input logic and
# setup, so our outputs must settle by 70% of the period.
# Min: the receiving register needs under 10 ps of hold at the fast corner,
# and 10 ps more cover skew between the two units, so outputs must not change
# before 20 ps after the edge.
set_output_delay -clock clk -max 833 [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
