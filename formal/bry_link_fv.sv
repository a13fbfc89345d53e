// Formal harness of two linked instances

module bry_link_fv #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned MaxOutstanding = 2,
    parameter int unsigned IdBits = 1,
    parameter int unsigned LenBits = 1,
    parameter int unsigned DataCutW = 2,
    parameter int unsigned AddrCutW = 8,
    parameter int unsigned HandshakeCycles = 3,
    parameter bit CleanChannel = 1'b0,
    parameter int unsigned RespBound = 48
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [1:0]                    s_awvalid,
    input logic [1:0][       IdBits-1:0] s_awid,
    input logic [1:0][     AddrCutW-1:0] s_awaddr,
    input logic [1:0][bry_pkg::LenW-1:0] s_awlen,
    input logic [1:0]                    s_wvalid,
    input logic [1:0][     DataCutW-1:0] s_wdata,
    input logic [1:0]                    s_wstrb_full,
    input logic [1:0]                    s_wlast,
    input logic [1:0]                    s_bready,
    input logic [1:0]                    s_arvalid,
    input logic [1:0][       IdBits-1:0] s_arid,
    input logic [1:0][     AddrCutW-1:0] s_araddr,
    input logic [1:0][bry_pkg::LenW-1:0] s_arlen,
    input logic [1:0]                    s_rready,
    input logic [1:0]                    mem_aw_accept,
    input logic [1:0]                    mem_w_accept,
    input logic [1:0]                    mem_ar_accept,
    input logic [1:0]                    mem_b_offer,
    input logic [1:0][              1:0] mem_b_resp,
    input logic [1:0]                    mem_r_offer,
    input logic [1:0][     DataCutW-1:0] mem_r_data,
    input logic [1:0][              1:0] mem_r_resp,
    input logic [1:0]                    drop
);

  import bry_pkg::*;

  localparam int unsigned WriteW = LenW;
  localparam int unsigned CountW = $clog2(MaxOutstanding + 1);
  localparam int unsigned PendW = 8;
  localparam int unsigned AgeW = $clog2(RespBound + 2);
  localparam int unsigned PhaseW = $clog2(HandshakeCycles + 2);

  // Reset in the first cycle
  logic started_q = 1'b0;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q   <= rst_n;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);

  // Link control, a simple handshake after reset and small timers
  logic [PhaseW-1:0] phase_q;
  link_state_e state;
  logic [3:0] resp_weight_q;
  logic [11:0] nak_holdoff_q;
  logic [15:0] replay_timeout_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      resp_weight_q <= 4'd2;
      nak_holdoff_q <= 12'd4;
      replay_timeout_q <= 16'd16;
    end else if (phase_q != PhaseW'(HandshakeCycles)) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  always_comb begin
    if (phase_q == '0) begin
      state = LinkFresh;
    end else if (phase_q != PhaseW'(HandshakeCycles)) begin
      state = LinkSync;
    end else begin
      state = LinkRun;
    end
  end

  bry_link_if link[2] ();
  bry_flit_if tx[2] ();
  bry_flit_if rx[2] ();

  // Per-side observations for the properties
  logic [1:0] s_aw_fire;
  logic [1:0] s_w_fire;
  logic [1:0] s_b_fire;
  logic [1:0] s_r_fire;
  logic [1:0] m_b_fire;
  logic [1:0] m_r_fire;
  logic [1:0] s_wready_out;
  logic [1:0] s_awready_out;
  logic [1:0] s_arready_out;
  logic [1:0] s_bvalid_out;
  logic [1:0] s_rvalid_out;

  for (genvar side = 0; side < 2; side++) begin : g_side
    axi_ax_t s_aw;
    axi_ax_t s_ar;
    axi_b_t s_b;
    logic s_awready;
    logic s_wready;
    logic s_arready;
    logic s_bvalid;
    logic s_rvalid;
    logic [IdW-1:0] s_rid;
    logic [DataW-1:0] s_rdata;
    logic [1:0] s_rresp;
    logic s_rlast;
    logic m_awvalid;
    logic m_awready;
    axi_ax_t m_aw;
    logic m_wvalid;
    logic m_wready;
    logic [DataW-1:0] m_wdata;
    logic [StrbW-1:0] m_wstrb;
    logic m_wlast;
    logic m_bvalid;
    logic m_bready;
    axi_b_t m_b;
    logic m_arvalid;
    logic m_arready;
    axi_ax_t m_ar;
    logic m_rvalid;
    logic m_rready;
    logic [IdW-1:0] m_rid;
    logic [DataCutW-1:0] m_rdata;
    logic [1:0] m_rresp;
    logic m_rlast;

    assign link[side].clear = 1'b0;
    assign link[side].open = 1'b1;
    assign link[side].data_ok = (state == LinkRun);
    assign link[side].full_resend = 1'b0;
    assign link[side].state = state;
    assign link[side].resp_weight = resp_weight_q;
    assign link[side].nak_holdoff = nak_holdoff_q;
    assign link[side].replay_timeout = replay_timeout_q;

    assign s_aw = '{
            region: '0,
            qos: '0,
            prot: '0,
            cache: '0,
            lock: 1'b0,
            burst: BurstIncr,
            size: 3'd0,
            len: s_awlen[side],
            addr: AddrW'(s_awaddr[side]),
            id: IdW'(s_awid[side])
        };
    assign s_ar = '{
            region: '0,
            qos: '0,
            prot: '0,
            cache: '0,
            lock: 1'b0,
            burst: BurstIncr,
            size: 3'd0,
            len: s_arlen[side],
            addr: AddrW'(s_araddr[side]),
            id: IdW'(s_arid[side])
        };

    bry_link_fv_side #(
        .SeqW          (SeqW),
        .ReplayDepth   (Depth),
        .ReorderDepth  (Depth),
        .RBufBeats     (Depth),
        .WBufBeats     (Depth),
        .QueueDepth    (Depth),
        .MaxOutstanding(MaxOutstanding)
    ) u_side (
        .clk      (clk),
        .rst_n    (rst_n),
        .s_awvalid(s_awvalid[side]),
        .s_awready(s_awready),
        .s_aw     (s_aw),
        .s_wvalid (s_wvalid[side]),
        .s_wready (s_wready),
        .s_wdata  (DataW'(s_wdata[side])),
        .s_wstrb  ({StrbW{s_wstrb_full[side]}}),
        .s_wlast  (s_wlast[side]),
        .s_bvalid (s_bvalid),
        .s_bready (s_bready[side]),
        .s_b      (s_b),
        .s_arvalid(s_arvalid[side]),
        .s_arready(s_arready),
        .s_ar     (s_ar),
        .s_rvalid (s_rvalid),
        .s_rready (s_rready[side]),
        .s_rid    (s_rid),
        .s_rdata  (s_rdata),
        .s_rresp  (s_rresp),
        .s_rlast  (s_rlast),
        .m_awvalid(m_awvalid),
        .m_awready(m_awready),
        .m_aw     (m_aw),
        .m_wvalid (m_wvalid),
        .m_wready (m_wready),
        .m_wdata  (m_wdata),
        .m_wstrb  (m_wstrb),
        .m_wlast  (m_wlast),
        .m_bvalid (m_bvalid),
        .m_bready (m_bready),
        .m_b      (m_b),
        .m_arvalid(m_arvalid),
        .m_arready(m_arready),
        .m_ar     (m_ar),
        .m_rvalid (m_rvalid),
        .m_rready (m_rready),
        .m_rid    (m_rid),
        .m_rdata  (DataW'(m_rdata)),
        .m_rresp  (m_rresp),
        .m_rlast  (m_rlast),
        .tx       (tx[side]),
        .rx       (rx[side]),
        .link     (link[side])
    );

    // Far memory behind the manager port
    bry_fv_axi_mem #(
        .Depth   (MaxOutstanding),
        .DataCutW(DataCutW)
    ) u_mem (
        .clk          (clk),
        .rst_n        (rst_n),
        .awvalid      (m_awvalid),
        .awready      (m_awready),
        .aw           (m_aw),
        .wvalid       (m_wvalid),
        .wready       (m_wready),
        .wlast        (m_wlast),
        .bvalid       (m_bvalid),
        .bready       (m_bready),
        .b            (m_b),
        .arvalid      (m_arvalid),
        .arready      (m_arready),
        .ar           (m_ar),
        .rvalid       (m_rvalid),
        .rready       (m_rready),
        .rid          (m_rid),
        .rdata        (m_rdata),
        .rresp        (m_rresp),
        .rlast        (m_rlast),
        .aw_accept    (mem_aw_accept[side]),
        .w_accept     (mem_w_accept[side]),
        .ar_accept    (mem_ar_accept[side]),
        .b_offer      (mem_b_offer[side]),
        .b_resp_choice(mem_b_resp[side]),
        .r_offer      (mem_r_offer[side]),
        .r_data_choice(mem_r_data[side]),
        .r_resp_choice(mem_r_resp[side])
    );

    assign s_aw_fire[side] = s_awvalid[side] && s_awready;
    assign s_w_fire[side] = s_wvalid[side] && s_wready;
    assign s_b_fire[side] = s_bvalid && s_bready[side];
    assign s_r_fire[side] = s_rvalid && s_rready[side];
    assign m_b_fire[side] = m_bvalid && m_bready;
    assign m_r_fire[side] = m_rvalid && m_rready;
    assign s_awready_out[side] = s_awready;
    assign s_wready_out[side] = s_wready;
    assign s_arready_out[side] = s_arready;
    assign s_bvalid_out[side] = s_bvalid;
    assign s_rvalid_out[side] = s_rvalid;

    // Local manager follows AXI and issues legal INCR bursts
    logic awvalid_q;
    logic awready_q;
    logic [IdBits+AddrCutW+LenW-1:0] aw_q;
    logic arvalid_q;
    logic arready_q;
    logic [IdBits+AddrCutW+LenW-1:0] ar_q;
    logic wvalid_q;
    logic wready_q;
    logic [DataCutW+1:0] w_q;
    logic [LenW-1:0] write_len;
    logic [CountW-1:0] write_count;
    logic [LenW-1:0] w_beat_q;

    always_ff @(posedge clk) begin
      awvalid_q <= s_awvalid[side];
      awready_q <= s_awready;
      aw_q <= {s_awid[side], s_awaddr[side], s_awlen[side]};
      arvalid_q <= s_arvalid[side];
      arready_q <= s_arready;
      ar_q <= {s_arid[side], s_araddr[side], s_arlen[side]};
      wvalid_q <= s_wvalid[side];
      wready_q <= s_wready;
      w_q <= {s_wdata[side], s_wstrb_full[side], s_wlast[side]};
    end

    bry_fv_queue #(
        .Width(WriteW),
        .Depth(MaxOutstanding)
    ) u_writes (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (s_aw_fire[side]),
        .push_data(s_awlen[side]),
        .pop      (s_w_fire[side] && s_wlast[side]),
        .front    (write_len),
        .count    (write_count)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w_beat_q <= '0;
      end else if (s_w_fire[side]) begin
        w_beat_q <= s_wlast[side] ? '0 : w_beat_q + 1'b1;
      end
    end

    m_quiet_in_reset :
    assume property (@(posedge clk) rst_n || !(s_awvalid[side] || s_wvalid[side] ||
        s_arvalid[side]));
    m_aw_hold :
    assume property (@(posedge clk) !(rst_n && rst_n_q && awvalid_q && !awready_q) ||
        (s_awvalid[side] && {s_awid[side], s_awaddr[side], s_awlen[side]} == aw_q));
    m_ar_hold :
    assume property (@(posedge clk) !(rst_n && rst_n_q && arvalid_q && !arready_q) ||
        (s_arvalid[side] && {s_arid[side], s_araddr[side], s_arlen[side]} == ar_q));
    m_w_hold :
    assume property (@(posedge clk) !(rst_n && rst_n_q && wvalid_q && !wready_q) ||
        (s_wvalid[side] && {s_wdata[side], s_wstrb_full[side], s_wlast[side]} == w_q));
    m_wlast_on_len :
    assume property (@(posedge clk) !(s_wvalid[side] && write_count != '0) ||
        (s_wlast[side] == (w_beat_q == write_len)));
    m_awlen_small :
    assume property (@(posedge clk) s_awlen[side] < LenW'(2 ** LenBits));
    m_arlen_small :
    assume property (@(posedge clk) s_arlen[side] < LenW'(2 ** LenBits));
  end

  // Channel that loses or spoils whole flits
  for (genvar side = 0; side < 2; side++) begin : g_channel
    logic data_lost;
    logic [bry_pkg::SeqW-1:0] lost_seq;

    bry_fv_channel #(
        .SlotW(SlotW),
        .Clean(CleanChannel)
    ) u_channel (
        .clk       (clk),
        .rst_n     (rst_n),
        .spoil     (drop[side]),
        .junk_hdr  ('0),
        .junk_slots('0),
        .tx        (tx[side]),
        .rx        (rx[1-side]),
        .data_lost (data_lost),
        .lost_seq  (lost_seq)
    );
  end

  // Credits: the sender never counts more in use than the far pool, and the far buffer
  // never holds more than the sender counts in use
  for (genvar side = 0; side < 2; side++) begin : g_credit
    localparam int unsigned Far = 1 - side;

    logic [Channels-1:0][CreditW-1:0] in_use;
    logic [Channels-1:0][CreditW-1:0] held;

    assign in_use = g_side[side].u_side.u_pack.in_use;
    assign held[ChR] = CreditW'(g_side[Far].u_side.u_unpack.r_count);
    assign held[ChW] = CreditW'(g_side[Far].u_side.u_unpack.w_count);
    assign held[ChAw] = CreditW'(g_side[Far].u_side.u_unpack.aw_count);
    assign held[ChAr] = CreditW'(g_side[Far].u_side.u_unpack.ar_count);
    assign held[ChB] = CreditW'(g_side[Far].u_side.u_unpack.b_count);

    for (genvar ch = 0; ch < Channels; ch++) begin : g_ch
      a_in_use_bound :
      assert property (@(posedge clk) !rst_n || in_use[ch] <= CreditW'(Depth));
      a_held_bound :
      assert property (@(posedge clk) !rst_n || held[ch] <= in_use[ch]);
      c_pool_full :
      cover property (@(posedge clk) rst_n && in_use[ch] == CreditW'(Depth));
    end
  end

  // Response bound: while responses wait between the far manager port and the local
  // subordinate port, one of them reaches the local port at least every RespBound cycles
  for (genvar side = 0; side < 2; side++) begin : g_resp
    localparam int unsigned Far = 1 - side;

    logic [PendW-1:0] pending_q;
    logic [AgeW-1:0] age_q;
    logic arrive;
    logic deliver;

    assign arrive  = m_b_fire[Far] || m_r_fire[Far];
    assign deliver = s_b_fire[side] || s_r_fire[side];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q <= '0;
        age_q <= '0;
      end else begin
        pending_q <= pending_q + PendW'(m_b_fire[Far]) + PendW'(m_r_fire[Far])
            - PendW'(s_b_fire[side]) - PendW'(s_r_fire[side]);
        if (pending_q == '0 || deliver) begin
          age_q <= '0;
        end else if (age_q != AgeW'(RespBound + 1)) begin
          age_q <= age_q + 1'b1;
        end
      end
    end

    if (CleanChannel) begin : g_ready
      // The local manager takes responses at once and sends only legal bursts
      m_bready :
      assume property (@(posedge clk) s_bready[side]);
      m_rready :
      assume property (@(posedge clk) s_rready[side]);
    end

    a_resp_bound :
    assert property (@(posedge clk) !rst_n || age_q <= AgeW'(RespBound));
    c_resp_late :
    cover property (@(posedge clk) rst_n && deliver && age_q == AgeW'(RespBound / 2) && arrive);
  end

endmodule
