# ============================================================================
# snd_op_pool.sby : queue links, payloads and slot returns of the op pool
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[sizes]
SLOTS 4
SLOT_W 2
STORE_ENTRIES 4
STORE_W 2
ENTRIES 4
ENTRY_W 2
OPND_W 1
TAG_W 1
LINE_W 4
STRB_W 1

[script]
read_slang -Irtl/include rtl/common/snd_ram_1r1w.v rtl/pipe/snd_free_list.v rtl/pipe/snd_op_pool.v dv/formal/snd_op_pool_formal.sv --top snd_op_pool_formal
prep -top snd_op_pool_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/include/snd_ops.vh rtl/include/snd_ops.vh
rtl/include/snd_pipe.vh rtl/include/snd_pipe.vh
rtl/common/snd_ram_1r1w.v rtl/common/snd_ram_1r1w.v
rtl/pipe/snd_free_list.v rtl/pipe/snd_free_list.v
rtl/pipe/snd_op_pool.v rtl/pipe/snd_op_pool.v
dv/formal/snd_op_pool_formal.sv dv/formal/snd_op_pool_formal.sv
