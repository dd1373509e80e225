# ============================================================================
# lyr_pmc.sdc : 400 MHz timing constraints, times in ps
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period            2500
set clk_port              [get_ports clk]

# SoC flops on the far side of the ports
set soc_latency_early     240
set soc_latency_late      300
set clk_tree_estimate     270

set clk_setup_uncertainty 50
set clk_hold_uncertainty  10

create_clock -name clk -period $clk_period $clk_port

# Before the clock tree is built, clk takes the middle of the slow-corner tree
# as ideal latency, so that port paths are not timed against a virtual launch
# a whole tree after their capture. The propagated tree replaces it from the
# clock tree step on.
set_clock_latency $clk_tree_estimate [get_clocks clk]

# The SoC balances its clock tree to the sinks of this block, as the
# interface specification requires in section 17.1 (Clock tree balance), so
# at each corner the flops that launch the inputs and capture the outputs see
# about the insertion delay of the flops inside. They run on a virtual clock with
# that source latency. One pair of values serves both corners, so it is the
# routed spread of the slow corner (241 to 293 ps). At the fast corner both
# trees are about 100 ps shorter. The inputs then meet hold on their 125 ps
# minimum delay alone, and the late value makes output hold pessimistic.
# Launched at the clock pin instead, every input path would be padded by a
# whole tree of hold buffers.
create_clock -name clk_soc -period $clk_period
set_clock_latency -source -early $soc_latency_early [get_clocks clk_soc]
set_clock_latency -source -late  $soc_latency_late  [get_clocks clk_soc]

# Setup covers the clock jitter and, before the clock tree is built, an
# estimate of its skew. Hold compares two flops on the same edge, so jitter
# drops out and the propagated tree gives the skew. The hold figure covers
# only the spread of the tree that the corner libraries do not model.
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks {clk clk_soc}]
set_clock_uncertainty -hold  $clk_hold_uncertainty  [get_clocks {clk clk_soc}]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The SoC side gets 40% of the cycle on each side of every port, so the
# controller keeps 60% for its own input and output logic. Hold is checked
# against 5% of the cycle, the least the surrounding flops are expected to add.
set io_max_delay [expr {0.40 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

set reset_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]

set_input_delay  -clock clk_soc -max $io_max_delay $data_inputs
set_input_delay  -clock clk_soc -min $io_min_delay $data_inputs

# The synchronous reset comes from the SoC's reset synchronizer, a flop placed
# beside the block, so it takes 10% of the cycle outside. Its fanout to every
# flop of the block is left to the buffering of the layout flow.
set_input_delay  -clock clk_soc -max [expr {0.10 * $clk_period}] $reset_port
set_input_delay  -clock clk_soc -min $io_min_delay $reset_port
set_output_delay -clock clk_soc -max $io_max_delay [all_outputs]
set_output_delay -clock clk_soc -min $io_min_delay [all_outputs]
