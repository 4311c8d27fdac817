[options]
mode bmc
depth 17

[engines]
abc bmc3

[script]
read_slang -f files.f --top mr_tx_arb_fv -G LIVE=1
prep -top mr_tx_arb_fv

[files]
${MR_ROOT}/dv/formal/files.f
