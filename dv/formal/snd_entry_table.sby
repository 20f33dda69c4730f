# ============================================================================
# snd_entry_table.sby : one entry and one DRAM operation a line
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[sizes]
ENTRIES 4
ENTRY_W 2
ENT_CNT_W 3
BUF_LOW_MARK 2
WP_SLOTS 4
WP_W 2
SUB_LINE_W 2
QLEN_W 2

[script]
read_slang -Irtl/include rtl/pipe/snd_rr_pick.v rtl/pipe/snd_wr_pending.v rtl/pipe/snd_entry_table.v dv/formal/snd_entry_table_formal.sv --top snd_entry_table_formal
prep -top snd_entry_table_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/include/snd_ops.vh rtl/include/snd_ops.vh
rtl/include/snd_pipe.vh rtl/include/snd_pipe.vh
rtl/pipe/snd_rr_pick.v rtl/pipe/snd_rr_pick.v
rtl/pipe/snd_wr_pending.v rtl/pipe/snd_wr_pending.v
rtl/pipe/snd_entry_table.v rtl/pipe/snd_entry_table.v
dv/formal/snd_entry_table_formal.sv dv/formal/snd_entry_table_formal.sv
