+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_land_parse.v
${MR_ROOT}/rtl/mr_land_write.v
${MR_ROOT}/rtl/mr_resp_land.v
${MR_ROOT}/dv/unit/resp_land/tb_resp_land.sv
${MR_ROOT}/dv/checkers/mr_land_parse_chk.sv
${MR_ROOT}/dv/checkers/mr_resp_land_chk.sv
