# ============================================================================
# m22.sby : entry table against its M22 copy, from reset
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top m22_miter -I. snd_rr_pick.v snd_entry_table.v snd_entry_table_mut.v m22_miter.sv
prep -top m22_miter
memory_map
opt -fast

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{root}/rtl/pipe/snd_rr_pick.v
{root}/{rtl_file}
{work}/snd_entry_table_mut.v
{root}/dv/mutants/proofs/m22_miter.sv
