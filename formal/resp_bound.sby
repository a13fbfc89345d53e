[tasks]
bmc
return
cover

[options]
bmc: mode bmc
bmc: depth 44
return: mode bmc
return: depth 44
cover: mode cover
cover: depth 30
bmc: timeout 1020
return: timeout 540
cover: timeout 360

[engines]
bmc: abc bmc3
return: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top bry_resp_fv \
  bry_pkg.sv bry_ax_if.sv bry_b_if.sv bry_r_if.sv bry_w_if.sv bry_wstage_if.sv bry_rstage_if.sv \
  bry_link_if.sv bry_event_if.sv bry_payload_if.sv bry_flit_if.sv bry_peer_if.sv bry_rxstate_if.sv \
  bry_release_if.sv bry_credit_if.sv bry_ram_1r1w.sv bry_ram_1rw.sv bry_fifo.sv bry_fifo_2w.sv \
  bry_pack_pkg.sv bry_pack_select.sv bry_pack_slice.sv bry_pack.sv \
  bry_replay_scan.sv bry_replay_valid.sv bry_replay_entry.sv bry_replay_free.sv \
  bry_replay_send.sv bry_replay_ctrl.sv bry_replay.sv bry_reorder.sv bry_axi_mgr_rstage.sv \
  bry_fv_channel.sv bry_fv_count.sv bry_fv_mark.sv bry_fv_rxbuf.sv bry_link_fv_core.sv bry_resp_fv.sv
hierarchy -top bry_resp_fv
proc
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt -fast
techmap
opt_clean -purge
opt -fast
opt_clean -purge
bmc: chformal -cover -remove
bmc: chformal -assert -remove */*a_credit_return
return: chformal -cover -remove
return: chformal -assert -remove */*a_resp_bound
cover: chformal -assert -remove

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
../rtl/bry_pack_pkg.sv
../rtl/bry_pack_select.sv
../rtl/bry_pack_slice.sv
../rtl/bry_pack.sv
../rtl/bry_replay_scan.sv
../rtl/bry_replay_valid.sv
../rtl/bry_replay_entry.sv
../rtl/bry_replay_free.sv
../rtl/bry_replay_send.sv
../rtl/bry_replay_ctrl.sv
../rtl/bry_replay.sv
../rtl/bry_reorder.sv
../rtl/bry_axi_mgr_rstage.sv
bry_fv_channel.sv
bry_fv_count.sv
bry_fv_mark.sv
bry_fv_rxbuf.sv
bry_link_fv_core.sv
bry_resp_fv.sv
