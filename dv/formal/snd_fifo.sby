# ============================================================================
# snd_fifo.sby : order and count of the flop FIFO
# ============================================================================

[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -Irtl/include rtl/common/snd_fifo.v dv/formal/snd_fifo_formal.sv --top snd_fifo_formal -G WIDTH=2 -G DEPTH=3
depth4: read_slang -Irtl/include rtl/common/snd_fifo.v dv/formal/snd_fifo_formal.sv --top snd_fifo_formal -G WIDTH=2 -G DEPTH=4
prep -top snd_fifo_formal

[files]
rtl/common/snd_fifo.v rtl/common/snd_fifo.v
dv/formal/snd_fifo_formal.sv dv/formal/snd_fifo_formal.sv
