[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f files.f --top mr_atomic_fv
prep -top mr_atomic_fv
# Map the context states to flops. Grants write the state array from its own
# read ports, which the solver's memory model reports as a logic loop.
memory_map mr_atomic_fv/dut.ctx_state_reg

[files]
${MR_ROOT}/dv/formal/files.f
