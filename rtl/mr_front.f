${MR_ROOT}/rtl/mr_regs.v
${MR_ROOT}/rtl/mr_sq_fetch.v
${MR_ROOT}/rtl/mr_wqe_store.v
${MR_ROOT}/rtl/mr_key_check.v
${MR_ROOT}/rtl/mr_wqe_decode.v
