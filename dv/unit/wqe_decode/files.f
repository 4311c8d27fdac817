+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_key_check.v
${MR_ROOT}/rtl/mr_wqe_decode.v
${MR_ROOT}/dv/checkers/mr_key_check_chk.sv
${MR_ROOT}/dv/checkers/mr_wqe_decode_chk.sv
${MR_ROOT}/dv/unit/wqe_decode/tb_wqe_decode.sv
