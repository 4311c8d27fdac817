[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f files.f --top mr_atomic_fv
prep -top mr_atomic_fv

[files]
${MR_ROOT}/dv/formal/files.f
