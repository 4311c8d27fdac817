${MR_ROOT}/dv/checkers/mr_req_walk_chk.sv
${MR_ROOT}/dv/checkers/mr_put_write_chk.sv
${MR_ROOT}/dv/checkers/mr_responder_chk.sv
${MR_ROOT}/dv/checkers/mr_resp_store_chk.sv
${MR_ROOT}/dv/checkers/mr_resp_build_chk.sv
${MR_ROOT}/dv/checkers/mr_resp_read_chk.sv
