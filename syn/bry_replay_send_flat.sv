// bry_replay send path and replay SRAM for layout on their own

module bry_replay_send_flat
  import bry_pkg::*;
#(
    localparam int unsigned EntryW = $clog2(ReplayDepth)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    // Slot choice
    input  logic              phase,
    input  logic              row0_resend,
    input  logic              new_go,
    input  logic [EntryW-1:0] new_entry,
    input  logic              slot_resend,
    input  logic              slot_new,
    input  logic [EntryW-1:0] slot_entry,
    input  logic [  SeqW-1:0] slot_seq,
    input  logic              take_resend,
    input  logic [EntryW-1:0] cand_entry,
    input  logic              bypass,
    // Payload rows in, transmit rows out
    input  logic [  RowW-1:0] payload_slots,
    output logic [  RowW-1:0] tx_slots,
    // Write-holding register
    output logic              hold_valid,
    output logic [EntryW-1:0] hold_entry
);

  logic            ram_en;
  logic            ram_wr_req;
  logic [EntryW:0] ram_addr;
  logic [RowW-1:0] ram_wr_data;
  logic [RowW-1:0] ram_rd_data;

  // Leave open the strobes and row copy that only the checkers read
  bry_replay_send #(
      .SeqW (SeqW),
      .Depth(ReplayDepth),
      .SlotW(SlotW)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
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
      .payload_slots(payload_slots),
      .tx_slots     (tx_slots),
      .ram_en       (ram_en),
      .ram_rd_req   (),
      .ram_wr_req   (ram_wr_req),
      .ram_addr     (ram_addr),
      .ram_wr_data  (ram_wr_data),
      .ram_rd_data  (ram_rd_data),
      .hold_load    (),
      .hold_drain   (),
      .hold_valid   (hold_valid),
      .hold_entry   (hold_entry),
      .hold_data    ()
  );

  // Connect the SRAM as bry_replay does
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
