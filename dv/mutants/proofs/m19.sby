# ============================================================================
# m19.sby : replay context against its M19 copy, from reset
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
read_slang --top m19_miter -I. snd_seq_context.v snd_seq_context_mut.v m19_miter.sv
prep -top m19_miter

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{root}/{rtl_file}
{work}/snd_seq_context_mut.v
{root}/dv/mutants/proofs/m19_miter.sv
