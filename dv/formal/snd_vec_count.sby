# ============================================================================
# snd_vec_count.sby : store entries held by vector ops, count and limit
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include rtl/pipe/snd_vec_count.v dv/formal/snd_vec_count_formal.sv --top snd_vec_count_formal -G N=8 -G W=3 -G LIMIT=6 -G CNT_W=3
prep -top snd_vec_count_formal

[files]
rtl/pipe/snd_vec_count.v rtl/pipe/snd_vec_count.v
dv/formal/snd_vec_count_formal.sv dv/formal/snd_vec_count_formal.sv
