${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/dv/formal/sva/mr_fifo_sva.sv
${MR_ROOT}/dv/formal/sva/tb_fifo_sva.sv
