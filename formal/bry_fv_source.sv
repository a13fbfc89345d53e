// Formal payload source

module bry_fv_source #(
    parameter int unsigned SlotW = 4,
    parameter int unsigned TagW  = 5
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         offer,
    input  logic              [TagW-1:0] watch_tag,
           bry_payload_if.src            payload,
    output logic              [TagW-1:0] sent_count
);

  logic row_q;
  logic [TagW-1:0] tag_q;
  logic watched;

  // Mark bit 0 of row 0 and bit 1 of row 1 of the watched flit only
  assign watched = tag_q == watch_tag;

  assign payload.valid = row_q || offer;
  assign payload.row   = row_q;
  assign sent_count    = tag_q + TagW'(row_q);

  always_comb begin
    payload.slots = '0;
    payload.slots[row_q] = watched;
  end

  // Offer row 1 as soon as row 0 is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q <= 1'b0;
      tag_q <= '0;
    end else if (payload.valid && payload.ready) begin
      row_q <= !row_q;
      if (row_q) begin
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  // The replay unit must take row 1 in the cycle after row 0
  logic row1_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row1_due_q <= 1'b0;
    end else begin
      row1_due_q <= payload.valid && payload.ready && !row_q;
    end
  end

  a_row1_taken :
  assert property (@(posedge clk) !(rst_n && row1_due_q) || (payload.ready && row_q));

endmodule
