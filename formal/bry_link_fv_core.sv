// Packer, replay and reorder of one link side

module bry_link_fv_core #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned ReorderDepth = 4,
    parameter int unsigned RBufBeats = 4,
    parameter int unsigned WBufBeats = 4,
    parameter int unsigned QueueDepth = 4
) (
    input logic              clk,
    input logic              rst_n,
          bry_ax_if.dst      aw_stage,
          bry_ax_if.dst      ar_stage,
          bry_wstage_if.dst  w_stage,
          bry_rstage_if.dst  r_stage,
          bry_b_if.dst       b_stage,
          bry_release_if.src released,
          bry_credit_if.dst  credit,
          bry_flit_if.src    tx,
          bry_flit_if.dst    rx,
          bry_link_if.dst    link
);

  bry_payload_if payload ();
  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_event_if events ();

  // Slot packer
  bry_pack #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
  ) u_pack (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw     (aw_stage),
      .ar     (ar_stage),
      .w      (w_stage),
      .r      (r_stage),
      .b      (b_stage),
      .payload(payload),
      .peer   (peer),
      .link   (link)
  );

  // Sequencing and replay
  bry_replay #(
      .SeqW       (SeqW),
      .ReplayDepth(ReplayDepth)
  ) u_replay (
      .clk    (clk),
      .rst_n  (rst_n),
      .payload(payload),
      .tx     (tx),
      .peer   (peer),
      .rxstate(rxstate),
      .credit (credit),
      .link   (link),
      .evt    (events)
  );

  // Receive sequencing
  bry_reorder #(
      .SeqW        (SeqW),
      .ReorderDepth(ReorderDepth)
  ) u_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx),
      .peer       (peer),
      .rxstate    (rxstate),
      .release_out(released),
      .link       (link),
      .evt        (events)
  );

endmodule
