# ============================================================================
# snd_axi_read.sby : read order, slot release and read lines, bounded
# ============================================================================

[options]
mode bmc
depth 10

[engines]
smtbmc yices

[sizes]
ROB_SLOTS 2
ROB_W 1
AXI_ID_W 1
LINE_W 8
AXI_DATA_W 8
ADDR_W 12
SUB_LINE_W 5
CH_LINE_W 6
AXI_LEN_W 4

[script]
read_slang -Irtl/include rtl/common/snd_fifo.v rtl/common/snd_rr_arbiter.v rtl/common/snd_ram_1r1w.v rtl/axi/snd_axi_burst.v rtl/axi/snd_axi_rob.v rtl/axi/snd_axi_read.v dv/formal/snd_axi_read_formal.sv --top snd_axi_read_formal
prep -top snd_axi_read_formal

[files]
rtl/include/snd_params.vh rtl/include/snd_params.vh
rtl/include/snd_ops.vh rtl/include/snd_ops.vh
rtl/common/snd_fifo.v rtl/common/snd_fifo.v
rtl/common/snd_rr_arbiter.v rtl/common/snd_rr_arbiter.v
rtl/common/snd_ram_1r1w.v rtl/common/snd_ram_1r1w.v
rtl/axi/snd_axi_burst.v rtl/axi/snd_axi_burst.v
rtl/axi/snd_axi_rob.v rtl/axi/snd_axi_rob.v
rtl/axi/snd_axi_read.v rtl/axi/snd_axi_read.v
dv/formal/snd_axi_read_formal.sv dv/formal/snd_axi_read_formal.sv
