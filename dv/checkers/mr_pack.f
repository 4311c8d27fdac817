${MR_ROOT}/dv/checkers/mr_packer_chk.sv
