// bry_axi_sub write table for layout on its own

module bry_axi_sub_wtab_flat
  import bry_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    // Allocation on AW
    input  logic                      alloc,
    input  logic [           IdW-1:0] alloc_id,
    input  logic                      alloc_local,
    output logic                      full,
    // W routing
    input  logic                      wvalid,
    output logic                      wready,
    input  logic                      wlast,
    output logic                      stage_push,
    input  logic                      stage_ready,
    // Responses from bry_unpack
    input  logic                      b_rx_valid,
    output logic                      b_rx_ready,
    input  logic [$bits(axi_b_t)-1:0] b_rx_b,
    // B to the port
    output logic                      bvalid,
    input  logic                      bready,
    output logic [           IdW-1:0] bid,
    output logic [               1:0] bresp
);

  bry_b_if b_rx ();

  // Inputs to the interface
  assign b_rx.valid = b_rx_valid;
  assign b_rx.b = axi_b_t'(b_rx_b);

  // Outputs from the interface
  assign b_rx_ready = b_rx.ready;

  bry_axi_sub_wtab #(
      .Entries(MaxOutstanding)
  ) u_wtab (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .alloc      (alloc),
      .alloc_id   (alloc_id),
      .alloc_local(alloc_local),
      .full       (full),
      .wvalid     (wvalid),
      .wready     (wready),
      .wlast      (wlast),
      .stage_push (stage_push),
      .stage_ready(stage_ready),
      .b_rx       (b_rx),
      .bvalid     (bvalid),
      .bready     (bready),
      .bid        (bid),
      .bresp      (bresp)
  );

endmodule
