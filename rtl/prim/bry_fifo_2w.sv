// Two-write one-read FIFO on two banks

module bry_fifo_2w #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in0_valid,
    output logic              in0_ready,
    input  logic [ Width-1:0] in0_data,
    input  logic              in1_valid,
    output logic              in1_ready,
    input  logic [ Width-1:0] in1_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned BankCountW = $clog2(BankDepth + 1);

  if ((Depth % 2 != 0) || (Depth < 2)) begin : g_bad_depth
    $error("bry_fifo_2w: depth %0d is not a positive even number", Depth);
  end

  logic wr_bank_q;
  logic rd_bank_q;
  logic [1:0] bank_push0;
  logic [1:0] bank_push1;
  logic [1:0] bank_in_valid;
  logic [1:0] bank_in_ready;
  logic [Width-1:0] bank_in_data[2];
  logic [1:0] bank_out_valid;
  logic [1:0] bank_out_ready;
  logic [Width-1:0] bank_out_data[2];
  logic [BankCountW-1:0] bank_count[2];

  // Steer port 0 to the write bank and port 1 to the other bank. Entries
  // alternate banks by write index, so reads alternate in the same order.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_push0[b] = in0_valid && (wr_bank_q == 1'(b));
    assign bank_push1[b] = in1_valid && (wr_bank_q != 1'(b));
    assign bank_in_valid[b] = bank_push0[b] || bank_push1[b];
    assign bank_in_data[b] = (wr_bank_q == 1'(b)) ? in0_data : in1_data;
    assign bank_out_ready[b] = out_ready && (rd_bank_q == 1'(b));

    bry_fifo #(
        .Width(Width),
        .Depth(BankDepth)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (bank_in_valid[b]),
        .in_ready (bank_in_ready[b]),
        .in_data  (bank_in_data[b]),
        .out_valid(bank_out_valid[b]),
        .out_ready(bank_out_ready[b]),
        .out_data (bank_out_data[b]),
        .count    (bank_count[b])
    );
  end

  assign in0_ready = bank_in_ready[wr_bank_q];
  assign in1_ready = bank_in_ready[!wr_bank_q];
  assign out_valid = bank_out_valid[rd_bank_q];
  assign out_data = bank_out_data[rd_bank_q];
  assign count = CountW'(bank_count[0]) + CountW'(bank_count[1]);

  // Advance the bank toggles
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      if (in0_valid && !in1_valid) begin
        wr_bank_q <= !wr_bank_q;
      end
      if (out_valid && out_ready) begin
        rd_bank_q <= !rd_bank_q;
      end
    end
  end

endmodule
