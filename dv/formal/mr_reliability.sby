[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -f files.f --top mr_reliability_fv
prep -top mr_reliability_fv
cutpoint mr_reliability/u_wheel

[files]
${MR_ROOT}/dv/formal/files.f
