// Two-write FIFO port and bank checks

module bry_fifo_2w_sva #(
    parameter  int unsigned Depth      = 8,
    localparam int unsigned BankDepth  = Depth / 2,
    localparam int unsigned BankCountW = $clog2(BankDepth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  in0_valid,
    input logic                  in0_ready,
    input logic                  in1_valid,
    input logic                  in1_ready,
    input logic [BankCountW-1:0] bank_count[2]
);

  // Use port 1 only together with port 0, or entries leave out of order
  a_port1_with_port0 :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in1_valid |-> in0_valid);

  // Push only into room
  a_port0_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in0_valid |-> in0_ready);
  a_port1_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in1_valid |-> in1_ready);

  // Keep the banks within one entry of each other
  a_banks_even :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (int'(bank_count[0]) - int'(bank_count[1]) <= 1) &&
      (int'(bank_count[1]) - int'(bank_count[0]) <= 1));

endmodule

bind bry_fifo_2w bry_fifo_2w_sva #(
    .Depth(Depth)
) u_fifo_2w_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .in0_valid (in0_valid),
    .in0_ready (in0_ready),
    .in1_valid (in1_valid),
    .in1_ready (in1_ready),
    .bank_count(bank_count)
);
