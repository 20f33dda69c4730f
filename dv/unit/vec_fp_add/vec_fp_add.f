+incdir+rtl/include
rtl/amo/snd_vec_fp_lzc.v
rtl/amo/snd_vec_fp_adder.v
rtl/amo/snd_vec_fp_lane.v
rtl/amo/snd_vec_fp_add.v
dv/checkers/snd_vec_fp_add_chk.sv
dv/checkers/snd_vec_fp_add_bind.sv
dv/checkers/snd_vec_fp_add_cov.sv
dv/checkers/snd_vec_fp_add_cov_bind.sv
dv/unit/vec_fp_add/tb_vec_fp_add.sv
