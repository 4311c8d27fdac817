${MR_ROOT}/rtl/mr_reliability.v
${MR_ROOT}/rtl/mr_resp_land.v
