+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_axi_port.v
${MR_ROOT}/dv/formal/sva/mr_axi_port_sva.sv
${MR_ROOT}/dv/formal/sva/tb_axi_port_sva.sv
