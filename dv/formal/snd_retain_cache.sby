# ============================================================================
# snd_retain_cache.sby : one entry a line, hits return the last codeword
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[sizes]
RETAIN_LINES 4
RETAIN_W 2
SUB_LINE_W 3
CW_W 3

[script]
read_slang -Irtl/include rtl/common/snd_ram_1r1w.v rtl/pipe/snd_retain_cache.v dv/formal/snd_retain_cache_formal.sv --top snd_retain_cache_formal
prep -top snd_retain_cache_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/common/snd_ram_1r1w.v rtl/common/snd_ram_1r1w.v
rtl/pipe/snd_retain_cache.v rtl/pipe/snd_retain_cache.v
dv/formal/snd_retain_cache_formal.sv dv/formal/snd_retain_cache_formal.sv
