[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -f files.f --top mr_timer_wheel_fv
prep -top mr_timer_wheel_fv

[files]
${MR_ROOT}/dv/formal/files.f
