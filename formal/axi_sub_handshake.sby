[tasks]
prove
rlast
cover

[options]
prove: mode prove
rlast: mode bmc
rlast: depth 13
cover: mode cover
cover: depth 24
prove: timeout 300
rlast: timeout 420
cover: timeout 300

[engines]
prove: abc pdr
rlast: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top bry_axi_sub_fv \
  bry_pkg.sv bry_ax_if.sv bry_b_if.sv bry_r_if.sv bry_wstage_if.sv bry_link_if.sv bry_event_if.sv \
  bry_ram_1r1w.sv bry_fifo.sv bry_skid.sv \
  bry_axi_sub_first.sv bry_axi_sub_legal.sv bry_axi_sub_ctrl.sv bry_axi_sub_order.sv bry_axi_sub_rtab.sv \
  bry_axi_sub_wtab.sv bry_axi_sub_wstage.sv bry_axi_sub.sv \
  bry_fv_queue.sv bry_axi_sub_fv.sv
prep -flatten -top bry_axi_sub_fv
peepopt
opt -full
memory_map
opt -full
techmap t:$shiftx t:$shift t:$demux t:$bmux t:$pmux
simplemap
opt -full
opt_clean -purge
prove: chformal -assert -remove */a_r_known */a_rlast
rlast: chformal -assert -remove */a_r_hold */a_b_hold */a_b_after_wlast */a_w_after_aw */a_writes_bound

[files]
../rtl/bry_pkg.sv
../rtl/if/bry_ax_if.sv
../rtl/if/bry_b_if.sv
../rtl/if/bry_r_if.sv
../rtl/if/bry_wstage_if.sv
../rtl/if/bry_link_if.sv
../rtl/if/bry_event_if.sv
../rtl/prim/bry_ram_1r1w.sv
../rtl/prim/bry_fifo.sv
../rtl/prim/bry_skid.sv
../rtl/bry_axi_sub_first.sv
../rtl/bry_axi_sub_legal.sv
../rtl/bry_axi_sub_ctrl.sv
../rtl/bry_axi_sub_order.sv
../rtl/bry_axi_sub_rtab.sv
../rtl/bry_axi_sub_wtab.sv
../rtl/bry_axi_sub_wstage.sv
../rtl/bry_axi_sub.sv
bry_fv_queue.sv
bry_axi_sub_fv.sv
