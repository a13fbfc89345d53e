// bry_replay entry map for layout on its own

module bry_replay_entry_flat
  import bry_pkg::*;
#(
    localparam int unsigned MapW   = $clog2(SendWindow),
    localparam int unsigned EntryW = $clog2(ReplayDepth)
) (
    input  logic              clk,
    input  logic              set,
    input  logic [  MapW-1:0] set_index,
    input  logic [EntryW-1:0] set_entry,
    input  logic [  MapW-1:0] free_index,
    output logic [EntryW-1:0] free_entry,
    input  logic [  MapW-1:0] nak_index,
    output logic [EntryW-1:0] nak_entry,
    input  logic [  MapW-1:0] recent_index,
    output logic [EntryW-1:0] recent_entry,
    input  logic [  MapW-1:0] first_index,
    output logic [EntryW-1:0] first_entry,
    input  logic [  MapW-1:0] second_index,
    output logic [EntryW-1:0] second_entry
);

  // Leave open the whole map, which only the checkers read
  bry_replay_entry #(
      .Window(SendWindow),
      .EntryW(EntryW)
  ) u_entry (
      .clk         (clk),
      .set         (set),
      .set_index   (set_index),
      .set_entry   (set_entry),
      .free_index  (free_index),
      .free_entry  (free_entry),
      .nak_index   (nak_index),
      .nak_entry   (nak_entry),
      .recent_index(recent_index),
      .recent_entry(recent_entry),
      .first_index (first_index),
      .first_entry (first_entry),
      .second_index(second_index),
      .second_entry(second_entry),
      .entry       ()
  );

endmodule
