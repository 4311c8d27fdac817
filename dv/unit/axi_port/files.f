+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/rtl/mr_fifo.v
-f ${MR_ROOT}/rtl/mr_txport.f
-f ${MR_ROOT}/dv/checkers/mr_txport.f
${MR_ROOT}/dv/unit/axi_port/tb_axi_port.sv
