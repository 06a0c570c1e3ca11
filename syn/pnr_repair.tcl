# Timing repair budget

# Let hold repair buffer every flopped input. The ports' minimum input delay
# of 50 ps lies below the clock tree's insertion delay, so each input bit that
# feeds a flop needs hold buffers, and the wide units run out of the default
# budget of 20 % of their instances.
if {[llength [info procs mcb_repair_timing_helper]] == 0} {
  rename repair_timing_helper mcb_repair_timing_helper
  proc repair_timing_helper {args} {
    mcb_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
