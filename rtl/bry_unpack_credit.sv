// Receive buffer credit counters

module bry_unpack_credit
  import bry_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input handshake_t r_out,
    input handshake_t w_out,
    input handshake_t aw_out,
    input handshake_t ar_out,
    input handshake_t b_out,
    output logic [Channels-1:0][CreditW-1:0] freed
);

  // Count freed entries
  logic [Channels-1:0] freed_inc;
  logic [Channels-1:0][CreditW-1:0] freed_q;

  assign freed_inc[ChR]  = r_out.valid && r_out.ready;
  assign freed_inc[ChW]  = w_out.valid && w_out.ready;
  assign freed_inc[ChAw] = aw_out.valid && aw_out.ready;
  assign freed_inc[ChAr] = ar_out.valid && ar_out.ready;
  assign freed_inc[ChB]  = b_out.valid && b_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      freed_q <= '0;
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        freed_q[ch] <= freed_q[ch] + CreditW'(freed_inc[ch]);
      end
    end
  end

  assign freed = freed_q;

endmodule
