`verilator_config

// Other units read the remaining fields of these interfaces, not the packer
lint_off -rule UNUSEDSIGNAL -file "*bry_link_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*bry_peer_if.sv"

// Credit counts and row choices that the product reads only inside bry_pack_select. The
// checkers and proofs of the whole design read them by name in bry_pack.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'consumed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'returned'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'take_*'*"
