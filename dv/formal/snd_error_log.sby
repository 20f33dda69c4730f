# ============================================================================
# snd_error_log.sby : counters, mode rule and records of the error log
# ============================================================================

[tasks]
pdr
kind

[options]
mode prove
kind: depth 2

[engines]
pdr: abc pdr
kind: smtbmc yices

[script]
read_slang -Irtl/include rtl/mgmt/snd_error_log.v dv/formal/snd_error_log_formal.sv --top snd_error_log_formal
prep -top snd_error_log_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/include/snd_ecc.vh rtl/include/snd_ecc.vh
rtl/include/snd_regs.vh rtl/include/snd_regs.vh
rtl/mgmt/snd_error_log.v rtl/mgmt/snd_error_log.v
dv/formal/snd_error_log_formal.sv dv/formal/snd_error_log_formal.sv
