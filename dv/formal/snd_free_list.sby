# ============================================================================
# snd_free_list.sby : no index of the free list handed out twice
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include rtl/common/snd_ram_1r1w.v rtl/pipe/snd_free_list.v dv/formal/snd_free_list_formal.sv --top snd_free_list_formal -G N=4 -G W=2
prep -top snd_free_list_formal

[files]
rtl/common/snd_ram_1r1w.v rtl/common/snd_ram_1r1w.v
rtl/pipe/snd_free_list.v rtl/pipe/snd_free_list.v
dv/formal/snd_free_list_formal.sv dv/formal/snd_free_list_formal.sv
