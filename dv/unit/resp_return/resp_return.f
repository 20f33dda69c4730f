+incdir+rtl/include
rtl/common/snd_fifo.v
rtl/common/snd_rr_arbiter.v
rtl/amo/snd_resp_return.v
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/checkers/snd_rr_arbiter_chk.sv
dv/checkers/snd_rr_arbiter_bind.sv
dv/checkers/snd_resp_return_chk.sv
dv/checkers/snd_resp_return_bind.sv
dv/unit/resp_return/tb_resp_return.sv
