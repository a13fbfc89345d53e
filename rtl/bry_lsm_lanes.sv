// Lane striping and receive flit alignment

module bry_lsm_lanes
  import bry_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Link state
    input  logic                   tx_run_next,
    input  logic                   rx_aligning,
    input  logic                   rx_running,
    // Transmit halves
    input  logic                   tx_valid,
    input  logic                   tx_half,
    input  logic [      HalfW-1:0] tx_bytes,
    // PHY
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    output logic                   phy_tx_sos,
    input  logic [Lanes*LaneW-1:0] phy_rx_data,
    input  logic                   phy_rx_valid,
    input  logic                   phy_rx_sos,
    // Receive halves
    output logic                   rx_valid,
    output logic                   rx_half,
    output logic [      HalfW-1:0] rx_bytes
);

  localparam int unsigned LaneBytes = LaneW / 8;
  localparam int unsigned FlitCountW = $clog2(SosPeriodFlits);

  logic [Lanes*LaneW-1:0] tx_striped;
  logic [HalfW-1:0] rx_destriped;
  logic [FlitCountW-1:0] flit_count_q;
  logic tx_first;
  logic expect_second_q;
  logic tx_send;
  logic tx_on_q;
  logic rx_tail;
  logic rx_accept;
  logic rx_orphan;

  // Map half byte b to byte b/8 of lane b mod 8
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar index = 0; index < LaneBytes; index++) begin : g_byte
      assign tx_striped[LaneW*lane+8*index+:8] = tx_bytes[8*(Lanes*index+lane)+:8];
      assign rx_destriped[8*(Lanes*index+lane)+:8] = phy_rx_data[LaneW*lane+8*index+:8];
    end
  end

  // Start the stream on a first half and mark every SosPeriodFlits-th flit
  assign tx_first = tx_valid && !tx_half;
  assign tx_send  = tx_run_next && tx_valid && (tx_on_q || tx_first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_tx_valid <= 1'b0;
      phy_tx_sos <= 1'b0;
      tx_on_q <= 1'b0;
      flit_count_q <= '0;
    end else begin
      phy_tx_valid <= tx_send;
      phy_tx_sos <= tx_send && tx_first && (flit_count_q == '0);
      tx_on_q <= tx_send;
      if (!tx_run_next) begin
        flit_count_q <= '0;
      end else if (tx_send && tx_first) begin
        flit_count_q <= (flit_count_q == FlitCountW'(SosPeriodFlits - 1)) ? '0 : flit_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    phy_tx_data <= tx_striped;
  end

  // Align on start of stream, a marked half is always a first half
  assign rx_tail   = expect_second_q && !phy_rx_sos;
  assign rx_accept = phy_rx_valid && (rx_running || rx_tail || (rx_aligning && phy_rx_sos));

  // Drop a second half whose first half did not go out in the cycle before
  assign rx_orphan = rx_tail && !(rx_valid && !rx_half);

  // Finish a flit begun in UP after UP is left, to avoid a needless bad flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_half <= 1'b0;
      expect_second_q <= 1'b0;
    end else begin
      rx_valid <= rx_accept && !rx_orphan;
      if (rx_accept) begin
        rx_half <= rx_tail;
        expect_second_q <= !rx_tail && (rx_running || rx_aligning);
      end else if (!rx_running) begin
        expect_second_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phy_rx_valid) begin
      rx_bytes <= rx_destriped;
    end
  end

endmodule
