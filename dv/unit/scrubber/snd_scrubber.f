+incdir+rtl/include
rtl/mgmt/snd_scrubber.v
dv/checkers/snd_scrubber_chk.sv
dv/checkers/snd_scrubber_bind.sv
dv/unit/scrubber/snd_scrubber_tb.sv
