// Saturating event counter

module bry_lsm_counter #(
    parameter int unsigned IncW = 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clear,
    input  logic [IncW-1:0] inc,
    output logic [    31:0] count
);

  logic [32:0] sum;

  assign sum = {1'b0, count} + 33'(inc);

  // Count up to all ones, a write clears and wins over an event
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
    end else if (inc != '0) begin
      count <= sum[32] ? '1 : sum[31:0];
    end
  end

endmodule
