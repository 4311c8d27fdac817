${MR_ROOT}/dv/checkers/mr_rx_parser_chk.sv
${MR_ROOT}/dv/checkers/mr_rx_window_chk.sv
