dv/sva/bry_axi_sub_sva.sv
dv/sva/bry_axi_mgr_sva.sv
dv/sva/bry_pack_sva.sv
dv/sva/bry_protect_sva.sv
dv/sva/bry_unpack_sva.sv
dv/sva/bry_lsm_sva.sv
dv/sva/bry_replay_sva.sv
dv/sva/bry_reorder_sva.sv
dv/sva/bry_link_stats.sv
dv/sva/bry_link_order_sva.sv
dv/sva/bry_link_credit_sva.sv
