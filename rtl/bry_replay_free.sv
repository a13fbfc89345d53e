// Replay free list

module bry_replay_free #(
    parameter  int unsigned Depth  = bry_pkg::ReplayDepth,
    localparam int unsigned EntryW = $clog2(Depth)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          pop,
    input  logic                          push,
    input  logic [EntryW-1:0]             push_entry,
    output logic                          any,
    output logic [EntryW-1:0]             next_entry,
    output logic [  EntryW:0]             fresh,
    output logic [ Depth-1:0][EntryW-1:0] mem,
    output logic [EntryW-1:0]             rd,
    output logic [EntryW-1:0]             wr,
    output logic [  EntryW:0]             count
);

  localparam logic [EntryW:0] AllEntries = (EntryW + 1)'(Depth);

  // Hand out the entries never used since the clear first
  logic pop_fresh;
  logic pop_freed;

  assign any        = (fresh != AllEntries) || (count != '0);
  assign next_entry = (fresh != AllEntries) ? fresh[EntryW-1:0] : mem[rd];
  assign pop_fresh  = pop && (fresh != AllEntries);
  assign pop_freed  = pop && (fresh == AllEntries);

  // Pop and push the list
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh <= '0;
      rd    <= '0;
      wr    <= '0;
      count <= '0;
    end else begin
      if (pop_fresh) fresh <= fresh + 1'b1;
      if (pop_freed) rd <= rd + 1'b1;
      if (push) wr <= wr + 1'b1;
      count <= count + {{EntryW{1'b0}}, push} - {{EntryW{1'b0}}, pop_freed};
    end
  end

  always_ff @(posedge clk) begin
    if (push) mem[wr] <= push_entry;
  end

endmodule
