# ============================================================================
# snd_sched_if.sby : credit counters of the scheduler interface
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -Irtl/include rtl/common/snd_fifo.v rtl/pipe/snd_sched_if.v dv/formal/snd_sched_if_formal.sv --top snd_sched_if_formal
prep -top snd_sched_if_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/common/snd_fifo.v rtl/common/snd_fifo.v
rtl/pipe/snd_sched_if.v rtl/pipe/snd_sched_if.v
dv/formal/snd_sched_if_formal.sv dv/formal/snd_sched_if_formal.sv
