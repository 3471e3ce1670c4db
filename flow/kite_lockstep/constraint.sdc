# kite_lockstep timing: one 50 MHz clock; port budget of the specification's
# "Timing and implementation": inputs 6 ns after the edge, outputs 6 ns before it.
set clk_period 20.0
set io_delay 6.0
create_clock -name clk -period $clk_period [get_ports clk]
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
# Hold: every driver and receiver of these ports is a flop of this clock. An
# input may change right at the edge (minimum 0 ns, the driver's clock-to-q not
# counted), and an output must stay until the receiving flop's hold time after
# it: a sky130hd dfxtp's hold is at most 0.05 ns at a short route's slews at
# either corner, taken as 0.1 ns.
set input_min_delay 0.0
set output_min_delay -0.1
set_input_delay -max $io_delay -clock clk $non_clock_inputs
set_input_delay -min $input_min_delay -clock clk $non_clock_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
# No exception: the block has no asynchronous input, and the feed-through
# paths (pri_in to shd_in at DELAY 0, the register read) are timed in full.

# Environment. The cores and the bus are standard-cell logic of the same
# library: a small buffer drives each input, so input slew and the input
# pins' load are timed as they will be on the chip.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X $non_clock_inputs
# 0.02 pF stands for a few fan-out gates and a short route on each output.
set_load 0.02 [all_outputs]
# Setup uncertainty covers the clock source's jitter and the skew left after
# clock-tree synthesis; hold uncertainty covers skew only, hence smaller.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
# Before clock-tree synthesis the clock is ideal; its edge gets the slew a
# built tree is expected to deliver. Once the clock is propagated the real
# slew replaces it.
set_clock_transition 0.15 [get_clocks clk]
