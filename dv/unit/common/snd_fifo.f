+incdir+rtl/include
rtl/common/snd_fifo.v
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/unit/common/snd_fifo_harness.sv
dv/unit/common/snd_fifo_tb.sv
