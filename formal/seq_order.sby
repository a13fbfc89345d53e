[tasks]
prove
prove_drop
bmc
bmc_drop
cover
cover_drop

[options]
prove: mode prove
prove: depth 10
prove_drop: mode prove
prove_drop: depth 10
bmc: mode bmc
bmc: depth 31
bmc_drop: mode bmc
bmc_drop: depth 31
cover: mode cover
cover: depth 28
cover_drop: mode cover
cover_drop: depth 28
prove: timeout 480
prove_drop: timeout 300
bmc: timeout 1380
bmc_drop: timeout 1200
cover: timeout 300
cover_drop: timeout 300

[engines]
prove: smtbmc bitwuzla
prove_drop: smtbmc bitwuzla
bmc: abc bmc3
bmc_drop: abc bmc3
cover: smtbmc yices
cover_drop: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS --top bry_seq_fv -G ReorderDepth=4 \
bmc: read_slang -D SYNTHESIS --top bry_seq_fv -G ReorderDepth=4 \
cover: read_slang -D SYNTHESIS --top bry_seq_fv -G ReorderDepth=4 \
prove_drop: read_slang -D SYNTHESIS --top bry_seq_fv -G ReorderDepth=2 \
bmc_drop: read_slang -D SYNTHESIS --top bry_seq_fv -G ReorderDepth=2 \
cover_drop: read_slang -D SYNTHESIS --top bry_seq_fv -G ReorderDepth=2 \
  bry_pkg.sv bry_link_if.sv bry_event_if.sv bry_credit_if.sv bry_peer_if.sv bry_rxstate_if.sv \
  bry_payload_if.sv bry_flit_if.sv bry_release_if.sv bry_ram_1r1w.sv bry_ram_1rw.sv \
  bry_replay_scan.sv bry_replay_valid.sv bry_replay_entry.sv bry_replay_free.sv \
  bry_replay_send.sv bry_replay_ctrl.sv bry_replay.sv bry_reorder.sv \
  bry_fv_source.sv bry_fv_channel.sv bry_fv_order.sv bry_seq_fv.sv
prep -flatten -top bry_seq_fv
memory_map
opt -full
opt_clean -purge
prove: chformal -cover -remove
prove_drop: chformal -cover -remove
bmc: chformal -cover -remove
bmc_drop: chformal -cover -remove
cover: chformal -assert -remove
cover: chformal -cover -remove */*c_drop */*c_drop_delivered
cover_drop: chformal -assert -remove

[files]
../rtl/bry_pkg.sv
../rtl/if/bry_link_if.sv
../rtl/if/bry_event_if.sv
../rtl/if/bry_credit_if.sv
../rtl/if/bry_peer_if.sv
../rtl/if/bry_rxstate_if.sv
../rtl/if/bry_payload_if.sv
../rtl/if/bry_flit_if.sv
../rtl/if/bry_release_if.sv
../rtl/prim/bry_ram_1r1w.sv
../rtl/prim/bry_ram_1rw.sv
../rtl/bry_replay_scan.sv
../rtl/bry_replay_valid.sv
../rtl/bry_replay_entry.sv
../rtl/bry_replay_free.sv
../rtl/bry_replay_send.sv
../rtl/bry_replay_ctrl.sv
../rtl/bry_replay.sv
../rtl/bry_reorder.sv
bry_fv_source.sv
bry_fv_channel.sv
bry_fv_order.sv
bry_seq_fv.sv
