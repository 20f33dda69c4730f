# ============================================================================
# m86.sby : AMO port against its M86 copy, from reset
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top m86_miter -I. snd_fifo.v snd_amo_port.v snd_amo_port_mut.v m86_miter.sv
prep -top m86_miter
memory_map
opt -fast

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{root}/rtl/common/snd_fifo.v
{root}/{rtl_file}
{work}/snd_amo_port_mut.v
{root}/dv/mutants/proofs/m86_miter.sv
