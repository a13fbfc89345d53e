// Formal reference queue

module bry_fv_queue #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              push,
    input  logic [ Width-1:0] push_data,
    input  logic              pop,
    output logic [ Width-1:0] front,
    output logic [CountW-1:0] count
);

  logic [Depth-1:0][Width-1:0] entry_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic take;

  assign take  = push && (count != CountW'(Depth) || pop);

  assign front = entry_q[head_q];

  // Advance pointers, a push into a full queue is lost
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_q <= '0;
      tail_q <= '0;
      count  <= '0;
    end else begin
      if (take) begin
        tail_q <= (tail_q == PtrW'(Depth - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop && count != '0) begin
        head_q <= (head_q == PtrW'(Depth - 1)) ? '0 : head_q + 1'b1;
      end
      count <= count + CountW'(take) - CountW'(pop && count != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entry_q[tail_q] <= push_data;
    end
  end

endmodule
