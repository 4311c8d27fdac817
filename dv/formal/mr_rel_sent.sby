[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -f files.f --top mr_rel_sent_fv
prep -top mr_rel_sent_fv
cutpoint w:dut.exp_valid w:dut.exp_peer

[files]
${MR_ROOT}/dv/formal/files.f
