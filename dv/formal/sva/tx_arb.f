+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_tx_arb_head.v
${MR_ROOT}/rtl/mr_tx_arb_beat.v
${MR_ROOT}/rtl/mr_tx_arb.v
${MR_ROOT}/dv/formal/sva/mr_tx_arb_sva.sv
${MR_ROOT}/dv/formal/sva/tb_tx_arb_sva.sv
