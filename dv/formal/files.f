+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_issue_window.v
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_commit.v
${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_axi_port.v
${MR_ROOT}/rtl/mr_rel_ring.v
${MR_ROOT}/rtl/mr_rel_ack.v
${MR_ROOT}/rtl/mr_rel_retire.v
${MR_ROOT}/rtl/mr_rel_retx.v
${MR_ROOT}/rtl/mr_rel_credit.v
${MR_ROOT}/rtl/mr_reliability.v
${MR_ROOT}/rtl/mr_tx_arb_head.v
${MR_ROOT}/rtl/mr_tx_arb_beat.v
${MR_ROOT}/rtl/mr_tx_arb.v
${MR_ROOT}/rtl/mr_atomic.v
${MR_ROOT}/rtl/mr_timer_wheel.v
${MR_ROOT}/dv/formal/mr_fifo_fv.sv
${MR_ROOT}/dv/formal/mr_issue_window_fv.sv
${MR_ROOT}/dv/formal/mr_commit_fv.sv
${MR_ROOT}/dv/formal/mr_axi_port_fv.sv
${MR_ROOT}/dv/formal/mr_reliability_fv.sv
${MR_ROOT}/dv/formal/mr_tx_arb_fv.sv
${MR_ROOT}/dv/formal/mr_atomic_fv.sv
${MR_ROOT}/dv/formal/mr_timer_wheel_fv.sv
${MR_ROOT}/dv/formal/mr_rel_sent_fv.sv
