${MR_ROOT}/rtl/mr_tx_queues.v
${MR_ROOT}/rtl/mr_tx_sched.v
${MR_ROOT}/rtl/mr_tx_form.v
${MR_ROOT}/rtl/mr_tx_build.v
${MR_ROOT}/rtl/mr_payload_fetch.v
${MR_ROOT}/rtl/mr_tx_out.v
${MR_ROOT}/rtl/mr_tx_retx.v
${MR_ROOT}/rtl/mr_packer.v
