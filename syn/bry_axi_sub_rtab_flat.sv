// bry_axi_sub read table for layout on its own

module bry_axi_sub_rtab_flat
  import bry_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    // Allocation on AR
    input  logic              alloc,
    input  logic [   IdW-1:0] alloc_id,
    input  logic [  LenW-1:0] alloc_len,
    input  logic              alloc_local,
    output logic              full,
    // Responses from bry_unpack
    input  logic              r_rx_valid,
    output logic              r_rx_ready,
    input  logic [ DataW-1:0] r_rx_data,
    input  logic [RSideW-1:0] r_rx_side,
    // R to the port
    output logic              rvalid,
    input  logic              rready,
    output logic [   IdW-1:0] rid,
    output logic [ DataW-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);

  bry_r_if r_rx ();

  // Inputs to the interface
  assign r_rx.valid = r_rx_valid;
  assign r_rx.data  = r_rx_data;
  assign r_rx.side  = r_side_t'(r_rx_side);

  // Outputs from the interface
  assign r_rx_ready = r_rx.ready;

  bry_axi_sub_rtab #(
      .Entries(MaxOutstanding)
  ) u_rtab (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .alloc      (alloc),
      .alloc_id   (alloc_id),
      .alloc_len  (alloc_len),
      .alloc_local(alloc_local),
      .full       (full),
      .r_rx       (r_rx),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast)
  );

endmodule
