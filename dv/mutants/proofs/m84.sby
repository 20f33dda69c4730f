# ============================================================================
# m84.sby : entry table against its M84 copy, from reset
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top class_count_miter -I. snd_rr_pick.v snd_entry_table.v snd_entry_table_mut.v class_count_miter.sv
prep -top class_count_miter
memory_map
opt -fast

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{root}/rtl/pipe/snd_rr_pick.v
{root}/{rtl_file}
{work}/snd_entry_table_mut.v
{root}/dv/mutants/proofs/class_count_miter.sv
