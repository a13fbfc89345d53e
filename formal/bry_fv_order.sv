// Formal in-order delivery checker

module bry_fv_order #(
    parameter int unsigned SeqW  = 4,
    parameter int unsigned SlotW = 4,
    parameter int unsigned TagW  = 5
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic              [TagW-1:0] watch_tag,
    input  logic              [TagW-1:0] sent_count,
           bry_release_if.dst            release_in,
    output logic              [TagW-1:0] released_count
);

  import bry_pkg::SlotsPerRow;

  localparam int unsigned HdrSeqW = bry_pkg::SeqW;

  logic [TagW-1:0] count_q;
  logic [TagW-1:0] in_flight;
  logic watched;
  logic [1:0] marks;

  // Read the marks that the source put in bit 0 of slot 0 and bit 1 of slot 8
  assign watched = count_q == watch_tag;
  assign marks = {release_in.slots[SlotsPerRow][1], release_in.slots[0][0]};
  assign in_flight = sent_count - count_q;
  assign released_count = count_q;

  // Count released flits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (release_in.valid) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Every release was sent, is the next in order and carries its own payload
  a_release_sent :
  assert property (@(posedge clk) !(rst_n && release_in.valid) || (in_flight != '0));
  a_release_seq :
  assert property (@(posedge clk) !(rst_n && release_in.valid) ||
      (release_in.seq == HdrSeqW'(count_q[SeqW-1:0])));
  a_release_data :
  assert property (@(posedge clk) !(rst_n && release_in.valid) || (marks == {2{watched}}));

  // Keep the tag counters from aliasing
  a_tag_room :
  assert property (@(posedge clk) !rst_n || (in_flight != '1));

endmodule
