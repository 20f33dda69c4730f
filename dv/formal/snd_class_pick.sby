# ============================================================================
# snd_class_pick.sby : turns of the class intake pick
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang rtl/common/snd_rr_arbiter.v dv/formal/snd_class_pick_formal.sv --top snd_class_pick_formal -G N=4
prep -top snd_class_pick_formal

[files]
rtl/common/snd_rr_arbiter.v rtl/common/snd_rr_arbiter.v
dv/formal/snd_class_pick_formal.sv dv/formal/snd_class_pick_formal.sv
