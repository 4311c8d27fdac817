+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_regs.v
${MR_ROOT}/rtl/mr_sq_fetch.v
${MR_ROOT}/rtl/mr_wqe_store.v
${MR_ROOT}/rtl/mr_wqe_decode.v
${MR_ROOT}/rtl/mr_issue_window.v
${MR_ROOT}/rtl/mr_commit.v
${MR_ROOT}/rtl/mr_packer.v
${MR_ROOT}/rtl/mr_reliability.v
${MR_ROOT}/rtl/mr_rx_parser.v
${MR_ROOT}/rtl/mr_rx_window.v
${MR_ROOT}/rtl/mr_responder.v
${MR_ROOT}/rtl/mr_resp_build.v
${MR_ROOT}/rtl/mr_resp_land.v
${MR_ROOT}/rtl/mr_tx_arb.v
${MR_ROOT}/rtl/mr_axi_port.v
${MR_ROOT}/rtl/mr_lane.v
${MR_ROOT}/rtl/mr_engine.v
${MR_ROOT}/rtl/mr_engine_small.v
