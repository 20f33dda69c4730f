# ============================================================================
# m47.sby : hazard tracker against its M47 copy, from reset
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 3

[engines]
smtbmc yices

[script]
read_slang --top snd_hazard_tracker --top snd_hazard_tracker_mut -I. snd_rr_pick.v snd_entry_table.v snd_context_load.v snd_wr_pending.v snd_buf_ctrl.v snd_vec_count.v snd_hazard_tracker.v snd_hazard_tracker_mut.v
proc
flatten -nocleanup
memory_map
opt_clean
expose -dff snd_hazard_tracker/* snd_hazard_tracker/tk_fill_has_buf_q %d
expose -dff snd_hazard_tracker_mut/* snd_hazard_tracker_mut/tk_fill_has_buf_q %d
miter -equiv -flatten snd_hazard_tracker snd_hazard_tracker_mut m47_core
read_verilog -sv -formal m47_miter.sv
hierarchy -top m47_miter
proc
flatten -nocleanup
setundef -undriven -anyseq
opt -fast

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{include}/snd_ecc.vh
{include}/snd_gf.vh
{root}/rtl/pipe/snd_rr_pick.v
{root}/rtl/pipe/snd_entry_table.v
{root}/rtl/pipe/snd_context_load.v
{root}/rtl/pipe/snd_wr_pending.v
{root}/rtl/pipe/snd_buf_ctrl.v
{root}/rtl/pipe/snd_vec_count.v
{root}/{rtl_file}
{work}/snd_hazard_tracker_mut.v
{root}/dv/mutants/proofs/m47_miter.sv
