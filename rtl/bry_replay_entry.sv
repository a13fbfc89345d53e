// Replay entry map

module bry_replay_entry #(
    parameter  int unsigned Window = bry_pkg::SendWindow,
    parameter  int unsigned EntryW = $clog2(bry_pkg::ReplayDepth),
    localparam int unsigned MapW   = $clog2(Window)
) (
    input  logic                          clk,
    input  logic                          set,
    input  logic [  MapW-1:0]             set_index,
    input  logic [EntryW-1:0]             set_entry,
    input  logic [  MapW-1:0]             free_index,
    output logic [EntryW-1:0]             free_entry,
    input  logic [  MapW-1:0]             nak_index,
    output logic [EntryW-1:0]             nak_entry,
    input  logic [  MapW-1:0]             recent_index,
    output logic [EntryW-1:0]             recent_entry,
    input  logic [  MapW-1:0]             first_index,
    output logic [EntryW-1:0]             first_entry,
    input  logic [  MapW-1:0]             second_index,
    output logic [EntryW-1:0]             second_entry,
    output logic [Window-1:0][EntryW-1:0] entry
);

  // Look up the walker, NAK, recent-run and resend positions
  assign free_entry   = entry[free_index];
  assign nak_entry    = entry[nak_index];
  assign recent_entry = entry[recent_index];
  assign first_entry  = entry[first_index];
  assign second_entry = entry[second_index];

  // Write the entry of each new flit
  always_ff @(posedge clk) begin
    if (set) entry[set_index] <= set_entry;
  end

endmodule
