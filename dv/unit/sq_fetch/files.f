+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_sq_fetch.v
${MR_ROOT}/rtl/mr_wqe_store.v
${MR_ROOT}/dv/checkers/mr_sq_fetch_chk.sv
${MR_ROOT}/dv/checkers/mr_wqe_store_chk.sv
${MR_ROOT}/dv/unit/sq_fetch/tb_sq_fetch.sv
${MR_ROOT}/dv/unit/sq_fetch/tb_sq_fetch_wide.sv
