# Hold repair with a larger buffer budget

# Raise the hold repair's buffer limit
# A unit laid out alone gets its inputs 50 ps after the clock edge at the port,
# while its registers see the clock a whole tree later, so nearly every input
# path needs hold buffers. In the units with the widest ports and the most
# register-file pins the repair stopped at its default limit of a fifth of the
# cells and left hold short. The wrapper is installed once, because the flow
# sources its hooks at more than one step.
if {[info commands bza_repair_timing_base] eq ""} {
  rename repair_timing bza_repair_timing_base
  proc repair_timing {args} {
    bza_repair_timing_base -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
  }
}
