# ============================================================================
# snd_admit.sby : admission rule, counts and admit vector, unbounded
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -Irtl/include rtl/amo/snd_admit.v dv/formal/snd_admit_formal.sv --top snd_admit_formal -G N_REQ=4 -G N_SRC_W=2 -G N_CNT_W=3 -G N_DEPTH=4 -G HELD_W=32
prep -top snd_admit_formal
# Indexed part-selects of the flattened tables leave x bits for indices out
# of range once they are mapped to gates, which the AIGER writer refuses.
# They are mapped here and become free inputs, so a proof holds whatever
# those bits are.
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/amo/snd_admit.v rtl/amo/snd_admit.v
dv/formal/snd_admit_formal.sv dv/formal/snd_admit_formal.sv
