${MR_ROOT}/rtl/mr_issue_window.v
${MR_ROOT}/rtl/mr_commit.v
