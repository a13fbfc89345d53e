// Manager output register with a spare entry

module bry_axi_mgr_hold #(
    parameter int unsigned Width = 64,
    parameter logic [Width-1:0] ResetMask = '1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             drop,
    input  logic             scrub,
    input  logic [Width-1:0] scrub_mask,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             main_valid;
  logic [Width-1:0] main_data;
  logic             main_load;
  logic             spare_valid;
  logic [Width-1:0] spare_data;
  logic [Width-1:0] spare_kept;
  logic             spare_live;
  logic             take;
  logic             main_free;

  assign in_ready   = !spare_valid;
  assign out_valid  = main_valid;
  assign out_data   = main_data;
  assign take       = in_valid && in_ready;
  assign main_free  = !main_valid || out_ready;
  assign spare_live = spare_valid && !drop;
  assign spare_kept = scrub ? (spare_data & scrub_mask) : spare_data;

  // Track occupancy
  //
  // The presented entry never takes part in drop or scrub, so a transfer that
  // is already visible at the port completes unchanged.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid  <= spare_live || take;
        spare_valid <= 1'b0;
      end else if (take) begin
        spare_valid <= 1'b1;
      end else if (drop) begin
        spare_valid <= 1'b0;
      end
    end
  end

  // Load the presented entry only when one moves in. The ResetMask bits then
  // hold their reset value or the last transfer while out_valid is low,
  // never the idle input of an empty receive queue.
  assign main_load = main_free && (spare_live || take);

  always_ff @(posedge clk) begin
    for (int i = 0; i < Width; i++) begin
      if (!rst_n && ResetMask[i]) begin
        main_data[i] <= 1'b0;
      end else if (main_load) begin
        main_data[i] <= spare_valid ? spare_kept[i] : in_data[i];
      end
    end
  end

  // Fill or scrub the spare entry
  always_ff @(posedge clk) begin
    if (!main_free) begin
      if (take) begin
        spare_data <= in_data;
      end else if (scrub) begin
        spare_data <= spare_kept;
      end
    end
  end

endmodule
