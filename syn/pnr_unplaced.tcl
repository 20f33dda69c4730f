# ============================================================================
# pnr_unplaced.tcl : reset paths cut for the floorplan
# ============================================================================

# rst_n reaches every reset pin without a buffer until placement buffers it,
# so its recovery and removal checks would be tens of nanoseconds short and
# take the timing repair of the floorplan. They are cut for that repair only,
# and pnr_placed.tcl restores them before the floorplan is written.
set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
