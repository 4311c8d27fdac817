${MR_ROOT}/dv/checkers/mr_regs_chk.sv
${MR_ROOT}/dv/checkers/mr_sq_fetch_chk.sv
${MR_ROOT}/dv/checkers/mr_wqe_store_chk.sv
${MR_ROOT}/dv/checkers/mr_key_check_chk.sv
${MR_ROOT}/dv/checkers/mr_wqe_decode_chk.sv
