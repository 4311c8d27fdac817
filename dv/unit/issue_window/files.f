+incdir+${MR_ROOT}/rtl
${MR_ROOT}/rtl/mr_ram_1r1w.v
${MR_ROOT}/rtl/mr_fifo.v
${MR_ROOT}/rtl/mr_issue_window.v
${MR_ROOT}/dv/checkers/mr_issue_window_chk.sv
${MR_ROOT}/dv/unit/issue_window/tb_issue_window.sv
