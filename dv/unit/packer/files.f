+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/rtl/mr_fifo.v
-f ${MR_ROOT}/rtl/mr_pack.f
-f ${MR_ROOT}/dv/checkers/mr_pack.f
${MR_ROOT}/dv/unit/packer/tb_packer.sv
