// Replay send path

module bry_replay_send #(
    parameter  int unsigned SeqW   = bry_pkg::SeqW,
    parameter  int unsigned Depth  = bry_pkg::ReplayDepth,
    parameter  int unsigned SlotW  = bry_pkg::SlotW,
    localparam int unsigned EntryW = $clog2(Depth),
    localparam int unsigned RowW   = bry_pkg::SlotsPerRow * SlotW
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              phase,
    input  logic              row0_resend,
    input  logic              new_go,
    input  logic [EntryW-1:0] new_entry,
    input  logic              slot_resend,
    input  logic              slot_new,
    input  logic [EntryW-1:0] slot_entry,
    input  logic [  SeqW-1:0] slot_seq,
    input  logic              take_resend,
    input  logic [EntryW-1:0] cand_entry,
    input  logic              bypass,
    input  logic [  RowW-1:0] payload_slots,
    output logic [  RowW-1:0] tx_slots,
    output logic              ram_en,
    output logic              ram_rd_req,
    output logic              ram_wr_req,
    output logic [  EntryW:0] ram_addr,
    output logic [  RowW-1:0] ram_wr_data,
    input  logic [  RowW-1:0] ram_rd_data,
    output logic              hold_load,
    output logic              hold_drain,
    output logic              hold_valid,
    output logic [EntryW-1:0] hold_entry,
    output logic [  RowW-1:0] hold_data
);

  localparam int unsigned RowSeqLsb = (bry_pkg::SlotsPerFlit - bry_pkg::SlotsPerRow) * SlotW;

  // Share the SRAM port between resend reads, new rows and the write-holding register
  logic [RowW-1:0] row1_store;

  assign row1_store = {SlotW'(slot_seq), payload_slots[RowSeqLsb-1:0]};
  assign hold_load  = phase && take_resend && slot_new;
  assign hold_drain = phase && !take_resend && !slot_new && hold_valid && !clear;

  always_comb begin
    ram_rd_req  = 1'b0;
    ram_wr_req  = 1'b0;
    ram_addr    = '0;
    ram_wr_data = payload_slots;
    if (!phase) begin
      if (row0_resend && !(hold_valid && (hold_entry == slot_entry))) begin
        ram_rd_req = 1'b1;
        ram_addr   = {slot_entry, 1'b1};
      end else if (new_go) begin
        ram_wr_req = 1'b1;
        ram_addr   = {new_entry, 1'b0};
      end
    end else if (take_resend) begin
      ram_rd_req = 1'b1;
      ram_addr   = {cand_entry, 1'b0};
    end else if (slot_new && !clear) begin
      ram_wr_req  = 1'b1;
      ram_addr    = {slot_entry, 1'b1};
      ram_wr_data = row1_store;
    end else if (hold_drain) begin
      ram_wr_req  = 1'b1;
      ram_addr    = {hold_entry, 1'b1};
      ram_wr_data = hold_data;
    end
  end

  // Enable the SRAM for either request
  assign ram_en = ram_rd_req || ram_wr_req;

  // Hold row 1 of a new flit while a resend read takes the port
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_valid <= 1'b0;
    end else if (hold_load) begin
      hold_valid <= 1'b1;
    end else if (hold_drain) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_entry <= slot_entry;
      hold_data  <= row1_store;
    end
  end

  // Drive the transmit rows. Position 7 of a resent row 1 is cleared because it holds the sequence
  // number only inside the SRAM.
  logic [RowSeqLsb-1:0] resend_row1;

  assign resend_row1 = bypass ? hold_data[RowSeqLsb-1:0] : ram_rd_data[RowSeqLsb-1:0];

  always_comb begin
    tx_slots = '0;
    if (!phase) begin
      if (row0_resend) tx_slots = ram_rd_data;
      else if (new_go) tx_slots = payload_slots;
    end else if (slot_resend) begin
      tx_slots = {SlotW'(0), resend_row1};
    end else if (slot_new) begin
      tx_slots = payload_slots;
    end
  end

endmodule
