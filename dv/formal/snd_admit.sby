# ============================================================================
# snd_admit.sby : admission rule, counts and admit vector of the admission unit
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include rtl/amo/snd_admit.v dv/formal/snd_admit_formal.sv --top snd_admit_formal -G N_REQ=4 -G N_SRC_W=2 -G N_CNT_W=3 -G N_DEPTH=2
prep -top snd_admit_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/amo/snd_admit.v rtl/amo/snd_admit.v
dv/formal/snd_admit_formal.sv dv/formal/snd_admit_formal.sv
