// Sequencing and replay

module bry_replay #(
    parameter int unsigned SeqW = bry_pkg::SeqW,
    parameter int unsigned ReplayDepth = bry_pkg::ReplayDepth,
    parameter int unsigned SlotW = bry_pkg::SlotW
) (
    input logic               clk,
    input logic               rst_n,
          bry_payload_if.dst  payload,
          bry_flit_if.src     tx,
          bry_peer_if.dst     peer,
          bry_rxstate_if.dst  rxstate,
          bry_credit_if.dst   credit,
          bry_link_if.dst     link,
          bry_event_if.replay evt
);

  localparam int unsigned RowW = bry_pkg::SlotsPerRow * SlotW;
  localparam int unsigned Window = bry_pkg::send_window(ReplayDepth, SeqW);
  localparam int unsigned MapW = $clog2(Window);
  localparam int unsigned EntryW = $clog2(ReplayDepth);
  localparam int unsigned RamAW = EntryW + 1;
  localparam int unsigned TimeoutW = 16;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [MapW-1:0] idx_t;

  // Flit slot state
  logic phase;
  logic row0_resend;
  logic new_go;
  logic new_ok;
  logic slot_resend;
  logic slot_new;
  seq_t slot_seq;
  entry_t slot_entry;
  logic bypass;

  // Sequencing and the free walker
  seq_t next_seq;
  seq_t base;
  seq_t cum;
  seq_t held_span;
  logic window_open;
  logic sack_on;
  seq_t sack_pos;
  seq_t sack_end;
  logic free_en;
  idx_t free_idx;
  idx_t set_index;

  // Peer header checks
  logic hdr_use;
  logic hdr_ok;
  logic cum_adv;
  seq_t target;
  seq_t peer_ack;
  seq_t peer_nak_seq;
  logic peer_single;
  idx_t nak_index;

  // Resend state
  logic nak_act;
  logic nak_new;
  logic resend_on;
  logic fire_full;
  logic full_retrain_q;
  logic [TimeoutW-1:0] timeout_cnt;
  logic take_resend;
  seq_t cand_seq;
  entry_t cand_entry;
  idx_t recent_index;

  // Sequence map, indexed by sequence modulo the window
  logic [Window-1:0] map_valid;
  logic [Window-1:0][EntryW-1:0] map_entry;
  logic free_valid;
  logic nak_seq_valid;
  entry_t nak_seq_entry;
  logic recent_next_valid;
  entry_t recent_next_entry;
  entry_t free_entry;

  // Resend scan
  idx_t scan_index;
  logic scan_found1;
  logic scan_found2;
  idx_t scan_first;
  idx_t scan_second;
  idx_t first_index;
  idx_t second_index;
  entry_t first_entry;
  entry_t second_entry;

  // Free list, with entries never used since the clear handed out first
  logic free_any;
  entry_t new_entry;
  logic [EntryW:0] fresh;
  logic [ReplayDepth-1:0][EntryW-1:0] free_mem;
  entry_t free_rd;
  entry_t free_wr;
  logic [EntryW:0] free_cnt;

  // Write-holding register for row 1
  logic hold_load;
  logic hold_drain;
  logic hold_valid;
  entry_t hold_entry;
  logic [RowW-1:0] hold_data;

  // Replay SRAM port
  logic ram_en;
  logic ram_rd_req;
  logic ram_wr_req;
  logic [RamAW-1:0] ram_addr;
  logic [RowW-1:0] ram_wr_data;
  logic [RowW-1:0] ram_rd_data;

  // Sequence, acknowledge and choose each slot
  bry_replay_ctrl #(
      .SeqW       (SeqW),
      .ReplayDepth(ReplayDepth)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .payload_valid    (payload.valid),
      .payload_ready    (payload.ready),
      .payload_row      (payload.row),
      .tx_valid         (tx.valid),
      .tx_row           (tx.row),
      .tx_hdr           (tx.hdr),
      .peer             (peer),
      .rxstate          (rxstate),
      .credit           (credit),
      .link             (link),
      .evt              (evt),
      .phase            (phase),
      .row0_resend      (row0_resend),
      .new_go           (new_go),
      .slot_resend      (slot_resend),
      .slot_new         (slot_new),
      .slot_seq         (slot_seq),
      .slot_entry       (slot_entry),
      .take_resend      (take_resend),
      .cand_entry       (cand_entry),
      .bypass           (bypass),
      .hold_valid       (hold_valid),
      .hold_entry       (hold_entry),
      .set_index        (set_index),
      .free_en          (free_en),
      .free_idx         (free_idx),
      .free_valid       (free_valid),
      .nak_index        (nak_index),
      .nak_seq_valid    (nak_seq_valid),
      .nak_seq_entry    (nak_seq_entry),
      .recent_index     (recent_index),
      .recent_next_valid(recent_next_valid),
      .recent_next_entry(recent_next_entry),
      .scan_index       (scan_index),
      .scan_found1      (scan_found1),
      .scan_first       (scan_first),
      .scan_found2      (scan_found2),
      .scan_second      (scan_second),
      .first_index      (first_index),
      .first_entry      (first_entry),
      .second_index     (second_index),
      .second_entry     (second_entry),
      .free_any         (free_any),
      .new_entry        (new_entry),
      .next_seq         (next_seq),
      .base             (base),
      .cum              (cum),
      .sack_on          (sack_on),
      .sack_pos         (sack_pos),
      .sack_end         (sack_end),
      .held_span        (held_span),
      .window_open      (window_open),
      .new_ok           (new_ok),
      .hdr_use          (hdr_use),
      .hdr_ok           (hdr_ok),
      .cum_adv          (cum_adv),
      .target           (target),
      .timeout_cnt      (timeout_cnt),
      .peer_ack         (peer_ack),
      .peer_nak_seq     (peer_nak_seq),
      .peer_single      (peer_single),
      .nak_act          (nak_act),
      .nak_new          (nak_new),
      .resend_on        (resend_on),
      .fire_full        (fire_full),
      .full_retrain_q   (full_retrain_q),
      .cand_seq         (cand_seq)
  );

  // Keep the valid bit of each sequence and scan the bits for resends
  bry_replay_valid #(
      .Window(Window)
  ) u_valid (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (link.clear),
      .set         (new_go),
      .set_index   (set_index),
      .free        (free_en),
      .free_index  (free_idx),
      .free_valid  (free_valid),
      .nak_index   (nak_index),
      .nak_valid   (nak_seq_valid),
      .recent_index(recent_index),
      .recent_valid(recent_next_valid),
      .scan_start  (scan_index),
      .found_first (scan_found1),
      .first       (scan_first),
      .found_second(scan_found2),
      .second      (scan_second),
      .valid       (map_valid)
  );

  // Keep the entry of each sequence
  bry_replay_entry #(
      .Window(Window),
      .EntryW(EntryW)
  ) u_entry (
      .clk         (clk),
      .set         (new_go),
      .set_index   (set_index),
      .set_entry   (new_entry),
      .free_index  (free_idx),
      .free_entry  (free_entry),
      .nak_index   (nak_index),
      .nak_entry   (nak_seq_entry),
      .recent_index(recent_index),
      .recent_entry(recent_next_entry),
      .first_index (first_index),
      .first_entry (first_entry),
      .second_index(second_index),
      .second_entry(second_entry),
      .entry       (map_entry)
  );

  // Pop and push the free list
  bry_replay_free #(
      .Depth(ReplayDepth)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (link.clear),
      .pop       (new_go),
      .push      (free_en),
      .push_entry(free_entry),
      .any       (free_any),
      .next_entry(new_entry),
      .fresh     (fresh),
      .mem       (free_mem),
      .rd        (free_rd),
      .wr        (free_wr),
      .count     (free_cnt)
  );

  // Share the SRAM port and drive the transmit rows
  bry_replay_send #(
      .SeqW (SeqW),
      .Depth(ReplayDepth),
      .SlotW(SlotW)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (link.clear),
      .phase        (phase),
      .row0_resend  (row0_resend),
      .new_go       (new_go),
      .new_entry    (new_entry),
      .slot_resend  (slot_resend),
      .slot_new     (slot_new),
      .slot_entry   (slot_entry),
      .slot_seq     (slot_seq),
      .take_resend  (take_resend),
      .cand_entry   (cand_entry),
      .bypass       (bypass),
      .payload_slots(payload.slots),
      .tx_slots     (tx.slots),
      .ram_en       (ram_en),
      .ram_rd_req   (ram_rd_req),
      .ram_wr_req   (ram_wr_req),
      .ram_addr     (ram_addr),
      .ram_wr_data  (ram_wr_data),
      .ram_rd_data  (ram_rd_data),
      .hold_load    (hold_load),
      .hold_drain   (hold_drain),
      .hold_valid   (hold_valid),
      .hold_entry   (hold_entry),
      .hold_data    (hold_data)
  );

  bry_ram_1rw #(
      .Depth(2 * ReplayDepth),
      .Width(RowW)
  ) u_ram (
      .clk    (clk),
      .en     (ram_en),
      .wr     (ram_wr_req),
      .addr   (ram_addr),
      .wr_data(ram_wr_data),
      .rd_data(ram_rd_data)
  );

endmodule
