+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_issue_window.v
${MR_ROOT}/dv/formal/sva/mr_issue_window_sva.sv
${MR_ROOT}/dv/formal/sva/tb_issue_window_sva.sv
