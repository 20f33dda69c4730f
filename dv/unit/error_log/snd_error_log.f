+incdir+rtl/include
rtl/mgmt/snd_error_log.v
dv/checkers/snd_error_log_chk.sv
dv/checkers/snd_error_log_bind.sv
dv/unit/error_log/snd_error_log_tb.sv
