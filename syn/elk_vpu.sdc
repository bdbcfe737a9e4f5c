# CLOCK
# 360 MHz, times in picoseconds
set clk_period 2778
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port

# The registers beside the block in the SoC, on the same clock. The SoC's tree reaches them 450 ps
# after clk_i, about the insertion delay of the block's own tree at the fast corner. Port delays
# counted from clk_i would leave every input a hold requirement of the whole insertion delay,
# which hold repair paid for with buffers on all input paths. One latency serves both corners, so
# at the slow corner, where the block's tree is slower, inputs still get some hold buffers.
create_clock -name port_clk -period $clk_period
set_clock_latency -source 450 [get_clocks port_clk]
set_clock_uncertainty -setup 60 [get_clocks {clk port_clk}]
set_clock_uncertainty -hold 20 [get_clocks {clk port_clk}]

# PORT BUDGETS
# Logic outside the block takes 40% of the period at each port, so an input has 60% left to reach
# a register and a path straight through the block has 20%. The minimum delays leave the
# receiver a small hold requirement at outputs.
set io_max [expr {0.40 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_min [expr {-0.02 * $clk_period}]

set async_inputs [get_ports -quiet {rst_ni qreqn_i}]
set inputs [delete_from_list [all_inputs] $clk_port]
set data_inputs [delete_from_list $inputs $async_inputs]

set_input_delay -max $io_max -clock port_clk $inputs
set_input_delay -min $in_min -clock port_clk $inputs
set_output_delay -max $io_max -clock port_clk [all_outputs]
set_output_delay -min $out_min -clock port_clk [all_outputs]

# PORT-TO-PORT PATHS
# Only the command valid and PSEL may reach an output without a register, and only qactive_o.
# These paths take both budgets above and keep 20% of the period for the block. The layout
# report fails on any other port-to-port path.

# ASYNCHRONOUS INPUTS
# The reset and the Q-channel request enter two-flop synchronizers, and a block-level reset is
# buffered only after placement, so no path from them is timed against the clock.
set_false_path -from $async_inputs

# The synchronized reset is one unbuffered net until placement repairs it, so recovery and removal
# at the register pins are left out here. The layout flow times them again from clock tree
# synthesis on (syn/time_resets.tcl).
set_false_path -to [all_registers -async_pins]

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
