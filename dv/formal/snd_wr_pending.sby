# ============================================================================
# snd_wr_pending.sby : one write in flight a line, slots taken and freed once
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[sizes]
WP_SLOTS 8
WP_W 3
SUB_LINE_W 4

[script]
read_slang -Irtl/include rtl/pipe/snd_wr_pending.v dv/formal/snd_wr_pending_formal.sv --top snd_wr_pending_formal
prep -top snd_wr_pending_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/include/snd_ops.vh rtl/include/snd_ops.vh
rtl/include/snd_pipe.vh rtl/include/snd_pipe.vh
rtl/pipe/snd_wr_pending.v rtl/pipe/snd_wr_pending.v
dv/formal/snd_wr_pending_formal.sv dv/formal/snd_wr_pending_formal.sv
