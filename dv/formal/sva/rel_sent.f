+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_rel_ring.v
${MR_ROOT}/rtl/mr_rel_ack.v
${MR_ROOT}/rtl/mr_rel_retire.v
${MR_ROOT}/rtl/mr_rel_retx.v
${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_timer_wheel.v
${MR_ROOT}/rtl/mr_rel_credit.v
${MR_ROOT}/rtl/mr_reliability.v
${MR_ROOT}/dv/formal/sva/mr_rel_sent_sva.sv
${MR_ROOT}/dv/formal/sva/tb_rel_sent_sva.sv
