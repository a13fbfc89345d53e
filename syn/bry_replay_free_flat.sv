// bry_replay free list for layout on its own

module bry_replay_free_flat
  import bry_pkg::*;
#(
    localparam int unsigned EntryW = $clog2(ReplayDepth)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              pop,
    input  logic              push,
    input  logic [EntryW-1:0] push_entry,
    output logic              any,
    output logic [EntryW-1:0] next_entry
);

  // Leave open the list state that only the checkers read
  bry_replay_free #(
      .Depth(ReplayDepth)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .pop       (pop),
      .push      (push),
      .push_entry(push_entry),
      .any       (any),
      .next_entry(next_entry),
      .fresh     (),
      .mem       (),
      .rd        (),
      .wr        (),
      .count     ()
  );

endmodule
