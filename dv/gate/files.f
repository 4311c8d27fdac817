+incdir+${MR_ROOT}/dv/top
${MR_ROOT}/syn/models/fakeregfile_128x64.v
${MR_ROOT}/syn/models/fakeregfile_64x64.v
${MR_ROOT}/dv/top/mr_node_if.sv
${MR_ROOT}/dv/top/mr_tb_pkg.sv
${MR_ROOT}/dv/top/mr_host_pkg.sv
${MR_ROOT}/dv/top/tb_axi_mem.sv
${MR_ROOT}/dv/top/tb_mac.sv
${MR_ROOT}/dv/top/tb_node_chk.sv
${MR_ROOT}/dv/top/tb_top.sv
