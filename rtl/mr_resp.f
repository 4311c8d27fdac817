${MR_ROOT}/rtl/mr_req_walk.v
${MR_ROOT}/rtl/mr_put_write.v
${MR_ROOT}/rtl/mr_get_desc.v
${MR_ROOT}/rtl/mr_req_complete.v
${MR_ROOT}/rtl/mr_responder.v
${MR_ROOT}/rtl/mr_resp_store.v
${MR_ROOT}/rtl/mr_resp_setup.v
${MR_ROOT}/rtl/mr_resp_build.v
${MR_ROOT}/rtl/mr_resp_read.v
