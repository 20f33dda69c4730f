+incdir+rtl/include
rtl/common/snd_fifo.v
rtl/pipe/snd_sched_if.v
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/checkers/snd_sched_if_chk.sv
dv/checkers/snd_sched_if_bind.sv
dv/unit/sched_if/snd_sched_if_tb.sv
