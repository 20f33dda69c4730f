+incdir+rtl/include
rtl/common/snd_fifo.v
rtl/amo/snd_amo_port.v
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/checkers/snd_amo_port_chk.sv
dv/checkers/snd_amo_port_bind.sv
dv/unit/amo_port/tb_amo_port.sv
