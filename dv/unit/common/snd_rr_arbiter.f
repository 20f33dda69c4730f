+incdir+rtl/include
rtl/common/snd_rr_arbiter.v
dv/checkers/snd_rr_arbiter_chk.sv
dv/checkers/snd_rr_arbiter_bind.sv
dv/unit/common/snd_rr_arbiter_harness.sv
dv/unit/common/snd_rr_arbiter_tb.sv
