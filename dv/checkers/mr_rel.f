${MR_ROOT}/dv/checkers/mr_reliability_chk.sv
${MR_ROOT}/dv/checkers/mr_land_parse_chk.sv
${MR_ROOT}/dv/checkers/mr_resp_land_chk.sv
