// Flit protection, CRC-32 and Reed-Solomon FEC

module bry_protect (
    input logic                clk,
    input logic                rst_n,
          bry_flit_if.dst      tx_in,
          bry_wire_if.src      tx_out,
          bry_wire_if.dst      rx_in,
          bry_flit_if.src      rx_out,
          bry_event_if.protect evt
);

  bry_protect_tx u_tx (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_in (tx_in),
      .tx_out(tx_out)
  );

  bry_protect_rx u_rx (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_in (rx_in),
      .rx_out(rx_out),
      .evt   (evt)
  );

endmodule
