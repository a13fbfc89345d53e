// Formal harness of two replay and reorder pairs

module bry_seq_fv #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned ReorderDepth = 4,
    parameter int unsigned SlotW = 4,
    parameter int unsigned TagW = SeqW + 1,
    parameter int unsigned NakHoldoff = 4,
    parameter int unsigned ReplayTimeout = 16,
    parameter bit OneWay = 1'b1
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic               [1:0]                                 offer,
    input logic               [1:0]                                 spoil,
    input bry_pkg::flit_hdr_t [1:0]                                 junk_hdr,
    input logic               [1:0][bry_pkg::SlotsPerRow*SlotW-1:0] junk_slots,
    input logic               [1:0][                      TagW-1:0] watch_tag
);

  import bry_pkg::*;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q != !rst_n);

  bry_link_if link[2] ();
  bry_event_if events[2] ();
  bry_credit_if credit[2] ();
  bry_peer_if peer[2] ();
  bry_rxstate_if rxstate[2] ();
  bry_payload_if #(.SlotW(SlotW)) payload[2] ();
  bry_flit_if #(.SlotW(SlotW)) tx[2] ();
  bry_flit_if #(.SlotW(SlotW)) rx[2] ();
  bry_release_if #(.SlotW(SlotW)) released[2] ();

  logic [1:0][TagW-1:0] sent_count;
  logic [1:0][TagW-1:0] released_count;
  logic [1:0] data_lost;
  logic [1:0][bry_pkg::SeqW-1:0] lost_seq;

  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int unsigned Far = 1 - side;

    // Hold the link in RUN with short timers
    assign link[side].clear = 1'b0;
    assign link[side].open = 1'b1;
    assign link[side].data_ok = 1'b1;
    assign link[side].full_resend = 1'b0;
    assign link[side].state = LinkRun;
    assign link[side].resp_weight = 4'd2;
    assign link[side].nak_holdoff = 12'(NakHoldoff);
    assign link[side].replay_timeout = 16'(ReplayTimeout);
    assign credit[side].freed = '0;

    // Watch one flit per direction
    logic [TagW-1:0] watch_tag_q;

    always_ff @(posedge clk) begin
      watch_tag_q <= watch_tag[side];
    end

    m_watch_stable :
    assume property (@(posedge clk) !started_q || (watch_tag[side] == watch_tag_q));

    // Send data from side 0 only. Every flit carries the ack and NAK state whatever its type, so
    // traffic from side 1 changes nothing that side 1 receives.
    if (OneWay && side == 1) begin : g_quiet
      m_quiet :
      assume property (@(posedge clk) !offer[side]);
    end

    bry_fv_source #(
        .SlotW(SlotW),
        .TagW (TagW)
    ) u_source (
        .clk       (clk),
        .rst_n     (rst_n),
        .offer     (offer[side]),
        .watch_tag (watch_tag[side]),
        .payload   (payload[side]),
        .sent_count(sent_count[side])
    );

    bry_replay #(
        .SeqW       (SeqW),
        .ReplayDepth(ReplayDepth),
        .SlotW      (SlotW)
    ) u_replay (
        .clk    (clk),
        .rst_n  (rst_n),
        .payload(payload[side]),
        .tx     (tx[side]),
        .peer   (peer[side]),
        .rxstate(rxstate[side]),
        .credit (credit[side]),
        .link   (link[side]),
        .evt    (events[side])
    );

    bry_fv_channel #(
        .SlotW(SlotW)
    ) u_channel (
        .clk       (clk),
        .rst_n     (rst_n),
        .spoil     (spoil[side]),
        .junk_hdr  (junk_hdr[side]),
        .junk_slots(junk_slots[side]),
        .tx        (tx[side]),
        .rx        (rx[Far]),
        .data_lost (data_lost[side]),
        .lost_seq  (lost_seq[side])
    );

    bry_reorder #(
        .SeqW        (SeqW),
        .ReorderDepth(ReorderDepth),
        .SlotW       (SlotW)
    ) u_reorder (
        .clk        (clk),
        .rst_n      (rst_n),
        .rx         (rx[side]),
        .peer       (peer[side]),
        .rxstate    (rxstate[side]),
        .release_out(released[side]),
        .link       (link[side]),
        .evt        (events[side])
    );

    // Check what this side releases against the far source
    bry_fv_order #(
        .SeqW (SeqW),
        .SlotW(SlotW),
        .TagW (TagW)
    ) u_order (
        .clk           (clk),
        .rst_n         (rst_n),
        .watch_tag     (watch_tag[Far]),
        .sent_count    (sent_count[Far]),
        .release_in    (released[side]),
        .released_count(released_count[side])
    );

    // Remember the first lost DATA flit
    logic lost_q;
    logic [SeqW-1:0] lost_seq_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lost_q <= 1'b0;
      end else if (data_lost[Far]) begin
        lost_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (data_lost[Far] && !lost_q) begin
        lost_seq_q <= lost_seq[Far][SeqW-1:0];
      end
    end

    // Remember the first flit dropped beyond the reorder buffer
    logic drop_seen_q;
    logic [SeqW-1:0] drop_seq_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_seen_q <= 1'b0;
      end else if (u_reorder.in_data && u_reorder.in_beyond) begin
        drop_seen_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (u_reorder.in_data && u_reorder.in_beyond && !drop_seen_q) begin
        drop_seq_q <= u_reorder.in_seq;
      end
    end

    if (!OneWay || side == 1) begin : g_cover
      c_release :
      cover property (@(posedge clk) rst_n && released[side].valid);
      c_lost_released :
      cover property (@(posedge clk) rst_n && lost_q && released[side].valid &&
        (released[side].seq[SeqW-1:0] == lost_seq_q));
      c_drop :
      cover property (@(posedge clk) rst_n && u_reorder.in_data && u_reorder.in_beyond);
      c_drop_delivered :
      cover property (@(posedge clk) rst_n && drop_seen_q && released[side].valid &&
          (released[side].seq[SeqW-1:0] == drop_seq_q));
    end
  end

endmodule
