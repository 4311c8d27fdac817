+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_key_check.v
${MR_ROOT}/rtl/mr_rx_walk.v
${MR_ROOT}/rtl/mr_rx_deliver.v
${MR_ROOT}/rtl/mr_rx_check.v
${MR_ROOT}/rtl/mr_rx_parser.v
${MR_ROOT}/dv/checkers/mr_rx_parser_chk.sv
${MR_ROOT}/dv/unit/rx_parser/tb_rx_parser.sv
