-f rtl/snd_top.f
dv/model/snd_ecc_model_pkg.sv
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/checkers/snd_regs_chk.sv
dv/checkers/snd_regs_bind.sv
dv/checkers/snd_scrubber_chk.sv
dv/checkers/snd_scrubber_bind.sv
dv/checkers/snd_error_log_chk.sv
dv/checkers/snd_error_log_bind.sv
dv/unit/mgmt/snd_mgmt_top_tb.sv
