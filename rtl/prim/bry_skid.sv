// Two-entry skid buffer that registers ready

module bry_skid #(
    parameter int unsigned Width = 64,
    parameter logic [Width-1:0] ScrubKeep = '1,
    parameter logic [Width-1:0] ScrubSet = '0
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
  logic             spare_valid;
  logic [Width-1:0] spare_data;
  logic [Width-1:0] spare_view;

  assign in_ready  = rst_n && !spare_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (!main_valid || out_ready) begin
        main_valid  <= spare_valid || (in_valid && in_ready);
        spare_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // Rewrite the entry behind the presented one on scrub. The presented entry
  // must complete unchanged, but nothing behind it may leave as it was.
  assign spare_view = scrub ? ((spare_data & ScrubKeep) | ScrubSet) : spare_data;

  // Move data
  always_ff @(posedge clk) begin
    if (!main_valid || out_ready) begin
      main_data <= spare_valid ? spare_view : in_data;
    end else if (in_valid && in_ready) begin
      spare_data <= in_data;
    end else begin
      spare_data <= spare_view;
    end
  end

endmodule
