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

# Inputs are taken to arrive 30 % of the period after the clock, as from a
# neighbouring flop with some logic and wiring after it.
set input_max_delay  [expr {0.30 * $clock_period}]

# The earliest input change is the clock-to-output of the fastest flop that
# synthesis may use, at the fast corner and with no logic after it: 22.3 ps
# for the SLVT DFFHQNx1 at its lightest load and input slew. Hold at the
# inputs rests on 20 ps.
set input_min_delay  20

# An output leaves 30 % of the period to the neighbouring block's wiring,
# input logic and setup. The two maximum figures are not one budget: an
# output may arrive up to 70 % of the period after the clock, later than the
# 30 % that the neighbour's input is credited with, so no unit run times a
# path through two units whole.
set output_max_delay [expr {0.30 * $clock_period}]

# Every output must hold until the earliest change that the neighbouring
# unit's inputs are credited with, so the minimum output delay is the
# negative of the minimum input delay. An output then changes no earlier
# than 20 ps plus the hold uncertainty after the clock, and a flop that
# drives it directly may need a hold buffer.
set output_min_delay [expr {-$input_min_delay}]

# A unit's rst_n is the reset synchronizer's output, released in step with
# clk, so it is timed as a data input and its release is checked for
# recovery and removal at the clear pin of every flop it reaches.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max_delay -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min $input_min_delay -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max_delay -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min_delay -clock clk -reference_pin $port_reference [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# At a block top rst_n reaches only the two flops of the reset synchronizer,
# and clears them asynchronously while they resolve a release that may fall
# anywhere in the period, so those paths are false. A unit has no
# synchronizer, and every path from its rst_n stays timed.
set reset_sync_flops [get_cells -quiet {u_reset_sync.*}]
if {[llength $reset_sync_flops] > 0} {
    set_false_path -from [get_ports rst_n] -to $reset_sync_flops
}
