+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/rtl/mr_fifo.v
-f ${MR_ROOT}/rtl/mr_front.f
-f ${MR_ROOT}/rtl/mr_issue.f
-f ${MR_ROOT}/rtl/mr_pack.f
-f ${MR_ROOT}/rtl/mr_rel.f
-f ${MR_ROOT}/rtl/mr_rx.f
-f ${MR_ROOT}/rtl/mr_resp.f
-f ${MR_ROOT}/rtl/mr_txport.f
${MR_ROOT}/rtl/mr_lane.v
${MR_ROOT}/rtl/mr_engine.v
${MR_ROOT}/rtl/mr_engine_small.v
