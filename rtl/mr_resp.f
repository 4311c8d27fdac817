${MR_ROOT}/rtl/mr_responder.v
${MR_ROOT}/rtl/mr_resp_store.v
${MR_ROOT}/rtl/mr_resp_setup.v
${MR_ROOT}/rtl/mr_resp_build.v
${MR_ROOT}/rtl/mr_resp_read.v
