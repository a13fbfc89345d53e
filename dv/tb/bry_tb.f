+incdir+dv/tests
dv/tb/bry_regs_pkg.sv
dv/tb/bry_tb_pkg.sv
dv/sva/bry_axi_port_sva.sv
dv/tb/bry_axi_mgr_bfm.sv
dv/tb/bry_axi_mem_bfm.sv
dv/tb/bry_apb_bfm.sv
dv/tb/bry_phy_channel.sv
dv/tb/bry_tb_top.sv
