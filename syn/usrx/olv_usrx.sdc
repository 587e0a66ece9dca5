# Upstream burst receiver timing constraints: one clock at 311.04 MHz, times in picoseconds

set clk_period 3215

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
#
# The neighbouring blocks launch and capture on the same clock. We give them a fifth of the period
# for their own logic on the late side. On the early side an input can come straight from a
# register at the fast corner (clock-to-Q about 30 ps) and is not credited with the neighbour's
# clock tree. An output can go straight into a register, whose hold time of about 25 ps at the
# fast corner makes the negative minimum.
set input_max [expr {$clk_period * 0.2}]
set input_min 30
set output_max [expr {$clk_period * 0.2}]
set output_min -25

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Asynchronous reset
#
# rst_n only clears the two registers of the reset synchronizer, which release the rest of the
# block two edges after it rises. Its release may land anywhere in the cycle, so the path from the
# port is not timed. The synchronized reset behind it is timed like any other net.
set_false_path -from [get_ports rst_n]
