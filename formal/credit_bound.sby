[tasks]
check
cover

[options]
check: mode bmc
check: depth 40
cover: mode cover
cover: depth 40
timeout 900

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top bry_link_fv  \
  bry_pkg.sv bry_ax_if.sv bry_b_if.sv bry_r_if.sv bry_w_if.sv bry_wstage_if.sv bry_rstage_if.sv \
  bry_link_if.sv bry_event_if.sv bry_payload_if.sv bry_flit_if.sv bry_peer_if.sv bry_rxstate_if.sv \
  bry_release_if.sv bry_credit_if.sv bry_ram_1r1w.sv bry_ram_1rw.sv bry_fifo.sv bry_fifo_2w.sv bry_skid.sv \
  bry_axi_sub_first.sv bry_axi_sub_legal.sv bry_axi_sub_order.sv bry_axi_sub_rtab.sv \
  bry_axi_sub_wtab.sv bry_axi_sub_wstage.sv bry_axi_sub.sv bry_axi_mgr_hold.sv bry_axi_mgr_rstage.sv \
  bry_axi_mgr.sv bry_pack.sv bry_replay_scan.sv bry_replay.sv bry_reorder.sv bry_unpack_parse.sv bry_unpack_place.sv bry_unpack.sv \
  bry_fv_queue.sv bry_fv_axi_mem.sv bry_fv_channel.sv bry_link_fv_side.sv bry_link_fv.sv
hierarchy -top bry_link_fv
proc
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt_clean -purge
opt -fast
check: chformal -assert -remove */*a_resp_bound
cover: chformal -cover -remove */*c_resp_late

[files]
../rtl/bry_pkg.sv
../rtl/if/bry_ax_if.sv
../rtl/if/bry_b_if.sv
../rtl/if/bry_r_if.sv
../rtl/if/bry_w_if.sv
../rtl/if/bry_wstage_if.sv
../rtl/if/bry_rstage_if.sv
../rtl/if/bry_link_if.sv
../rtl/if/bry_event_if.sv
../rtl/if/bry_payload_if.sv
../rtl/if/bry_flit_if.sv
../rtl/if/bry_peer_if.sv
../rtl/if/bry_rxstate_if.sv
../rtl/if/bry_release_if.sv
../rtl/if/bry_credit_if.sv
../rtl/prim/bry_ram_1r1w.sv
../rtl/prim/bry_ram_1rw.sv
../rtl/prim/bry_fifo.sv
../rtl/prim/bry_fifo_2w.sv
../rtl/prim/bry_skid.sv
../rtl/bry_axi_sub_first.sv
../rtl/bry_axi_sub_legal.sv
../rtl/bry_axi_sub_order.sv
../rtl/bry_axi_sub_rtab.sv
../rtl/bry_axi_sub_wtab.sv
../rtl/bry_axi_sub_wstage.sv
../rtl/bry_axi_sub.sv
../rtl/bry_axi_mgr_hold.sv
../rtl/bry_axi_mgr_rstage.sv
../rtl/bry_axi_mgr.sv
../rtl/bry_pack.sv
../rtl/bry_replay_scan.sv
../rtl/bry_replay.sv
../rtl/bry_reorder.sv
../rtl/bry_unpack_parse.sv
../rtl/bry_unpack_place.sv
../rtl/bry_unpack.sv
bry_fv_queue.sv
bry_fv_axi_mem.sv
bry_fv_channel.sv
bry_link_fv_side.sv
bry_link_fv.sv
