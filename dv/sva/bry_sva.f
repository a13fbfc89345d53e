dv/sva/bry_axi_sub_sva.sv
dv/sva/bry_axi_mgr_sva.sv
dv/sva/bry_pack_sva.sv
dv/sva/bry_protect_sva.sv
dv/sva/bry_unpack_sva.sv
dv/sva/bry_lsm_sva.sv
dv/sva/bry_replay_sva.sv
dv/sva/bry_reorder_sva.sv
dv/sva/bry_fifo_sva.sv
dv/sva/bry_fifo_2w_sva.sv
dv/sva/bry_skid_sva.sv
dv/sva/bry_axi_sub_owed_sva.sv
dv/sva/bry_axi_sub_order_sva.sv
dv/sva/bry_axi_sub_rtab_sva.sv
dv/sva/bry_axi_sub_wtab_sva.sv
dv/sva/bry_axi_sub_wstage_sva.sv
dv/sva/bry_axi_mgr_bounds_sva.sv
dv/sva/bry_protect_rx_sva.sv
dv/sva/bry_replay_cov.sv
dv/sva/bry_lsm_cov.sv
dv/sva/bry_pack_cov.sv
dv/sva/bry_axi_sub_cov.sv
dv/sva/bry_protect_cov.sv
dv/sva/bry_link_stats.sv
dv/sva/bry_link_order_sva.sv
dv/sva/bry_link_credit_sva.sv
dv/sva/bry_link_resp_sva.sv
