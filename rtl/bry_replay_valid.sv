// Replay map valid bits and resend scan

module bry_replay_valid #(
    parameter  int unsigned Window = bry_pkg::SendWindow,
    localparam int unsigned MapW   = $clog2(Window)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              set,
    input  logic [  MapW-1:0] set_index,
    input  logic              free,
    input  logic [  MapW-1:0] free_index,
    output logic              free_valid,
    input  logic [  MapW-1:0] nak_index,
    output logic              nak_valid,
    input  logic [  MapW-1:0] recent_index,
    output logic              recent_valid,
    input  logic [  MapW-1:0] scan_start,
    output logic              found_first,
    output logic [  MapW-1:0] first,
    output logic              found_second,
    output logic [  MapW-1:0] second,
    output logic [Window-1:0] valid
);

  // Look up the walker, NAK and recent-run positions
  assign free_valid   = valid[free_index];
  assign nak_valid    = valid[nak_index];
  assign recent_valid = valid[recent_index];

  // Scan the map as it stands after this cycle's free
  logic [Window-1:0] valid_after_free;

  always_comb begin
    valid_after_free = valid;
    if (free) valid_after_free[free_index] = 1'b0;
  end

  bry_replay_scan #(
      .Depth(Window)
  ) u_scan (
      .valid       (valid_after_free),
      .start       (scan_start),
      .found_first (found_first),
      .first       (first),
      .found_second(found_second),
      .second      (second)
  );

  // Set and clear the valid bits
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
    end else begin
      if (free) valid[free_index] <= 1'b0;
      if (set) valid[set_index] <= 1'b1;
    end
  end

endmodule
