${MR_ROOT}/rtl/mr_reg_counters.v
${MR_ROOT}/rtl/mr_reg_keys.v
${MR_ROOT}/rtl/mr_reg_peers.v
${MR_ROOT}/rtl/mr_regs.v
${MR_ROOT}/rtl/mr_sq_fetch.v
${MR_ROOT}/rtl/mr_wqe_store.v
${MR_ROOT}/rtl/mr_key_check.v
${MR_ROOT}/rtl/mr_wqe_decode.v
