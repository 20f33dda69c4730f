+define+SYNTHESIS
+incdir+rtl/include
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
rtl/common/snd_ram_1r1w.v
dv/unit/common/snd_ram_tile_pair.sv
dv/unit/common/snd_ram_tile_tb.sv
