+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/rtl/mr_fifo.v
-f ${MR_ROOT}/rtl/mr_resp.f
-f ${MR_ROOT}/dv/checkers/mr_resp.f
${MR_ROOT}/dv/unit/responder/tb_responder.sv
