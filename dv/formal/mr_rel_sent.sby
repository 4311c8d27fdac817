[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -f files.f --top mr_rel_sent_fv
prep -top mr_rel_sent_fv
cutpoint mr_reliability/u_wheel

[files]
${MR_ROOT}/dv/formal/files.f
