# ============================================================================
# snd_rr_arbiter.sby : one-hot grant and bounded wait of the arbiter
# ============================================================================

[tasks]
n3
n4

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang rtl/common/snd_rr_arbiter.v dv/formal/snd_rr_arbiter_formal.sv --top snd_rr_arbiter_formal -G N=3
n4: read_slang rtl/common/snd_rr_arbiter.v dv/formal/snd_rr_arbiter_formal.sv --top snd_rr_arbiter_formal -G N=4
prep -top snd_rr_arbiter_formal

[files]
rtl/common/snd_rr_arbiter.v rtl/common/snd_rr_arbiter.v
dv/formal/snd_rr_arbiter_formal.sv dv/formal/snd_rr_arbiter_formal.sv
