[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f files.f --top mr_issue_window_fv
prep -top mr_issue_window_fv

[files]
${MR_ROOT}/dv/formal/files.f
