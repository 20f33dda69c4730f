-f dv/unit/pipe/snd_pipe.f
dv/checkers/snd_rr_pick_chk.sv
dv/checkers/snd_rr_pick_bind.sv
dv/checkers/snd_tracker_alloc_chk.sv
dv/checkers/snd_tracker_alloc_bind.sv
dv/mutants/snd_entry_env_chk.sv
dv/unit/pipe/snd_pipe_dir_tb.sv
