// ============================================================================
// gate_reset.f : reset check of the synthesized netlist
// ============================================================================

// The netlist, its cell models and the RAM macro models are added by make
dv/gate/tb_gate_reset.sv
