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
# left to the wire and its logic on each side. No path may run from an input
# port straight to an output port, and the layout summary fails a unit that
# has one.
set input_max [expr {$clk_period * 0.2}]
set output_max [expr {$clk_period * 0.2}]
set port_min 20
set reset_port [get_ports rst_n]
set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set inputs [lsearch -inline -all -not -exact $inputs $reset_port]

# Port delays count from the clock at one register of the unit, not from the
# ideal clock. At the top level the neighbour on the far side of a port hangs
# on the same tree, so its launch and capture follow the tree's latency.
# Counted from the ideal clock, the 20 ps minimum made hold repair pad every
# input by the whole latency (up to 490 ps at WC), which the top level would
# not need. Before the tree the reference is ideal and nothing changes.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -max $input_max -clock clk -reference_pin $port_reference $inputs
set_input_delay -min $port_min -clock clk -reference_pin $port_reference $inputs

# Hold at outputs
# The neighbour's input assumes data no earlier than port_min after the edge,
# so an output must not change before then. The negative minimum makes its
# hold check require that, and the check adds the hold uncertainty on top.
set_output_delay -max $output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min [expr {-$port_min}] -clock clk -reference_pin $port_reference [all_outputs]

# Reset release
# A unit's rst_n comes from the register of the reset synchronizer in
# sch_top, which releases every register of the unit on one edge, so the
# port is timed for recovery and removal. Its net crosses the top to every
# unit, where a data port reaches only a neighbour, so it gets twice the
# input share of the period.
set reset_sync [get_cells -quiet u_rst_sync.*]
if {[llength $reset_sync] == 0} {
  set reset_max [expr {$clk_period * 0.4}]
  set_driving_cell -lib_cell DFFASRHQNx1_ASAP7_75t_R -pin QN $reset_port
  set_input_delay -max $reset_max -clock clk -reference_pin $port_reference $reset_port
  set_input_delay -min $port_min -clock clk -reference_pin $port_reference $reset_port
} else {
  # In sch_top rst_n is the asynchronous pin of the chip and reaches only the
  # synchronizer, whose two stages retime its release, so it is not timed.
  set_false_path -from $reset_port -to $reset_sync
}
