// W ahead of AWREADY on the manager port

module bry_axi_mgr_wfirst_sva (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic wlast
);

  logic aw_new_q;
  logic aw_waited_q;

  // Track an AW that has waited since it was presented
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_new_q <= 1'b1;
      aw_waited_q <= 1'b0;
    end else begin
      aw_new_q <= !awvalid || awready;
      aw_waited_q <= awvalid && !awready && ((awvalid && aw_new_q) || aw_waited_q);
    end
  end

  // A whole W burst can finish while AWREADY stays low
  c_w_before_awready :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && wready && wlast && aw_waited_q);

endmodule

bind bry_axi_mgr bry_axi_mgr_wfirst_sva u_wfirst_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wlast  (m_axi_wlast)
);
