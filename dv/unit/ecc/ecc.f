+incdir+rtl/include
rtl/ecc/snd_gf_mul_const.v
rtl/ecc/snd_ecc_encoder.v
rtl/ecc/snd_ecc_decoder.v
dv/checkers/snd_ecc_encoder_chk.sv
dv/checkers/snd_ecc_encoder_bind.sv
dv/checkers/snd_ecc_decoder_chk.sv
dv/checkers/snd_ecc_decoder_bind.sv
dv/checkers/snd_ecc_decoder_cov.sv
dv/checkers/snd_ecc_decoder_cov_bind.sv
dv/unit/ecc/tb_ecc.sv
