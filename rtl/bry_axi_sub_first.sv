// Find-first request over a flop vector

module bry_axi_sub_first #(
    parameter  int unsigned Width  = bry_pkg::MaxOutstanding,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] request,
    output logic              any,
    output logic [ Width-1:0] onehot,
    output logic [IndexW-1:0] index
);

  // Build the inclusive prefix OR in log2(Width) levels
  always_comb begin
    logic [Width-1:0] prefix;
    prefix = request;
    for (int span = 1; span < Width; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    onehot = request & ~(prefix << 1);
    any = prefix[Width-1];
  end

  // Encode the one-hot position bit by bit
  always_comb begin
    for (int bit_index = 0; bit_index < IndexW; bit_index++) begin
      logic [Width-1:0] position_mask;
      for (int i = 0; i < Width; i++) begin
        position_mask[i] = ((i >> bit_index) & 1) == 1;
      end
      index[bit_index] = |(onehot & position_mask);
    end
  end

endmodule
