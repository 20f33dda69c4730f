+incdir+rtl/include
rtl/common/snd_fifo.v
rtl/common/snd_rr_arbiter.v
rtl/common/snd_ram_1r1w.v
rtl/ecc/snd_ecc_encoder.v
rtl/ecc/snd_ecc_decoder.v
rtl/amo/snd_amo_alu.v
rtl/amo/snd_fp_add.v
rtl/amo/snd_amo_port.v
rtl/amo/snd_resp_return.v
rtl/axi/snd_axi_front.v
rtl/pipe/snd_sched_if.v
rtl/pipe/snd_pipe.v
rtl/mgmt/snd_regs.v
rtl/top/snd_top.v
