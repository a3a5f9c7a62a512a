# Hold buffer cap for timing repair
# Port minimum delays are taken against the ideal clock, so every input that
# goes straight into a register or macro needs about one clock insertion delay
# (some 200 ps at BC) of hold buffers. The flow stops at 20 % of the
# instances, which a unit with wide registered buses reaches, so we allow more.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent $::env(PNR_MAX_BUFFER_PERCENT)
}
