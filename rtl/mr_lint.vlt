`verilator_config

// Peer states are read back through the register file only
lint_off -rule UNUSEDSIGNAL -file "*/mr_engine.v" -match "*'peer_state'*"

// The flop limit of the RAM wrappers matters only when synthesis maps macros
lint_off -rule UNUSEDPARAM -file "*/mr_ram_1r1w*.v" -match "*FLOP_MAX_BITS*"
