rtl/bry_pkg.sv
rtl/bry_fec_pkg.sv
rtl/if/bry_ax_if.sv
rtl/if/bry_b_if.sv
rtl/if/bry_r_if.sv
rtl/if/bry_w_if.sv
rtl/if/bry_wstage_if.sv
rtl/if/bry_rstage_if.sv
rtl/if/bry_payload_if.sv
rtl/if/bry_flit_if.sv
rtl/if/bry_wire_if.sv
rtl/if/bry_peer_if.sv
rtl/if/bry_rxstate_if.sv
rtl/if/bry_release_if.sv
rtl/if/bry_credit_if.sv
rtl/if/bry_link_if.sv
rtl/if/bry_event_if.sv
rtl/prim/bry_ram_1r1w.sv
rtl/prim/bry_ram_1rw.sv
rtl/prim/bry_fifo.sv
rtl/prim/bry_fifo_2w.sv
rtl/prim/bry_skid.sv
rtl/bry_axi_sub_legal.sv
rtl/bry_axi_sub_ctrl.sv
rtl/bry_axi_sub_first.sv
rtl/bry_axi_sub_order.sv
rtl/bry_axi_sub_rtab.sv
rtl/bry_axi_sub_wtab.sv
rtl/bry_axi_sub_wstage.sv
rtl/bry_axi_sub.sv
rtl/bry_axi_mgr_hold.sv
rtl/bry_axi_mgr_rstage.sv
rtl/bry_axi_mgr.sv
rtl/bry_pack_pkg.sv
rtl/bry_pack_select.sv
rtl/bry_pack_slice.sv
rtl/bry_pack.sv
rtl/bry_crc32.sv
rtl/bry_rs_parity.sv
rtl/bry_rs_syndrome.sv
rtl/bry_rs_locate.sv
rtl/bry_protect_tx.sv
rtl/bry_protect_rx_syndrome.sv
rtl/bry_protect_rx_correct.sv
rtl/bry_protect_rx_check.sv
rtl/bry_protect_rx.sv
rtl/bry_protect.sv
rtl/bry_replay_scan.sv
rtl/bry_replay_valid.sv
rtl/bry_replay_entry.sv
rtl/bry_replay_free.sv
rtl/bry_replay_send.sv
rtl/bry_replay_ctrl.sv
rtl/bry_replay.sv
rtl/bry_reorder.sv
rtl/bry_unpack_parse.sv
rtl/bry_unpack_place_control.sv
rtl/bry_unpack_place_data.sv
rtl/bry_unpack_place.sv
rtl/bry_unpack_credit.sv
rtl/bry_unpack.sv
rtl/bry_lsm_counter.sv
rtl/bry_lsm_regs.sv
rtl/bry_lsm_fsm.sv
rtl/bry_lsm_lanes.sv
rtl/bry_lsm.sv
rtl/bry_top.sv
