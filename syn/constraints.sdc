# CLOCK
set clock_period 1876
set clock_port [get_ports clk_i]
create_clock -name clk -period $clock_period $clock_port

# PORT DELAYS
# Every unit port faces a flop of a neighbouring unit, so the logic outside
# gets 30% of the period on each side. The minimum values stand for the fastest
# clock-to-output of a driving flop and the hold of a receiving one.
set input_max  [expr {0.30 * $clock_period}]
set input_min  25
set output_max [expr {0.30 * $clock_period}]
set output_min -15

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
