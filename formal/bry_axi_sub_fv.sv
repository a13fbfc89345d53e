// Formal harness of bry_axi_sub

module bry_axi_sub_fv
  import bry_pkg::*;
#(
    parameter int unsigned MaxOutstanding = 2,
    parameter int unsigned IdBits = 1,
    parameter int unsigned LenBits = 2,
    parameter int unsigned DataCutW = 2,
    parameter int unsigned AddrCutW = 12
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic [  IdBits-1:0] awid,
    input logic [AddrCutW-1:0] awaddr,
    input logic [    LenW-1:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                wvalid,
    input logic [DataCutW-1:0] wdata,
    input logic                wstrb_full,
    input logic                wlast,
    input logic                bready,
    input logic                arvalid,
    input logic [  IdBits-1:0] arid,
    input logic [AddrCutW-1:0] araddr,
    input logic [    LenW-1:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                rready,
    input logic                aw_stage_ready,
    input logic                ar_stage_ready,
    input logic                w_stage_pop,
    input logic                r_rx_valid,
    input logic [  IdBits-1:0] r_rx_id,
    input logic [DataCutW-1:0] r_rx_data,
    input logic [         1:0] r_rx_resp,
    input logic                r_rx_last,
    input logic                b_rx_valid,
    input logic [  IdBits-1:0] b_rx_id,
    input logic [         1:0] b_rx_resp,
    input logic                link_clear,
    input logic                link_open
);

  localparam int unsigned Ids = 2 ** IdBits;
  localparam int unsigned CountW = $clog2(MaxOutstanding + 1);
  localparam int unsigned WriteW = IdBits + LenW;

  // Unit ports
  logic                s_awready;
  logic                s_wready;
  logic                s_bvalid;
  logic [     IdW-1:0] s_bid;
  logic [         1:0] s_bresp;
  logic                s_arready;
  logic                s_rvalid;
  logic [     IdW-1:0] s_rid;
  logic [   DataW-1:0] s_rdata;
  logic [         1:0] s_rresp;
  logic                s_rlast;
  logic [DataCutW-1:0] rdata_cut;

  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_r_if r_rx ();
  bry_b_if b_rx ();
  bry_link_if link ();
  bry_event_if evt ();

  assign aw_stage.ready = aw_stage_ready;
  assign ar_stage.ready = ar_stage_ready;
  assign w_stage.pop = w_stage_pop;
  assign r_rx.valid = r_rx_valid;
  assign r_rx.data = DataW'(r_rx_data);
  assign r_rx.side = '{last: r_rx_last, resp: r_rx_resp, id: IdW'(r_rx_id)};
  assign b_rx.valid = b_rx_valid;
  assign b_rx.b = '{resp: b_rx_resp, id: IdW'(b_rx_id)};
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_open;
  assign link.full_resend = 1'b0;
  assign link.state = LinkRun;
  assign link.resp_weight = 4'd1;
  assign link.nak_holdoff = 12'd4;
  assign link.replay_timeout = 16'd8;
  assign rdata_cut = s_rdata[DataCutW-1:0];

  bry_axi_sub #(
      .MaxOutstanding(MaxOutstanding)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (s_awready),
      .s_axi_awid    (IdW'(awid)),
      .s_axi_awaddr  (AddrW'(awaddr)),
      .s_axi_awlen   (awlen),
      .s_axi_awsize  (awsize),
      .s_axi_awburst (awburst),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (s_wready),
      .s_axi_wdata   (DataW'(wdata)),
      .s_axi_wstrb   ({StrbW{wstrb_full}}),
      .s_axi_wlast   (wlast),
      .s_axi_bvalid  (s_bvalid),
      .s_axi_bready  (bready),
      .s_axi_bid     (s_bid),
      .s_axi_bresp   (s_bresp),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (s_arready),
      .s_axi_arid    (IdW'(arid)),
      .s_axi_araddr  (AddrW'(araddr)),
      .s_axi_arlen   (arlen),
      .s_axi_arsize  (arsize),
      .s_axi_arburst (arburst),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (4'd0),
      .s_axi_arregion(4'd0),
      .s_axi_rvalid  (s_rvalid),
      .s_axi_rready  (rready),
      .s_axi_rid     (s_rid),
      .s_axi_rdata   (s_rdata),
      .s_axi_rresp   (s_rresp),
      .s_axi_rlast   (s_rlast),
      .aw_stage      (aw_stage),
      .ar_stage      (ar_stage),
      .w_stage       (w_stage),
      .r_rx          (r_rx),
      .b_rx          (b_rx),
      .link          (link),
      .evt           (evt)
  );

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_sent;
  logic ar_sent;
  logic w_sent;
  logic r_rx_fire;
  logic b_rx_fire;

  assign aw_fire = awvalid && s_awready;
  assign w_fire = wvalid && s_wready;
  assign b_fire = s_bvalid && bready;
  assign ar_fire = arvalid && s_arready;
  assign r_fire = s_rvalid && rready;
  assign aw_sent = aw_stage.valid && aw_stage_ready;
  assign ar_sent = ar_stage.valid && ar_stage_ready;
  assign w_sent = w_stage_pop;
  assign r_rx_fire = r_rx_valid && r_rx.ready;
  assign b_rx_fire = b_rx_valid && b_rx.ready;

  // Register one cycle of history
  logic started_q = 1'b0;
  logic rst_n_q;
  logic awvalid_q;
  logic awready_q;
  logic [IdBits-1:0] awid_q;
  logic [AddrCutW-1:0] awaddr_q;
  logic [LenW-1:0] awlen_q;
  logic [2:0] awsize_q;
  logic [1:0] awburst_q;
  logic wvalid_q;
  logic wready_q;
  logic [DataCutW-1:0] wdata_q;
  logic wstrb_full_q;
  logic wlast_q;
  logic arvalid_q;
  logic arready_q;
  logic [IdBits-1:0] arid_q;
  logic [AddrCutW-1:0] araddr_q;
  logic [LenW-1:0] arlen_q;
  logic [2:0] arsize_q;
  logic [1:0] arburst_q;
  logic bvalid_q;
  logic bready_q;
  logic [IdW-1:0] bid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic rready_q;
  logic [IdW-1:0] rid_q;
  logic [DataCutW-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic r_rx_hold_q;
  logic [IdBits-1:0] r_rx_id_q;
  logic [DataCutW-1:0] r_rx_data_q;
  logic [1:0] r_rx_resp_q;
  logic r_rx_last_q;
  logic b_rx_hold_q;
  logic [IdBits-1:0] b_rx_id_q;
  logic [1:0] b_rx_resp_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q <= rst_n;
    awvalid_q <= awvalid;
    awready_q <= s_awready;
    awid_q <= awid;
    awaddr_q <= awaddr;
    awlen_q <= awlen;
    awsize_q <= awsize;
    awburst_q <= awburst;
    wvalid_q <= wvalid;
    wready_q <= s_wready;
    wdata_q <= wdata;
    wstrb_full_q <= wstrb_full;
    wlast_q <= wlast;
    arvalid_q <= arvalid;
    arready_q <= s_arready;
    arid_q <= arid;
    araddr_q <= araddr;
    arlen_q <= arlen;
    arsize_q <= arsize;
    arburst_q <= arburst;
    bvalid_q <= s_bvalid;
    bready_q <= bready;
    bid_q <= s_bid;
    bresp_q <= s_bresp;
    rvalid_q <= s_rvalid;
    rready_q <= rready;
    rid_q <= s_rid;
    rdata_q <= rdata_cut;
    rresp_q <= s_rresp;
    rlast_q <= s_rlast;
    r_rx_hold_q <= rst_n && r_rx_valid && !r_rx.ready && !link_clear;
    r_rx_id_q <= r_rx_id;
    r_rx_data_q <= r_rx_data;
    r_rx_resp_q <= r_rx_resp;
    r_rx_last_q <= r_rx_last;
    b_rx_hold_q <= rst_n && b_rx_valid && !b_rx.ready && !link_clear;
    b_rx_id_q <= b_rx_id;
    b_rx_resp_q <= b_rx_resp;
  end

  // Writes waiting for WLAST on s_axi, in AW order
  logic [WriteW-1:0] write_front;
  logic [CountW-1:0] write_count;
  logic [IdBits-1:0] write_front_id;
  logic [  LenW-1:0] write_front_len;
  logic [  LenW-1:0] w_beat_q;

  bry_fv_queue #(
      .Width(WriteW),
      .Depth(MaxOutstanding)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (aw_fire),
      .push_data({awid, awlen}),
      .pop      (w_fire && wlast),
      .front    (write_front),
      .count    (write_count)
  );

  assign {write_front_id, write_front_len} = write_front;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
    end
  end

  // Remote writes whose AW and WLAST beat have both left the staging
  logic [IdBits-1:0] sent_front_id;
  logic [CountW-1:0] sent_count;
  logic              sent_wlast;

  assign sent_wlast = w_sent && w_stage.last[0];

  bry_fv_queue #(
      .Width(IdBits),
      .Depth(MaxOutstanding)
  ) u_sent_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link_clear),
      .push     (aw_sent),
      .push_data(aw_stage.ax.id[IdBits-1:0]),
      .pop      (sent_wlast),
      .front    (sent_front_id),
      .count    (sent_count)
  );

  // Per-ID references
  logic [Ids-1:0][CountW-1:0] wlast_done_q;
  logic [Ids-1:0][CountW-1:0] far_b_q;
  logic [Ids-1:0][CountW-1:0] read_count;
  logic [Ids-1:0][  LenW-1:0] read_front;
  logic [Ids-1:0][  LenW-1:0] read_beat_q;
  logic [Ids-1:0][CountW-1:0] far_count;
  logic [Ids-1:0][  LenW-1:0] far_front;
  logic [Ids-1:0][  LenW-1:0] far_beat_q;

  for (genvar id = 0; id < Ids; id++) begin : g_id
    logic is_ar;
    logic is_r;
    logic is_far_ar;
    logic is_far_r;

    assign is_ar = ar_fire && (arid == IdBits'(id));
    assign is_r = r_fire && (s_rid == IdW'(id));
    assign is_far_ar = ar_sent && (ar_stage.ax.id == IdW'(id));
    assign is_far_r = r_rx_fire && (r_rx_id == IdBits'(id));

    // Reads accepted on s_axi and not yet ended by RLAST
    bry_fv_queue #(
        .Width(LenW),
        .Depth(MaxOutstanding)
    ) u_reads (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (is_ar),
        .push_data(arlen),
        .pop      (is_r && s_rlast),
        .front    (read_front[id]),
        .count    (read_count[id])
    );

    // Reads sent to the far side and not yet answered in full
    bry_fv_queue #(
        .Width(LenW),
        .Depth(MaxOutstanding)
    ) u_far_reads (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (link_clear),
        .push     (is_far_ar),
        .push_data(ar_stage.ax.len),
        .pop      (is_far_r && r_rx_last),
        .front    (far_front[id]),
        .count    (far_count[id])
    );

    // Count beats and completed writes
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_beat_q[id]  <= '0;
        wlast_done_q[id] <= '0;
      end else begin
        if (is_r) begin
          read_beat_q[id] <= s_rlast ? '0 : read_beat_q[id] + 1'b1;
        end
        wlast_done_q[id] <= wlast_done_q[id]
            + CountW'(w_fire && wlast && (write_front_id == IdBits'(id)))
            - CountW'(b_fire && (s_bid == IdW'(id)));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || link_clear) begin
        far_beat_q[id] <= '0;
        far_b_q[id] <= '0;
      end else begin
        if (is_far_r) begin
          far_beat_q[id] <= r_rx_last ? '0 : far_beat_q[id] + 1'b1;
        end
        far_b_q[id] <= far_b_q[id] + CountW'(sent_wlast && (sent_front_id == IdBits'(id)))
            - CountW'(b_rx_fire && (b_rx_id == IdBits'(id)));
      end
    end
  end

  // Reset in the first cycle
  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);

  // Manager on s_axi follows AXI
  logic hold_check;

  assign hold_check = rst_n && rst_n_q;

  m_quiet_in_reset :
  assume property (@(posedge clk) rst_n || !(awvalid || wvalid || arvalid));
  m_aw_hold :
  assume property (@(posedge clk) !(hold_check && awvalid_q && !awready_q) || (awvalid &&
      {awid, awaddr, awlen, awsize, awburst} ==
      {awid_q, awaddr_q, awlen_q, awsize_q, awburst_q}));
  m_ar_hold :
  assume property (@(posedge clk) !(hold_check && arvalid_q && !arready_q) || (arvalid &&
      {arid, araddr, arlen, arsize, arburst} ==
      {arid_q, araddr_q, arlen_q, arsize_q, arburst_q}));
  m_w_hold :
  assume property (@(posedge clk) !(hold_check && wvalid_q && !wready_q) || (wvalid &&
      {wdata, wstrb_full, wlast} == {wdata_q, wstrb_full_q, wlast_q}));
  m_wlast_on_len :
  assume property (@(posedge clk) !(wvalid && write_count != '0) ||
      (wlast == (w_beat_q == write_front_len)));

  // Scale burst lengths down
  m_awlen_small :
  assume property (@(posedge clk) awlen < LenW'(2 ** LenBits));
  m_arlen_small :
  assume property (@(posedge clk) arlen < LenW'(2 ** LenBits));

  // Packer pops only what is staged, W after its AW
  m_w_pop :
  assume property (@(posedge clk) !w_stage_pop || (w_stage.valid[0] && sent_count != '0));

  // Far side answers sent requests, per ID in order, and holds its buffer heads
  m_r_rx_known :
  assume property (@(posedge clk) !r_rx_valid || (far_count[r_rx_id] != '0 &&
      r_rx_last == (far_beat_q[r_rx_id] == far_front[r_rx_id])));
  m_b_rx_known :
  assume property (@(posedge clk) !b_rx_valid || far_b_q[b_rx_id] != '0);
  m_r_rx_hold :
  assume property (@(posedge clk) !r_rx_hold_q || (r_rx_valid &&
      {r_rx_id, r_rx_data, r_rx_resp, r_rx_last} ==
      {r_rx_id_q, r_rx_data_q, r_rx_resp_q, r_rx_last_q}));
  m_b_rx_hold :
  assume property (@(posedge clk) !b_rx_hold_q || (b_rx_valid &&
      {b_rx_id, b_rx_resp} == {b_rx_id_q, b_rx_resp_q}));

  // R and B hold VALID and payload until READY
  a_r_hold :
  assert property (@(posedge clk) !(hold_check && rvalid_q && !rready_q) || (s_rvalid &&
      {s_rid, rdata_cut, s_rresp, s_rlast} == {rid_q, rdata_q, rresp_q, rlast_q}));
  a_b_hold :
  assert property (@(posedge clk) !(hold_check && bvalid_q && !bready_q) || (s_bvalid &&
      {s_bid, s_bresp} == {bid_q, bresp_q}));

  // RLAST exactly on the last beat of an outstanding read
  a_r_known :
  assert property (@(posedge clk) !(rst_n && s_rvalid) || (s_rid < IdW'(Ids) &&
      read_count[s_rid[IdBits-1:0]] != '0));
  a_rlast :
  assert property (@(posedge clk) !(rst_n && s_rvalid) ||
      (s_rlast == (read_beat_q[s_rid[IdBits-1:0]] == read_front[s_rid[IdBits-1:0]])));

  // B only for a write whose WLAST was accepted
  a_b_after_wlast :
  assert property (@(posedge clk) !(rst_n && s_bvalid) || (s_bid < IdW'(Ids) &&
      wlast_done_q[s_bid[IdBits-1:0]] != '0));

  // W only for an accepted AW, tables within MaxOutstanding
  a_w_after_aw :
  assert property (@(posedge clk) !(rst_n && w_fire) || write_count != '0);
  a_writes_bound :
  assert property (@(posedge clk) !(rst_n && aw_fire) || write_count != CountW'(MaxOutstanding)
      || (w_fire && wlast));

  // Reach every antecedent
  c_r_stall :
  cover property (@(posedge clk) hold_check && s_rvalid && !rready && !s_rlast);
  c_b_stall :
  cover property (@(posedge clk) hold_check && s_bvalid && !bready && s_bresp == RespOkay);
  c_remote_rlast :
  cover property (@(posedge clk) rst_n && r_fire && s_rlast && s_rresp == RespOkay &&
      read_front[s_rid[IdBits-1:0]] != '0);
  c_local_rlast :
  cover property (@(posedge clk) rst_n && r_fire && s_rlast && s_rresp == RespSlverr &&
      read_front[s_rid[IdBits-1:0]] != '0);
  c_remote_b :
  cover property (@(posedge clk) rst_n && b_fire && s_bresp == RespExokay);
  c_local_b :
  cover property (@(posedge clk) rst_n && b_fire && s_bresp == RespSlverr && link_open);

endmodule
