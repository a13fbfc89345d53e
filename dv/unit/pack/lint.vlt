`verilator_config

// Other units read the remaining fields of these interfaces, not the packer
lint_off -rule UNUSEDSIGNAL -file "*bry_link_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*bry_peer_if.sv"
