# Kaimai-PCC timing constraints

# Clock, in picoseconds
set clk_period 2500
set clk_port [get_ports -quiet clk_i]
if {[llength $clk_port]} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  # A combinational unit laid out alone has no clock port. Its ports are
  # timed against a virtual clock of the same period instead.
  create_clock -name clk -period $clk_period
}
# Setup carries cycle jitter and, before the tree is built, skew. Hold compares
# an edge with itself, so jitter drops out and 20 ps covers variation on the
# propagated tree.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays, a fifth of the period spent outside the block
set in_max  [expr {0.2 * $clk_period}]
set in_min  50
set out_max [expr {0.2 * $clk_period}]
set out_min 0

# A unit laid out alone is driven by and drives registers on the same clock
# tree, so its port delays count from the clock at one of its own registers.
# Counted from the ideal clock, every input would miss hold by the insertion
# delay of the tree once the clock is propagated.
set kpc_tops {kpc_top kpc_top_pnr}
set port_reference {}
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ni $kpc_tops
    && [llength $clk_port]} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}
set_input_delay -clock clk -max $in_max {*}$port_reference [all_inputs -no_clocks]
set_input_delay -clock clk -min $in_min {*}$port_reference [all_inputs -no_clocks]
set_output_delay -clock clk -max $out_max {*}$port_reference [all_outputs]
set_output_delay -clock clk -min $out_min {*}$port_reference [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Reset input
# The external reset is asynchronous to clk and only reaches the reset synchronizer,
# which asserts it at once and releases it two clock edges later. No timed path
# starts at the pin, so it is cut here. make synth also cuts the paths from the
# synchronized reset (see sta.tcl), and make reset-timing times them on the
# placed reduced top.
# A unit laid out on its own takes the synchronized reset at its rst_ni port, so
# there the port is timed like any other input.
if {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) in $kpc_tops} {
  set_false_path -from [get_ports rst_ni]
}
