// AXI port protocol checker

module bry_axi_port_sva #(
    parameter string Name = "axi"
) (
    input logic          clk,
    input logic          rst_n,
    input logic          awvalid,
    input logic          awready,
    input logic [   7:0] awid,
    input logic [  47:0] awaddr,
    input logic [   7:0] awlen,
    input logic [   2:0] awsize,
    input logic [   1:0] awburst,
    input logic          awlock,
    input logic [   3:0] awcache,
    input logic [   2:0] awprot,
    input logic [   3:0] awqos,
    input logic [   3:0] awregion,
    input logic          wvalid,
    input logic          wready,
    input logic [1023:0] wdata,
    input logic [ 127:0] wstrb,
    input logic          wlast,
    input logic          bvalid,
    input logic          bready,
    input logic [   7:0] bid,
    input logic [   1:0] bresp,
    input logic          arvalid,
    input logic          arready,
    input logic [   7:0] arid,
    input logic [  47:0] araddr,
    input logic [   7:0] arlen,
    input logic [   2:0] arsize,
    input logic [   1:0] arburst,
    input logic          arlock,
    input logic [   3:0] arcache,
    input logic [   2:0] arprot,
    input logic [   3:0] arqos,
    input logic [   3:0] arregion,
    input logic          rvalid,
    input logic          rready,
    input logic [   7:0] rid,
    input logic [1023:0] rdata,
    input logic [   1:0] rresp,
    input logic          rlast
);

  localparam int Depth = 4096;

  logic [84:0] aw_payload;
  logic [84:0] ar_payload;
  logic [1152:0] w_payload;
  logic [9:0] b_payload;
  logic [1034:0] r_payload;

  assign aw_payload = {
    awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion
  };
  assign ar_payload = {
    arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion
  };
  assign w_payload = {wdata, wstrb, wlast};
  assign b_payload = {bid, bresp};
  assign r_payload = {rid, rdata, rresp, rlast};

  // VALID held until READY, payload stable
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      aw_payload
  ))
  else $error("%s: AW dropped or changed before AWREADY", Name);
  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      w_payload
  ))
  else $error("%s: W dropped or changed before WREADY", Name);
  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      b_payload
  ))
  else $error("%s: B dropped or changed before BREADY", Name);
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      ar_payload
  ))
  else $error("%s: AR dropped or changed before ARREADY", Name);
  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      r_payload
  ))
  else $error("%s: R dropped or changed before RREADY", Name);

  // Nothing valid or ready once reset has been sampled
  logic rst_seen = 1'b0;
  always @(posedge clk) rst_seen <= !rst_n;
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n && rst_seen |->
      !(awvalid || awready || wvalid || wready || bvalid || bready ||
        arvalid || arready || rvalid || rready))
  else $error("%s: VALID or READY high during reset", Name);

  // Bookkeeping of bursts: AW order, W beats, read beats per ID
  logic [7:0] aw_ids[Depth];
  int aw_lens[Depth];
  int w_burst_beats[Depth];
  int aw_count;
  int w_bursts;
  int w_beat;
  int paired;
  int writes_done[256];
  int b_count[256];
  int writes_done_q[256];
  int b_count_q[256];
  int read_lens[256][$];
  int read_beat[256];
  int errors = 0;

  // Count with blocking updates, and give the assertion copies that change after it has sampled
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count = 0;
      w_bursts = 0;
      w_beat   = 0;
      paired   = 0;
      for (int i = 0; i < 256; i++) begin
        writes_done[i] = 0;
        b_count[i] = 0;
        read_beat[i] = 0;
        read_lens[i].delete();
      end
    end else begin
      if (awvalid && awready) begin
        aw_ids[aw_count%Depth]  = awid;
        aw_lens[aw_count%Depth] = int'(awlen) + 1;
        aw_count++;
      end
      if (wvalid && wready) begin
        w_beat++;
        if (wlast) begin
          w_burst_beats[w_bursts%Depth] = w_beat;
          w_bursts++;
          w_beat = 0;
        end
      end

      // Pair finished W bursts with their AW
      while (paired < aw_count && paired < w_bursts) begin
        if (w_burst_beats[paired%Depth] != aw_lens[paired%Depth]) begin
          errors++;
          $error("%s: write %0d has %0d W beats for AWLEN+1 %0d", Name, paired,
                 w_burst_beats[paired%Depth], aw_lens[paired%Depth]);
        end
        writes_done[aw_ids[paired%Depth]]++;
        paired++;
      end

      if (bvalid && bready) b_count[bid]++;

      // RLAST on the last beat of the burst
      if (arvalid && arready) read_lens[arid].push_back(int'(arlen) + 1);
      if (rvalid && rready) begin
        if (read_lens[rid].size() == 0) begin
          errors++;
          $error("%s: R beat with ID %0h and no outstanding read", Name, rid);
        end else begin
          read_beat[rid]++;
          if (rlast != (read_beat[rid] == read_lens[rid][0])) begin
            errors++;
            $error("%s: ID %0h beat %0d of %0d has RLAST %0b", Name, rid, read_beat[rid],
                   read_lens[rid][0], rlast);
          end
          if (read_beat[rid] == read_lens[rid][0]) begin
            read_beat[rid] = 0;
            void'(read_lens[rid].pop_front());
          end
        end
      end
    end
    writes_done_q <= writes_done;
    b_count_q <= b_count;
  end

  // B only after the WLAST of a write with its ID
  b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_done_q[bid] > b_count_q[bid])
  else $error("%s: B with ID %0h before the WLAST of its write", Name, bid);

endmodule

// Check both AXI ports of every instance
bind bry_top bry_axi_port_sva #(
    .Name("s_axi")
) u_s_axi_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (s_axi_awvalid),
    .awready (s_axi_awready),
    .awid    (s_axi_awid),
    .awaddr  (s_axi_awaddr),
    .awlen   (s_axi_awlen),
    .awsize  (s_axi_awsize),
    .awburst (s_axi_awburst),
    .awlock  (s_axi_awlock),
    .awcache (s_axi_awcache),
    .awprot  (s_axi_awprot),
    .awqos   (s_axi_awqos),
    .awregion(s_axi_awregion),
    .wvalid  (s_axi_wvalid),
    .wready  (s_axi_wready),
    .wdata   (s_axi_wdata),
    .wstrb   (s_axi_wstrb),
    .wlast   (s_axi_wlast),
    .bvalid  (s_axi_bvalid),
    .bready  (s_axi_bready),
    .bid     (s_axi_bid),
    .bresp   (s_axi_bresp),
    .arvalid (s_axi_arvalid),
    .arready (s_axi_arready),
    .arid    (s_axi_arid),
    .araddr  (s_axi_araddr),
    .arlen   (s_axi_arlen),
    .arsize  (s_axi_arsize),
    .arburst (s_axi_arburst),
    .arlock  (s_axi_arlock),
    .arcache (s_axi_arcache),
    .arprot  (s_axi_arprot),
    .arqos   (s_axi_arqos),
    .arregion(s_axi_arregion),
    .rvalid  (s_axi_rvalid),
    .rready  (s_axi_rready),
    .rid     (s_axi_rid),
    .rdata   (s_axi_rdata),
    .rresp   (s_axi_rresp),
    .rlast   (s_axi_rlast)
);

bind bry_top bry_axi_port_sva #(
    .Name("m_axi")
) u_m_axi_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (m_axi_awvalid),
    .awready (m_axi_awready),
    .awid    (m_axi_awid),
    .awaddr  (m_axi_awaddr),
    .awlen   (m_axi_awlen),
    .awsize  (m_axi_awsize),
    .awburst (m_axi_awburst),
    .awlock  (m_axi_awlock),
    .awcache (m_axi_awcache),
    .awprot  (m_axi_awprot),
    .awqos   (m_axi_awqos),
    .awregion(m_axi_awregion),
    .wvalid  (m_axi_wvalid),
    .wready  (m_axi_wready),
    .wdata   (m_axi_wdata),
    .wstrb   (m_axi_wstrb),
    .wlast   (m_axi_wlast),
    .bvalid  (m_axi_bvalid),
    .bready  (m_axi_bready),
    .bid     (m_axi_bid),
    .bresp   (m_axi_bresp),
    .arvalid (m_axi_arvalid),
    .arready (m_axi_arready),
    .arid    (m_axi_arid),
    .araddr  (m_axi_araddr),
    .arlen   (m_axi_arlen),
    .arsize  (m_axi_arsize),
    .arburst (m_axi_arburst),
    .arlock  (m_axi_arlock),
    .arcache (m_axi_arcache),
    .arprot  (m_axi_arprot),
    .arqos   (m_axi_arqos),
    .arregion(m_axi_arregion),
    .rvalid  (m_axi_rvalid),
    .rready  (m_axi_rready),
    .rid     (m_axi_rid),
    .rdata   (m_axi_rdata),
    .rresp   (m_axi_rresp),
    .rlast   (m_axi_rlast)
);
