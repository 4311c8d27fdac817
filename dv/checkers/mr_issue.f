${MR_ROOT}/dv/checkers/mr_issue_window_chk.sv
${MR_ROOT}/dv/checkers/mr_commit_chk.sv
