# Repair without the flow's cap of 20% added buffers. The input minimum delay
# stands for a driving flop with no clock latency, so after the clock tree
# nearly every input that reaches a flop directly misses hold at BC, and its
# repair takes more buffers than the cap allows in the smaller units.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent 100 {*}$args
}
