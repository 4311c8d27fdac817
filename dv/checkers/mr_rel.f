${MR_ROOT}/dv/checkers/mr_rel_ring_chk.sv
${MR_ROOT}/dv/checkers/mr_rel_retire_chk.sv
${MR_ROOT}/dv/checkers/mr_land_parse_chk.sv
${MR_ROOT}/dv/checkers/mr_resp_land_chk.sv
${MR_ROOT}/dv/checkers/mr_timer_wheel_chk.sv
${MR_ROOT}/dv/checkers/mr_rel_credit_chk.sv
