[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -f files.f --top mr_commit_fv
prep -top mr_commit_fv

[files]
${MR_ROOT}/dv/formal/files.f
