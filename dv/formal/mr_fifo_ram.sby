[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f files.f --top mr_fifo_fv -G FLOP_MAX_BITS=8
prep -top mr_fifo_fv

[files]
${MR_ROOT}/dv/formal/files.f
