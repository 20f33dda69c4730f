+incdir+rtl/include
rtl/amo/snd_admit.v
dv/checkers/snd_admit_chk.sv
dv/checkers/snd_admit_bind.sv
dv/checkers/snd_admit_cov.sv
dv/checkers/snd_admit_cov_bind.sv
dv/unit/admit/tb_admit.sv
