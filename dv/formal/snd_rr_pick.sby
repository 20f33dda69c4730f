# ============================================================================
# snd_rr_pick.sby : picked index and bounded wait of the wide pick
# ============================================================================

[tasks]
n4
n5
n8

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang rtl/pipe/snd_rr_pick.v dv/formal/snd_rr_pick_formal.sv --top snd_rr_pick_formal -G N=4 -G W=2
n5: read_slang rtl/pipe/snd_rr_pick.v dv/formal/snd_rr_pick_formal.sv --top snd_rr_pick_formal -G N=5 -G W=3
n8: read_slang rtl/pipe/snd_rr_pick.v dv/formal/snd_rr_pick_formal.sv --top snd_rr_pick_formal -G N=8 -G W=3
prep -top snd_rr_pick_formal

[files]
rtl/pipe/snd_rr_pick.v rtl/pipe/snd_rr_pick.v
dv/formal/snd_rr_pick_formal.sv dv/formal/snd_rr_pick_formal.sv
