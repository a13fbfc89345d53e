// FIFO occupancy checks

module bry_fifo_sva #(
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              out_valid,
    input logic              out_ready,
    input logic [CountW-1:0] count,
    input logic [       1:0] pf_count
);

  // Check occupancy bounds
  a_pf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pf_count <= 2'd2);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && out_ready && count >= CountW'(2) |=> out_valid);

endmodule

bind bry_fifo bry_fifo_sva #(
    .Depth(Depth)
) u_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count),
    .pf_count (pf_count)
);
