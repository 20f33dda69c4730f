+incdir+rtl/include
rtl/mgmt/snd_regs_admit.v
rtl/mgmt/snd_regs.v
dv/checkers/snd_regs_chk.sv
dv/checkers/snd_regs_bind.sv
dv/unit/regs/snd_regs_tb.sv
