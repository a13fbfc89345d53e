// Skid buffer output hold

module bry_skid_sva #(
    parameter int unsigned Width = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data
);

  // Hold output until taken
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind bry_skid bry_skid_sva #(
    .Width(Width)
) u_skid_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
