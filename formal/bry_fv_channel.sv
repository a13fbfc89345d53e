// Formal flit channel that loses and spoils flits

module bry_fv_channel #(
    parameter int unsigned SlotW = 4,
    parameter bit Clean = 1'b0
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                spoil,
    input  bry_pkg::flit_hdr_t                                  junk_hdr,
    input  logic               [bry_pkg::SlotsPerRow*SlotW-1:0] junk_slots,
           bry_flit_if.dst                                      tx,
           bry_flit_if.src                                      rx,
    output logic                                                data_lost,
    output logic               [             bry_pkg::SeqW-1:0] lost_seq
);

  import bry_pkg::*;

  localparam int unsigned RowW = SlotsPerRow * SlotW;

  logic valid_q;
  logic row_q;
  flit_hdr_t hdr_q;
  logic [RowW-1:0] slots_q;
  logic bad_q;
  logic bad;

  // Register one row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      row_q   <= 1'b0;
    end else begin
      valid_q <= tx.valid;
      row_q   <= tx.row;
    end
  end

  always_ff @(posedge clk) begin
    hdr_q   <= tx.hdr;
    slots_q <= tx.slots;
  end

  // Decide on row 0 and keep the decision for row 1
  assign bad = row_q ? bad_q : spoil;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
    end else if (valid_q && !row_q) begin
      bad_q <= spoil;
    end
  end

  // Present a spoiled flit as bry_protect does, with its rows invalid and its content garbage
  assign rx.valid = valid_q && !bad;
  assign rx.row = row_q;
  assign rx.hdr = bad ? junk_hdr : hdr_q;
  assign rx.slots = bad ? junk_slots : slots_q;

  assign data_lost = rst_n && valid_q && !row_q && spoil && (hdr_q.flit_type == FlitData);
  assign lost_seq = hdr_q.seq;

  if (Clean) begin : g_clean
    m_clean :
    assume property (@(posedge clk) !spoil);
  end

endmodule
