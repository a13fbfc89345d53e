// Subordinate port cover points

module bry_axi_sub_cov (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axi_awvalid,
    input logic                      s_axi_awready,
    input logic [bry_pkg::AddrW-1:0] s_axi_awaddr,
    input logic [ bry_pkg::LenW-1:0] s_axi_awlen,
    input logic [               2:0] s_axi_awsize,
    input logic [               1:0] s_axi_awburst,
    input logic                      s_axi_wvalid,
    input logic                      s_axi_wready,
    input logic [bry_pkg::StrbW-1:0] s_axi_wstrb,
    input logic                      s_axi_wlast,
    input logic                      s_axi_bvalid,
    input logic                      s_axi_bready,
    input logic [               1:0] s_axi_bresp,
    input logic                      s_axi_arvalid,
    input logic                      s_axi_arready,
    input logic [bry_pkg::AddrW-1:0] s_axi_araddr,
    input logic [ bry_pkg::LenW-1:0] s_axi_arlen,
    input logic [               2:0] s_axi_arsize,
    input logic [               1:0] s_axi_arburst,
    input logic                      s_axi_rvalid,
    input logic                      s_axi_rready,
    input logic [               1:0] s_axi_rresp
);

  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int unsigned PageW = 12;
  localparam int unsigned BeatCountW = 9;

  // Test a 16-beat WRAP burst whose wrap boundary is a 4 KB boundary
  function automatic logic wrap_at_page(input logic [bry_pkg::AddrW-1:0] addr,
                                        input logic [bry_pkg::LenW-1:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
    logic [PageW-1:0] mask;
    mask = (PageW'(16) << size) - PageW'(1);
    return (burst == BurstWrap) && (len == bry_pkg::LenW'(15)) &&
        ((addr[PageW-1:0] | mask) == '1) && ((addr[PageW-1:0] & mask) != '0);
  endfunction

  // Count zero-strobe beats of the running write burst
  logic [BeatCountW-1:0] zero_beats_q;
  logic                  w_fire;
  logic                  w_zero;

  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign w_zero = s_axi_wstrb == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_beats_q <= '0;
    end else if (w_fire) begin
      if (s_axi_wlast) begin
        zero_beats_q <= '0;
      end else if (w_zero && zero_beats_q != '1) begin
        zero_beats_q <= zero_beats_q + BeatCountW'(1);
      end
    end
  end

  // WRAP at a 4 KB boundary
  c_wrap_4k_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && s_axi_awready &&
      wrap_at_page(
      s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst
  ));
  c_wrap_4k_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && s_axi_arready &&
      wrap_at_page(
      s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
  ));

  // Zero-strobe beats
  c_zero_strobe_beat :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && w_zero);
  c_zero_strobe_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_zero && s_axi_wlast && zero_beats_q == BeatCountW'(255));

  // SLVERR responses, from the far side or completed here. Link failure completions are
  // covered by the manager BFM, which knows the response that the model expects.
  c_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && s_axi_bready && s_axi_bresp == RespSlverr);
  c_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rready && s_axi_rresp == RespSlverr);

endmodule

bind bry_axi_sub bry_axi_sub_cov u_sub_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rresp  (s_axi_rresp)
);
