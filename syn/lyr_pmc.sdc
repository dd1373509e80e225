# ============================================================================
# lyr_pmc.sdc : 400 MHz timing constraints, times in ps
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period   2500
set clk_port     [get_ports clk]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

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

set_input_delay  -clock clk -max $io_max_delay $data_inputs
set_input_delay  -clock clk -min $io_min_delay $data_inputs

# The synchronous reset comes from the SoC's reset synchronizer, a flop placed
# beside the block, so it takes 10% of the cycle outside. Its fanout to every
# flop of the block is left to the buffering of the layout flow.
set_input_delay  -clock clk -max [expr {0.10 * $clk_period}] $reset_port
set_input_delay  -clock clk -min $io_min_delay $reset_port
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]
