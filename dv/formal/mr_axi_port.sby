[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f files.f --top mr_axi_port_fv
prep -top mr_axi_port_fv

[files]
${MR_ROOT}/dv/formal/files.f
