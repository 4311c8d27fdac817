+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_atomic.v
${MR_ROOT}/dv/checkers/mr_atomic_chk.sv
${MR_ROOT}/dv/unit/atomic/tb_atomic.sv
