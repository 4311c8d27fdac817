${MR_ROOT}/rtl/mr_rx_walk.v
${MR_ROOT}/rtl/mr_rx_deliver.v
${MR_ROOT}/rtl/mr_rx_check.v
${MR_ROOT}/rtl/mr_rx_parser.v
${MR_ROOT}/rtl/mr_rx_window.v
