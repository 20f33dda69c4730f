+incdir+rtl/include
rtl/common/snd_fifo.v
rtl/common/snd_rr_arbiter.v
rtl/common/snd_ram_1r1w.v
rtl/axi/snd_axi_burst.v
rtl/axi/snd_axi_rob.v
rtl/axi/snd_axi_read.v
rtl/axi/snd_axi_write.v
rtl/axi/snd_axi_front.v
dv/checkers/snd_axi_front_chk.sv
dv/checkers/snd_axi_read_fv_chk.sv
dv/checkers/snd_axi_read_fv_bind.sv
dv/unit/axi/tb_axi_front.sv
