${MR_ROOT}/rtl/mr_rx_parser.v
${MR_ROOT}/rtl/mr_rx_window.v
