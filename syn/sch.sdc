# Schooner-CHE timing constraints, ASAP7 units (ps)

set clk_period 2500
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold uncertainty
# A hold check launches and captures on one clock edge, where jitter does not
# apply, so hold carries less uncertainty than setup.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# Every neighbour registers its side of a port, so a fifth of the period is
# left to the wire and its logic on each side.
set input_max [expr {$clk_period * 0.2}]
set output_max [expr {$clk_period * 0.2}]
set port_min 20
set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

# Port delays count from the clock at one register of the unit, not from the
# ideal clock. At the top level the neighbour on the far side of a port hangs
# on the same tree, so its launch and capture follow the tree's latency.
# Counted from the ideal clock, the 20 ps minimum made hold repair pad every
# input by the whole latency (up to 490 ps at WC), which the top level would
# not need. Before the tree the reference is ideal and nothing changes.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -max $input_max -clock clk -reference_pin $port_reference $inputs
set_input_delay -min $port_min -clock clk -reference_pin $port_reference $inputs
set_output_delay -max $output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $port_min -clock clk -reference_pin $port_reference [all_outputs]

# Reset
# At the top, rst_n only clears the reset synchronizer and its release is
# retimed to clk, so the port is not timed. The synchronizer's output tree
# stays timed. A unit built alone therefore has its reset release untimed.
set_false_path -from [get_ports rst_n]
