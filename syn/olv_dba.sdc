# Olivet-DBA timing constraints: one clock at 311.04 MHz, times in picoseconds

set clk_period 3215
set io_share 0.2

create_clock -name clk -period $clk_period [get_ports clk]

# Neighbouring blocks launch and capture on the same clock and take a fifth of the period
set_input_delay [expr {$clk_period * $io_share}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_share}] -clock clk [all_outputs]
