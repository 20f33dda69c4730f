// ============================================================================
// gate.f : top-level testbench around the synthesized netlist
// ============================================================================

// The netlist, its cell models and the RAM macro models are added by make.
// The RTL is read for the copy that the monitors observe. The bound checkers
// are left out, because they bind into RTL modules that the netlist lacks.
+define+SND_GATE
-f rtl/snd_top.f
+incdir+dv/tb
+incdir+dv/gate
dv/model/snd_fp_ref.c
dv/model/snd_ecc_model_pkg.sv
dv/model/snd_ref_model_pkg.sv
dv/tb/snd_tb_pkg.sv
dv/tb/tb_top.sv
