+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_rx_window.v
${MR_ROOT}/dv/checkers/mr_rx_window_chk.sv
${MR_ROOT}/dv/unit/rx_window/tb_rx_window.sv
