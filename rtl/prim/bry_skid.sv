// Two-entry skid buffer that registers ready

module bry_skid #(
    parameter int unsigned Width = 64,
    parameter logic [Width-1:0] ScrubKeep = '1,
    parameter logic [Width-1:0] ScrubSet = '0,
    parameter logic [Width-1:0] ResetMask = '1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             scrub,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             main_valid;
  logic [Width-1:0] main_data;
  logic             main_free;
  logic             main_load;
  logic             spare_valid;
  logic [Width-1:0] spare_data;
  logic [Width-1:0] spare_view;
  logic             take;

  assign in_ready  = rst_n && !spare_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;
  assign take      = in_valid && in_ready;
  assign main_free = !main_valid || out_ready;

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid  <= spare_valid || take;
        spare_valid <= 1'b0;
      end else if (take) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // Rewrite the entry behind the presented one on scrub. The presented entry
  // must complete unchanged, but nothing behind it may leave as it was.
  assign spare_view = scrub ? ((spare_data & ScrubKeep) | ScrubSet) : spare_data;

  // Load the presented entry only when one moves in. The ResetMask bits then
  // hold their reset value or the last transfer while out_valid is low,
  // never an idle input such as a RAM read of an empty buffer.
  assign main_load  = main_free && (spare_valid || take) && !clear;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Width; i++) begin
      if (!rst_n && ResetMask[i]) begin
        main_data[i] <= 1'b0;
      end else if (main_load) begin
        main_data[i] <= spare_valid ? spare_view[i] : in_data[i];
      end
    end
  end

  // Fill or scrub the spare entry
  always_ff @(posedge clk) begin
    if (!main_free) begin
      if (take) begin
        spare_data <= in_data;
      end else begin
        spare_data <= spare_view;
      end
    end
  end

endmodule
