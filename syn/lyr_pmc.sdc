# ============================================================================
# lyr_pmc.sdc : 400 MHz timing constraints, times in ps
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period            2500
set clk_port              [get_ports clk]

set clk_setup_uncertainty 50
set clk_hold_uncertainty  10

create_clock -name clk -period $clk_period $clk_port

# Setup covers the clock jitter and, before the clock tree is built, an
# estimate of its skew. Hold compares two flops on the same edge, so jitter
# drops out and the propagated tree gives the skew. The hold figure covers
# only the spread of the tree that the corner libraries do not model.
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $clk_hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The SoC side gets 40% of the cycle on each side of every port, so the
# controller keeps 60% for its own input and output logic. Hold is checked
# against 5% of the cycle, the least the surrounding flops are expected to add.
set io_max_delay [expr {0.40 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

# The SoC balances its clock tree to the sinks of this block, as the
# interface specification requires in section 17.1 (Clock tree balance), so
# the flops that launch the inputs and capture the outputs are clocked with
# the flops inside at every corner. Port delays therefore count from the clock at one
# sink of the block's own tree. A virtual clock cannot do this, because its
# latency is one value for both corners while the routed tree spans 270 to
# 321 ps at WC and 155 to 187 ps at BC. Timed that way at WC, the inputs
# were launched 90 to 150 ps before their capture in the estimate that steers
# the hold repair, which then padded almost every act_count bit.
#
# The proxy's first pending flag sits beside the act_count capture bank. Its
# name is the synthesized one, so a change of its reset or enable renames it
# and stops the layout flow here.
set soc_reference_sink [get_pins {u_proxy.u_capture.pending_q[0]$_SDFFE_PP0P_/CLK}]
if {[llength $soc_reference_sink] != 1} {
  error "lyr_pmc.sdc: the reference sink of the port delays is missing"
}

# A SoC flop may sit anywhere in the spread of the tree, so the hold budgets
# lose and the setup budgets gain the routed spread of the slow corner (51
# and 58 ps on two layouts of this RTL). It must follow the tree when the
# tree changes.
set soc_tree_spread 60

set port_max_delay [expr {$io_max_delay + $soc_tree_spread}]
set port_min_delay [expr {$io_min_delay - $soc_tree_spread}]

set reset_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]

set_input_delay  -clock clk -reference_pin $soc_reference_sink -max $port_max_delay $data_inputs
set_input_delay  -clock clk -reference_pin $soc_reference_sink -min $port_min_delay $data_inputs

# The synchronous reset comes from the SoC's reset synchronizer, a flop placed
# beside the block, so it takes 10% of the cycle outside. Its fanout to every
# flop of the block is left to the buffering of the layout flow.
set reset_max_delay [expr {0.10 * $clk_period + $soc_tree_spread}]

set_input_delay  -clock clk -reference_pin $soc_reference_sink -max $reset_max_delay $reset_port
set_input_delay  -clock clk -reference_pin $soc_reference_sink -min $port_min_delay  $reset_port

set_output_delay -clock clk -reference_pin $soc_reference_sink -max $port_max_delay [all_outputs]
set_output_delay -clock clk -reference_pin $soc_reference_sink -min $port_min_delay [all_outputs]
