[tasks]
induct
cover
frame
frame_cover

[options]
induct: mode prove
induct: depth 4
cover: mode cover
cover: depth 20
frame: mode bmc
frame: depth 14
frame_cover: mode cover
frame_cover: depth 14
induct: timeout 300
cover: timeout 360
frame: timeout 1020
frame_cover: timeout 480

[engines]
induct: smtbmc bitwuzla
cover: smtbmc yices
frame: abc bmc3
frame_cover: smtbmc yices

[script]
induct: read_slang -D SYNTHESIS --top bry_credit_fv \
cover: read_slang -D SYNTHESIS --top bry_credit_fv \
frame: read_slang -D SYNTHESIS --top bry_frame_fv \
frame_cover: read_slang -D SYNTHESIS --top bry_frame_fv \
  bry_pkg.sv bry_ax_if.sv bry_b_if.sv bry_r_if.sv bry_w_if.sv bry_wstage_if.sv bry_rstage_if.sv \
  bry_link_if.sv bry_event_if.sv bry_payload_if.sv bry_flit_if.sv bry_peer_if.sv bry_rxstate_if.sv \
  bry_release_if.sv bry_credit_if.sv bry_ram_1r1w.sv bry_ram_1rw.sv bry_fifo.sv bry_fifo_2w.sv \
  bry_pack_pkg.sv bry_pack_select.sv bry_pack_slice.sv bry_pack.sv \
  bry_replay_scan.sv bry_replay_valid.sv bry_replay_entry.sv bry_replay_free.sv \
  bry_replay_send.sv bry_replay_ctrl.sv bry_replay.sv bry_reorder.sv \
  bry_unpack_parse.sv bry_unpack_place_control.sv bry_unpack_place_data.sv bry_unpack_place.sv \
  bry_unpack_credit.sv bry_unpack.sv \
  bry_fv_channel.sv bry_fv_count.sv bry_fv_mark.sv bry_fv_rxbuf.sv bry_link_fv_core.sv bry_credit_fv.sv bry_frame_fv.sv
hierarchy -auto-top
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
induct: chformal -cover -remove
cover: chformal -assert -remove
frame: chformal -cover -remove
frame_cover: chformal -assert -remove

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
../rtl/bry_unpack_parse.sv
../rtl/bry_unpack_place_control.sv
../rtl/bry_unpack_place_data.sv
../rtl/bry_unpack_place.sv
../rtl/bry_unpack_credit.sv
../rtl/bry_unpack.sv
bry_fv_channel.sv
bry_fv_count.sv
bry_fv_mark.sv
bry_fv_rxbuf.sv
bry_link_fv_core.sv
bry_credit_fv.sv
bry_frame_fv.sv
