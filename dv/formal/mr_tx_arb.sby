[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -f files.f --top mr_tx_arb_fv
prep -top mr_tx_arb_fv

[files]
${MR_ROOT}/dv/formal/files.f
