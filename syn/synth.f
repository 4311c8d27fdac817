+define+MR_MACROS
-f ${MR_ROOT}/rtl/mr_small.f
${MR_ROOT}/rtl/mr_ram_tile_macro.v
${MR_ROOT}/rtl/mr_ram_tile_array.v
