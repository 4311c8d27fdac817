${MR_ROOT}/dv/checkers/mr_tx_arb_head_chk.sv
${MR_ROOT}/dv/checkers/mr_tx_arb_beat_chk.sv
${MR_ROOT}/dv/checkers/mr_tx_arb_chk.sv
${MR_ROOT}/dv/checkers/mr_axi_port_chk.sv
