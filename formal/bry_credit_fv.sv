// Formal harness of credits across two linked sides

module bry_credit_fv #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned NakHoldoff = 4,
    parameter int unsigned ReplayTimeout = 16,
    parameter int unsigned RespWeight = 2,
    parameter bit OneWay = 1'b0
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic               [1:0]                                aw_valid,
    input logic               [1:0]                                ar_valid,
    input logic               [1:0][bry_pkg::MaxMsgBeats-1:0]      w_valid,
    input logic               [1:0][bry_pkg::MaxMsgBeats-1:0]      w_last,
    input logic               [1:0][bry_pkg::MaxMsgBeats-1:0]      w_full,
    input logic               [1:0][bry_pkg::MaxMsgBeats-1:0]      r_valid,
    input bry_pkg::r_side_t   [1:0][bry_pkg::MaxMsgBeats-1:0]      r_side,
    input logic               [1:0]                                b_valid,
    input logic               [1:0][   bry_pkg::Channels-1:0][1:0] push,
    input logic               [1:0][   bry_pkg::Channels-1:0]      pop,
    input logic               [1:0]                                spoil,
    input bry_pkg::flit_hdr_t [1:0]                                junk_hdr
);

  import bry_pkg::*;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q   <= rst_n;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q != !rst_n);

  bry_link_if link[2] ();
  bry_flit_if tx[2] ();
  bry_flit_if rx[2] ();
  bry_credit_if credit[2] ();

  logic [1:0][Channels-1:0][CreditW-1:0] consumed;
  logic [1:0][Channels-1:0][CreditW-1:0] in_use;
  logic [1:0][Channels-1:0][CreditW-1:0] held;
  logic [1:0][Channels-1:0][CreditW-1:0] pushed;

  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int unsigned Far = 1 - side;

    bry_ax_if aw_stage ();
    bry_ax_if ar_stage ();
    bry_wstage_if w_stage ();
    bry_rstage_if r_stage ();
    bry_b_if b_stage ();
    bry_release_if released ();

    // Hold the link in RUN with short timers
    assign link[side].clear = 1'b0;
    assign link[side].open = 1'b1;
    assign link[side].data_ok = 1'b1;
    assign link[side].full_resend = 1'b0;
    assign link[side].state = LinkRun;
    assign link[side].resp_weight = 4'(RespWeight);
    assign link[side].nak_holdoff = 12'(NakHoldoff);
    assign link[side].replay_timeout = 16'(ReplayTimeout);

    // Stage any message in any cycle. With OneWay, side 1 sends only NULL flits, which still
    // carry its credit counts.
    logic quiet;

    assign quiet = OneWay && (side == 1);
    assign aw_stage.valid = aw_valid[side] && !quiet;
    assign aw_stage.ax = '0;
    assign ar_stage.valid = ar_valid[side] && !quiet;
    assign ar_stage.ax = '0;
    assign w_stage.valid = quiet ? '0 : w_valid[side];
    assign w_stage.last = w_last[side];
    assign w_stage.full = w_full[side];
    assign w_stage.data = '0;
    assign w_stage.strb = '0;
    assign r_stage.valid = quiet ? '0 : r_valid[side];
    assign r_stage.side = r_side[side];
    assign r_stage.data = '0;
    assign b_stage.valid = b_valid[side] && !quiet;
    assign b_stage.b = '0;

    bry_link_fv_core #(
        .SeqW        (SeqW),
        .ReplayDepth (Depth),
        .ReorderDepth(Depth),
        .RBufBeats   (Depth),
        .WBufBeats   (Depth),
        .QueueDepth  (Depth)
    ) u_core (
        .clk     (clk),
        .rst_n   (rst_n),
        .aw_stage(aw_stage),
        .ar_stage(ar_stage),
        .w_stage (w_stage),
        .r_stage (r_stage),
        .b_stage (b_stage),
        .released(released),
        .credit  (credit[side]),
        .tx      (tx[side]),
        .rx      (rx[side]),
        .link    (link[side])
    );

    assign consumed[side] = u_core.u_pack.consumed;
    assign in_use[side]   = u_core.u_pack.in_use;

    // Receive buffers in place of bry_unpack
    bry_fv_rxbuf u_rxbuf (
        .clk   (clk),
        .rst_n (rst_n),
        .push  (push[side]),
        .pop   (pop[side]),
        .held  (held[side]),
        .pushed(pushed[side]),
        .popped(),
        .credit(credit[side])
    );

    // Push no more than the far packer has sent
    for (genvar ch = 0; ch < Channels; ch++) begin : g_push
      m_push_sent :
      assume property (@(posedge clk) (CreditW'(push[side][ch][0]) + CreditW'(push[side][ch][1])) <=
          CreditW'(consumed[Far][ch] - pushed[side][ch]));
    end
  end

  // Channel that loses or spoils whole flits
  for (genvar side = 0; side < 2; side++) begin : g_channel
    logic data_lost;
    logic [bry_pkg::SeqW-1:0] lost_seq;

    bry_fv_channel #(
        .SlotW(SlotW)
    ) u_channel (
        .clk       (clk),
        .rst_n     (rst_n),
        .spoil     (spoil[side]),
        .junk_hdr  (junk_hdr[side]),
        .junk_slots('0),
        .tx        (tx[side]),
        .rx        (rx[1-side]),
        .data_lost (data_lost),
        .lost_seq  (lost_seq)
    );
  end

  // Compare the credits of each sender with the far buffers
  for (genvar side = 0; side < (OneWay ? 1 : 2); side++) begin : g_credit
    localparam int unsigned Far = 1 - side;

    // Credit counts on their way back from the far side
    logic channel_hdr;
    flit_hdr_t channel_q;
    logic peer_hdr;
    flit_hdr_t peer_q;

    assign channel_hdr = g_channel[Far].u_channel.valid_q && !g_channel[Far].u_channel.row_q;
    assign channel_q = g_channel[Far].u_channel.hdr_q;
    assign peer_hdr = g_side[side].u_core.peer.valid;
    assign peer_q = g_side[side].u_core.peer.hdr;

    for (genvar ch = 0; ch < Channels; ch++) begin : g_ch
      logic [CreditW-1:0] returned;
      logic [CreditW-1:0] freed;
      logic [CreditW-1:0] span;
      logic [CreditW+1:0] total;

      assign returned = g_side[side].u_core.u_pack.returned[ch];
      assign freed = credit[Far].freed[ch];
      assign span = freed - returned;
      assign total = (CreditW + 2)'(CreditW'(consumed[side][ch] - pushed[Far][ch])) +
          (CreditW + 2)'(CreditW'(pushed[Far][ch] - freed)) + (CreditW + 2)'(span);

      // Helper invariants: the far buffer holds what was pushed and not freed, sent, pushed,
      // freed and returned counts lie in that order within the pool, and every count on its
      // way back lies between the returned and the freed count
      a_inv_held :
      assert property (@(posedge clk) !rst_n || held[Far][ch] == CreditW'(pushed[Far][ch] - freed));
      a_inv_order :
      assert property (@(posedge clk) !rst_n || total <= (CreditW + 2)'(Depth));
      a_inv_channel :
      assert property (@(posedge clk) !rst_n || !channel_hdr || channel_q.credit_ch != ch ||
          CreditW'(channel_q.credit_cnt - returned) <= span);
      a_inv_peer :
      assert property (@(posedge clk) !rst_n || !peer_hdr || peer_q.credit_ch != ch ||
          CreditW'(peer_q.credit_cnt - returned) <= span);

      a_in_use_bound :
      assert property (@(posedge clk) !rst_n || in_use[side][ch] <= CreditW'(Depth));
      a_held_bound :
      assert property (@(posedge clk) !rst_n || held[Far][ch] <= in_use[side][ch]);

      // Reach an empty pool and a credit coming back to it
      if (side == 0) begin : g_cover
        logic [CreditW-1:0] in_use_q;

        always_ff @(posedge clk) begin
          in_use_q <= in_use[side][ch];
        end

        c_pool_empty :
        cover property (@(posedge clk) rst_n && in_use[side][ch] == CreditW'(Depth));
        c_credit_back :
        cover property (@(posedge clk) rst_n && rst_n_q && started_q &&
            in_use_q == CreditW'(Depth) && in_use[side][ch] < CreditW'(Depth));
      end
    end
  end

endmodule
