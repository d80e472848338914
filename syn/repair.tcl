# Timing repair with room for hold buffers

# Let timing repair insert as many buffers as the unit has cells. A unit laid
# out alone sees its inputs arrive from the port with no clock tree ahead of
# them, so every bit that enters a register-file macro needs hold buffers, and
# the small units (kac_rob, kac_keyq) reach the stock cap of 20 percent.
if {[info commands kac_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper kac_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    kac_stock_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
