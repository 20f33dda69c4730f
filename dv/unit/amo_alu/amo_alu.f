+incdir+rtl/include
rtl/amo/snd_amo_alu.v
dv/unit/amo_alu/tb_amo_alu.sv
