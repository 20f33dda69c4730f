+incdir+rtl/include
rtl/common/snd_ram_1r1w.v
rtl/pipe/snd_retain_cache.v
dv/checkers/snd_retain_cache_chk.sv
dv/checkers/snd_retain_cache_bind.sv
dv/unit/retain_cache/snd_retain_cache_tb.sv
