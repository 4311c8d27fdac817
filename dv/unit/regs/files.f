+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w_be.v
${MR_ROOT}/rtl/mr_reg_counters.v
${MR_ROOT}/rtl/mr_reg_keys.v
${MR_ROOT}/rtl/mr_reg_peers.v
${MR_ROOT}/rtl/mr_regs.v
${MR_ROOT}/dv/checkers/mr_regs_chk.sv
${MR_ROOT}/dv/unit/regs/tb_regs.sv
