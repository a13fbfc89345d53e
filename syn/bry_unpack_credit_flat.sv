// bry_unpack credit counters for layout on their own

module bry_unpack_credit_flat
  import bry_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        link_clear,
    // Handshakes of the receive buffer outputs
    input  logic                        r_out_valid,
    input  logic                        r_out_ready,
    input  logic                        w_out_valid,
    input  logic                        w_out_ready,
    input  logic                        aw_out_valid,
    input  logic                        aw_out_ready,
    input  logic                        ar_out_valid,
    input  logic                        ar_out_ready,
    input  logic                        b_out_valid,
    input  logic                        b_out_ready,
    // Freed receive entries
    output logic [Channels*CreditW-1:0] credit_freed
);

  bry_unpack_credit u_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (link_clear),
      .r_out ({r_out_valid, r_out_ready}),
      .w_out ({w_out_valid, w_out_ready}),
      .aw_out({aw_out_valid, aw_out_ready}),
      .ar_out({ar_out_valid, ar_out_ready}),
      .b_out ({b_out_valid, b_out_ready}),
      .freed (credit_freed)
  );

endmodule
