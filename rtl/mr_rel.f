${MR_ROOT}/rtl/mr_rel_ring.v
${MR_ROOT}/rtl/mr_rel_ack.v
${MR_ROOT}/rtl/mr_rel_retire.v
${MR_ROOT}/rtl/mr_reliability.v
${MR_ROOT}/rtl/mr_land_parse.v
${MR_ROOT}/rtl/mr_land_write.v
${MR_ROOT}/rtl/mr_resp_land.v
${MR_ROOT}/rtl/mr_timer_wheel.v
${MR_ROOT}/rtl/mr_rel_credit.v
