[options]
mode bmc
depth 11

[engines]
smtbmc yices

[script]
read_slang -f files.f --top mr_reliability_fv
prep -top mr_reliability_fv

[files]
${MR_ROOT}/dv/formal/files.f
