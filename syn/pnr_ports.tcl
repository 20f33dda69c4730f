# ============================================================================
# pnr_ports.tcl : port budgets counted from a register clock pin
# ============================================================================

# The tree built next brings clk to the registers some hundreds of
# picoseconds after the clk port, later at the slow corner than at the fast
# one, and the neighbours' registers sit on the same tree. The port budgets
# are therefore set again from the clock's arrival at the first register
# that is not a macro, which tracks the tree at every corner.
foreach pin [all_registers -clock_pins -edge_triggered] {
  if {![get_property [get_cells -of_objects $pin] is_macro]} {
    set port_reference_pin $pin
    break
  }
}
puts "Port budgets count from [get_full_name $port_reference_pin]"
source [file join [file dirname [info script]] snd_top.sdc]
