+incdir+rtl/include
rtl/amo/snd_fp_add.v
dv/checkers/snd_fp_add_chk.sv
dv/unit/fp_add/tb_fp_add.sv
