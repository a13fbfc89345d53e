`verilator_config

// The received header is forwarded whole. Its seq and flit_type fields are
// consumed by bry_reorder before forwarding, and no receiver of the copy needs them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bry_peer_if.sv" -match "*'hdr'*"

// bry_axi_mgr drives WLAST from the AW length, and its bound checker compares
// the two, so the flag carried with each W beat is not used by the logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bry_w_if.sv" -match "*'last'*"

// bry_axi_mgr keeps these for its bound checker, which bounds the lists with them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_mgr.sv" -match "*'len_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_mgr.sv" -match "*'r_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_mgr.sv" -match "*'b_count'*"

// The sequence number of a released flit is read only by the bound reorder
// checker, because bry_unpack needs only the order of arrival.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bry_release_if.sv" -match "*'seq'*"
