`verilator_config

// The received header is forwarded whole. Its seq and flit_type fields are
// consumed by bry_reorder before forwarding, and no receiver of the copy needs them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bry_peer_if.sv" -match "*'hdr'*"

// bry_axi_mgr drives WLAST from the AW length, and its bound checker compares
// the two, so the flag carried with each W beat is not used by the logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bry_w_if.sv" -match "*'last'*"

// bry_axi_sub takes no decision from the request staging counts. The bound FIFO checker
// bounds each count inside its FIFO.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_sub.sv" -match "*'aw_stage_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_sub.sv" -match "*'ar_stage_count'*"

// The signals below are read only by bound checkers, statistics or proofs, which find them by
// name. Synthesis removes them. They are waived here to keep logic for lint out of the RTL.

// bry_axi_mgr_bounds_sva checks that the AW length list has room for every push
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_mgr.sv" -match "*'len_in_ready'*"

// bry_axi_mgr_bounds_sva bounds the R staging occupancy
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_mgr.sv" -match "*'r_count'*"

// bry_axi_mgr_bounds_sva bounds the B staging occupancy
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_mgr.sv" -match "*'b_count'*"

// Entry map of bry_replay, read by bry_replay_sva and the seq_order proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'map_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'map_entry'*"

// Free list counts, read by bry_replay_sva, bry_link_stats and the seq_order proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'fresh'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'free_cnt'*"

// Free list contents and pointers, read by the seq_order proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'free_mem'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'free_rd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'free_wr'*"

// Holding register load, read by bry_replay_sva and bry_replay_cov
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'hold_load'*"

// Holding register drain, read by bry_replay_cov
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'hold_drain'*"

// Holding register contents, read by the seq_order proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'hold_data'*"

// Sequence and freeing state of bry_replay, read by bry_replay_sva, bry_link_stats and the
// seq_order proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'next_seq'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'cum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'sack_on'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'sack_pos'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'sack_end'*"

// Window and peer header checks of bry_replay, read by bry_link_stats and bry_replay_cov, and
// new_ok by the protocol tests
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'held_span'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'window_open'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'new_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'hdr_use'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'hdr_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'cum_adv'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'target'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'timeout_cnt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'peer_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'peer_nak_seq'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'peer_single'*"

// Resend state of bry_replay, read by bry_replay_cov, bry_link_stats, bry_replay_sva and the
// seq_order proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'nak_act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'nak_new'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'resend_on'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'fire_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'full_retrain_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'cand_seq'*"

// Replay SRAM read strobe, read by bry_replay_sva
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_replay.sv" -match "*'ram_rd_req'*"

// The sequence number of a released flit is read only by the bound reorder
// checker, because bry_unpack needs only the order of arrival.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bry_release_if.sv" -match "*'seq'*"

// Credit counts of bry_pack, read by bry_pack_sva, bry_pack_cov, the credit and response
// proofs and the link credit checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'consumed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'returned'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'in_use'*"

// Row choices of bry_pack, read by bry_pack_sva and bry_pack_cov
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'issue'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_pack.sv" -match "*'take_*'*"

// Receive buffer room and occupancy of bry_unpack, read by bry_unpack_sva and
// bry_link_credit_sva. Credits already guarantee room for every push.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_unpack.sv" -match "*'*_room'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_unpack.sv" -match "*'*_count'*"

// bry_axi_sub_owed_sva bounds the owed illegal-burst pulses
lint_off -rule UNUSEDSIGNAL -file "*rtl/bry_axi_sub.sv" -match "*'illegal_owed_q'*"
