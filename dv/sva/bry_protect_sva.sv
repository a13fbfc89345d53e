// bry_protect interface checks

module bry_protect_sva
  import bry_pkg::*;
#(
    parameter int unsigned TxLatency = 3,
    parameter int unsigned RxLatency = 7
) (
    input logic            clk,
    input logic            rst_n,
    input logic            tx_in_valid,
    input logic            tx_in_row,
    input logic            tx_out_valid,
    input logic            tx_out_half,
    input logic            rx_in_valid,
    input logic            rx_in_half,
    input logic            rx_out_valid,
    input logic            rx_out_row,
    input logic [RowW-1:0] rx_out_slots,
    input logic            fec_flit,
    input logic            fec_bad,
    input logic [     1:0] fec_corrected
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Transmit rows and halves alternate
  a_tx_row1_follows :
  assert property (tx_in_valid && !tx_in_row |=> tx_in_valid && tx_in_row);

  a_tx_row1_after_row0 :
  assert property (tx_in_valid && tx_in_row |-> $past(tx_in_valid && !tx_in_row));

  a_tx_half1_follows :
  assert property (tx_out_valid && !tx_out_half |=> tx_out_valid && tx_out_half);

  a_tx_half1_after_half0 :
  assert property (tx_out_valid && tx_out_half |-> $past(tx_out_valid && !tx_out_half));

  // Fixed latency in both directions
  a_tx_latency :
  assert property (tx_in_valid && !tx_in_row |-> ##TxLatency tx_out_valid && !tx_out_half);

  a_rx_latency :
  assert property (rx_in_valid && !rx_in_half |-> ##RxLatency fec_flit);

  // Receive rows come in pairs
  a_rx_row1_follows :
  assert property (rx_out_valid && !rx_out_row |=> rx_out_valid && rx_out_row);

  a_rx_row1_after_row0 :
  assert property (rx_out_valid && rx_out_row |-> $past(rx_out_valid && !rx_out_row));

  a_rx_row1_position7_zero :
  assert property (rx_out_valid && rx_out_row |-> rx_out_slots[RowW-1-:SlotW] == '0);

  // A good flit is reported with its first row
  a_bad_with_flit :
  assert property (fec_bad |-> fec_flit);

  a_row0_with_good_flit :
  assert property (rx_out_valid && !rx_out_row |-> fec_flit && !fec_bad);

  a_good_flit_with_row0 :
  assert property (fec_flit && !fec_bad |-> rx_out_valid && !rx_out_row);

  // Corrected bytes count only in good flits
  a_corrected_in_good_flit :
  assert property (fec_corrected != '0 |-> fec_flit && !fec_bad);

  // Outputs stay quiet through reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !tx_out_valid && !rx_out_valid && !fec_flit);

endmodule

bind bry_protect bry_protect_sva u_protect_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_in_valid  (tx_in.valid),
    .tx_in_row    (tx_in.row),
    .tx_out_valid (tx_out.valid),
    .tx_out_half  (tx_out.half),
    .rx_in_valid  (rx_in.valid),
    .rx_in_half   (rx_in.half),
    .rx_out_valid (rx_out.valid),
    .rx_out_row   (rx_out.row),
    .rx_out_slots (rx_out.slots),
    .fec_flit     (evt.fec_flit),
    .fec_bad      (evt.fec_bad),
    .fec_corrected(evt.fec_corrected)
);
