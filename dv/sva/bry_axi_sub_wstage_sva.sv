// W staging pop check

module bry_axi_sub_wstage_sva (
    input logic clk,
    input logic rst_n,
    input logic w_stage_pop,
    input logic w_stage_valid_head
);

  // Pop only a presented beat
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) w_stage_pop |-> w_stage_valid_head);

endmodule

bind bry_axi_sub_wstage bry_axi_sub_wstage_sva u_wstage_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .w_stage_pop       (w_stage.pop),
    .w_stage_valid_head(w_stage.valid[0])
);
