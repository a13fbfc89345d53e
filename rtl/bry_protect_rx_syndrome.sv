// Flit assembly and syndromes, receive side

module bry_protect_rx_syndrome
  import bry_pkg::*;
  import bry_fec_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rx_valid,
    input  logic                   rx_half,
    input  logic [      HalfW-1:0] rx_bytes,
    output logic                   syndrome_valid,
    output logic                   syndrome_missing,
    output logic [  SyndromeW-1:0] syndrome,
    output logic [CheckedBits-1:0] received
);

  // Input half
  logic                 in_valid;
  logic                 in_half;
  logic [    HalfW-1:0] in_bytes;

  // First half and its partial syndromes
  logic                 lower_valid;
  logic [    HalfW-1:0] lower_bytes;
  logic [SyndromeW-1:0] lower_syndrome;
  logic [SyndromeW-1:0] half0_syndrome;
  logic [SyndromeW-1:0] half1_syndrome;
  logic                 flit_whole;

  // Register the input half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_half  <= rx_half;
    in_bytes <= rx_bytes;
  end

  // Accumulate syndromes over the two halves
  bry_rs_syndrome #(
      .FirstBit(0),
      .Width   (HalfW)
  ) u_half0_syndrome (
      .data    (in_bytes),
      .syndrome(half0_syndrome)
  );

  bry_rs_syndrome #(
      .FirstBit(HalfW),
      .Width   (HalfW)
  ) u_half1_syndrome (
      .data    (in_bytes),
      .syndrome(half1_syndrome)
  );

  // End a flit in the cycle after its first half, whole only when the second half is there
  assign flit_whole = lower_valid && in_valid && in_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_valid      <= 1'b0;
      syndrome_valid   <= 1'b0;
      syndrome_missing <= 1'b0;
    end else begin
      lower_valid      <= in_valid && !in_half;
      syndrome_valid   <= lower_valid;
      syndrome_missing <= !flit_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_half) begin
      lower_bytes    <= in_bytes;
      lower_syndrome <= half0_syndrome;
    end
    syndrome <= lower_syndrome ^ half1_syndrome;
    if (flit_whole) begin
      received <= {in_bytes[CheckedBits-HalfW-1:0], lower_bytes};
    end
  end

endmodule
