${MR_ROOT}/dv/checkers/mr_packer_chk.sv
${MR_ROOT}/dv/checkers/mr_tx_queues_chk.sv
${MR_ROOT}/dv/checkers/mr_tx_sched_chk.sv
