[tasks]
prove
wlast
cover

[options]
prove: mode prove
wlast: mode bmc
wlast: depth 20
cover: mode cover
cover: depth 24
prove: timeout 300
wlast: timeout 780
cover: timeout 300

[engines]
prove: abc pdr
wlast: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top bry_axi_mgr_fv \
  bry_pkg.sv bry_ax_if.sv bry_b_if.sv bry_w_if.sv bry_rstage_if.sv bry_link_if.sv \
  bry_ram_1r1w.sv bry_fifo.sv bry_axi_mgr_hold.sv bry_axi_mgr_rstage.sv bry_axi_mgr.sv \
  bry_fv_queue.sv bry_axi_mgr_fv.sv
prep -flatten -top bry_axi_mgr_fv
peepopt
opt -full
memory_map
opt -full
techmap t:$shiftx t:$shift t:$demux t:$bmux t:$pmux
simplemap
opt -full
opt_clean -purge
prove: chformal -assert -remove */a_wlast
wlast: chformal -assert -remove */a_aw_hold */a_ar_hold */a_w_hold */a_w_after_aw */a_len_room

[files]
../rtl/bry_pkg.sv
../rtl/if/bry_ax_if.sv
../rtl/if/bry_b_if.sv
../rtl/if/bry_w_if.sv
../rtl/if/bry_rstage_if.sv
../rtl/if/bry_link_if.sv
../rtl/prim/bry_ram_1r1w.sv
../rtl/prim/bry_fifo.sv
../rtl/bry_axi_mgr_hold.sv
../rtl/bry_axi_mgr_rstage.sv
../rtl/bry_axi_mgr.sv
bry_fv_queue.sv
bry_axi_mgr_fv.sv
