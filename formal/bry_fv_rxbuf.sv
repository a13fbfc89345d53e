// Receive buffer occupancy and freed counts

module bry_fv_rxbuf (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic             [bry_pkg::Channels-1:0][                 1:0] push,
    input  logic             [bry_pkg::Channels-1:0]                       pop,
    output logic             [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] held,
    output logic             [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] pushed,
    output logic             [bry_pkg::Channels-1:0]                       popped,
           bry_credit_if.src                                               credit
);

  import bry_pkg::*;

  logic [Channels-1:0][CreditW-1:0] freed_q;
  logic [Channels-1:0] pop_ok;

  // Count pushes, pops and freed entries the way bry_unpack does
  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      pop_ok[ch] = pop[ch] && (held[ch] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      pushed <= '0;
      freed_q <= '0;
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        held[ch] <= held[ch] + CreditW'(push[ch][0]) + CreditW'(push[ch][1]) - CreditW'(pop_ok[ch]);
        pushed[ch] <= pushed[ch] + CreditW'(push[ch][0]) + CreditW'(push[ch][1]);
        freed_q[ch] <= freed_q[ch] + CreditW'(pop_ok[ch]);
      end
    end
  end

  assign credit.freed = freed_q;
  assign popped = pop_ok;

endmodule
