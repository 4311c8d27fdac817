${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_tx_arb_head.v
${MR_ROOT}/rtl/mr_tx_arb_beat.v
${MR_ROOT}/rtl/mr_tx_arb.v
${MR_ROOT}/rtl/mr_axi_port.v
