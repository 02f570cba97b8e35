# CLOCK
# 575 MHz at the slow corner. Times are in ps, the unit of the ASAP7 libraries.
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and skew that the ideal clock of synthesis does not see.
set_clock_uncertainty -setup 35 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT TIMING
# Every port has its own minimum and maximum delay, all relative to clk.

# Port delays count from the clock's arrival at one flop of this unit
# (-reference_pin), because the neighbouring units' flops sit on the same
# clock tree in the block. While the clock is ideal that arrival is 0. After
# the clock tree it is the tree's latency at each corner (about 250 ps at the
# slow corner on the host unit), which the ports would otherwise not see, so
# every input would miss hold by it and take a chain of hold buffers. A
# virtual clock cannot stand in here, because its one latency would span both
# corners. The flop is the first register clock pin named CLK, which leaves
# out the RAM macros, whose clock pins the tree reaches far earlier.
set port_reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match "*/CLK" [get_full_name $pin]]} {
        set port_reference $pin
        break
    }
}
if {$port_reference eq ""} {
    error "no flop clock pin to time the ports against"
}

# Inputs are launched by flops of the neighbouring block, which may spend up
# to 30 % of the period in clock-to-output and wiring.
set input_max_delay  [expr {0.30 * $clock_period}]

# The earliest input change is a neighbouring flop's clock-to-output with no
# logic after it, about 5 % of the period, and hold at the ports rests on it.
set input_min_delay  [expr {0.05 * $clock_period}]

# Outputs go to flops of the neighbouring block, which keeps 30 % of the
# period for its wiring, input logic and setup.
set output_max_delay [expr {0.30 * $clock_period}]

# The neighbouring block's shortest path from an output to its flop, less
# that flop's hold time, is taken as 2 % of the period. A small figure keeps
# the hold check at the outputs close to a direct flop-to-flop connection.
set output_min_delay [expr {0.02 * $clock_period}]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $input_max_delay -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min $input_min_delay -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max_delay -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min_delay -clock clk -reference_pin $port_reference [all_outputs]

set_input_delay -max $input_max_delay -clock clk -reference_pin $port_reference [get_ports rst_n]
set_input_delay -min $input_min_delay -clock clk -reference_pin $port_reference [get_ports rst_n]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# rst_n asserts asynchronously and is released through the two-flop reset
# synchronizer, so no path from the port is a timed path.
set_false_path -from [get_ports rst_n]
