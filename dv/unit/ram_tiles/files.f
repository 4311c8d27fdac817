+define+MR_MACROS
+incdir+${MR_ROOT}/rtl
${MR_ROOT}/syn/models/fakeregfile_64x64.v
${MR_ROOT}/syn/models/fakeregfile_128x64.v
${MR_ROOT}/rtl/mr_ram_tile_macro.v
${MR_ROOT}/rtl/mr_ram_tile_array.v
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/dv/unit/ram_tiles/tb_ram_pair.sv
${MR_ROOT}/dv/unit/ram_tiles/tb_ram_tiles.sv
