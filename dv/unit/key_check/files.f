+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_key_check.v
${MR_ROOT}/dv/checkers/mr_key_check_chk.sv
${MR_ROOT}/dv/unit/key_check/tb_key_check.sv
