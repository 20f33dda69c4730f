# ============================================================================
# m62.sby : vector store count against its M62 copy, from reset
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top m62_miter -I. snd_vec_count.v snd_vec_count_mut.v m62_miter.sv
prep -top m62_miter

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{root}/{rtl_file}
{work}/snd_vec_count_mut.v
{root}/dv/mutants/proofs/m62_miter.sv
