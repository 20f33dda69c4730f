# ============================================================================
# pnr_placed.tcl : reset paths restored after the floorplan
# ============================================================================

unset_path_exceptions -from [get_ports rst_n] -to [all_registers -async_pins]
