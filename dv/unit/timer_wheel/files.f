+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_rr_pick.v
${MR_ROOT}/rtl/mr_timer_wheel.v
${MR_ROOT}/rtl/mr_rel_credit.v
${MR_ROOT}/dv/checkers/mr_timer_wheel_chk.sv
${MR_ROOT}/dv/checkers/mr_rel_credit_chk.sv
${MR_ROOT}/dv/unit/timer_wheel/tb_timer_wheel.sv
${MR_ROOT}/dv/unit/timer_wheel/tb_rel_credit.sv
