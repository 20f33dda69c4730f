+incdir+rtl/include
rtl/pipe/snd_rr_pick.v
dv/checkers/snd_rr_pick_chk.sv
dv/checkers/snd_rr_pick_bind.sv
dv/unit/common/snd_rr_pick_tb.sv
