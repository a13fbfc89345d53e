// Skid buffer output hold

module bry_skid_sva #(
    parameter int unsigned Width = 64,
    parameter logic [Width-1:0] ResetMask = '1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data
);

  logic             rst_n_q;
  logic [Width-1:0] out_data_q;

  // Keep one cycle of history in flops
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    out_data_q <= out_data;
  end

  // Hold output until taken
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Leave reset with the reset bits at zero
  a_reset_value :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> (out_data & ResetMask) == '0);

  // Change the output only with a new entry presented
  a_idle_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !out_valid |-> out_data == out_data_q);

endmodule

bind bry_skid bry_skid_sva #(
    .Width    (Width),
    .ResetMask(ResetMask)
) u_skid_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
