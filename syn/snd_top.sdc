# ============================================================================
# snd_top.sdc : 320 MHz clock and port budgets
# ============================================================================

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries. The file names ports only through all_inputs and
# all_outputs, so it constrains a single unit as well as the top level.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period 3125.0

create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and the skew left after clock tree synthesis
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Every neighbour launches and captures on clk and keeps 30% of the cycle for
# its own wires and logic.
set port_share 0.30

# The minimum delays take a neighbour register wired to the port with no wire
# delay. An input changes no earlier than the fastest clock to output of the
# platform's RVT registers, 32.22 ps from CLK to QN of DFFHQNx1_ASAP7_75t_R
# in the fast library at its smallest slew and load. An output must hold for
# 20 ps, above the largest hold time of those registers at either corner
# (19.43 ps, DFFHQNx3_ASAP7_75t_R in the slow library), so its minimum delay
# is -20.
set input_delay_max  [expr {$port_share * $clock_period}]
set input_delay_min  32.2
set output_delay_max [expr {$port_share * $clock_period}]
set output_delay_min -20.0

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The far side's registers sit on the same clock tree as these. Before the
# tree is built, the layout names a register clock pin in port_reference_pin
# and reads this file again, so that the budgets count from the clock's
# arrival there at each corner and not from the clk port.
set port_reference {}
if {[info exists port_reference_pin]} {
  set port_reference [list -reference_pin $port_reference_pin]
}

set_input_delay -max $input_delay_max -clock clk {*}$port_reference $data_inputs
set_input_delay -min $input_delay_min -clock clk {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$port_reference $data_outputs
set_output_delay -min $output_delay_min -clock clk {*}$port_reference $data_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# ----------------------------------------------------------------------------
# Timing exceptions
# ----------------------------------------------------------------------------

# None. rst_n is timed as a data input, so recovery and removal at the
# asynchronous reset pins are checked like any other path. The layout cuts
# these reset paths for the timing repair of its floorplan alone, before
# placement buffers rst_n (syn/pnr_unplaced.tcl).
