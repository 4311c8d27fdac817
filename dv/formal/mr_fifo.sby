[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f files.f --top mr_fifo_fv
prep -top mr_fifo_fv

[files]
${MR_ROOT}/dv/formal/files.f
