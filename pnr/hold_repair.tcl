# Hold repair with a wider buffer cap, run after the clock tree

# The flow repairs hold after the clock tree and after global routing, each
# time under repair_timing's default cap of buffers for 20% of the instances,
# and it has no variable for that cap. A part whose inputs must wait out the
# insertion delay of its own tree needs more, so we repair hold once more
# under PNR_HOLD_BUFFER_PERCENT and legalize the new buffers.
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
