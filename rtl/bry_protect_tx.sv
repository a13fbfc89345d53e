// Flit protection, transmit side

module bry_protect_tx
  import bry_pkg::*;
  import bry_fec_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          bry_flit_if.dst tx_in,
          bry_wire_if.src tx_out
);

  localparam int unsigned Row0W = HdrW + RowW;
  localparam int unsigned Row1W = MsgBits - Row0W;
  localparam int unsigned SpillW = Row0W - HalfW;

  // Input row
  logic               in_valid;
  logic               in_row;
  logic [   HdrW-1:0] in_hdr;
  logic [   RowW-1:0] in_slots;

  // First row and its partial checks
  logic               first_valid;
  logic [  Row0W-1:0] first_data;
  logic [   CrcW-1:0] first_crc;
  logic [ParityW-1:0] first_parity;

  // Second row and its partial checks
  logic               second_valid;
  logic [  Row1W-1:0] second_data;
  logic [   CrcW-1:0] second_crc;
  logic [ParityW-1:0] second_parity;

  // Row checks
  logic [   CrcW-1:0] row0_crc;
  logic [ParityW-1:0] row0_parity;
  logic [   CrcW-1:0] row1_crc;
  logic [ParityW-1:0] row1_parity;
  logic               row1_follows;

  // Whole-flit checks
  logic [   CrcW-1:0] crc;
  logic [ParityW-1:0] crc_parity;
  logic [ParityW-1:0] parity;

  // Wire halves
  logic [  HalfW-1:0] half0;
  logic [  HalfW-1:0] half1;

  // Register the input row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= tx_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_row   <= tx_in.row;
    in_hdr   <= tx_in.hdr;
    in_slots <= tx_in.slots;
  end

  // Fold each row into CRC and parity contributions
  bry_crc32 #(
      .FirstBit(0),
      .Width   (Row0W)
  ) u_row0_crc (
      .data({in_slots, in_hdr}),
      .crc (row0_crc)
  );

  bry_rs_parity #(
      .FirstBit(0),
      .Width   (Row0W)
  ) u_row0_parity (
      .data  ({in_slots, in_hdr}),
      .parity(row0_parity)
  );

  bry_crc32 #(
      .FirstBit(Row0W),
      .Width   (Row1W)
  ) u_row1_crc (
      .data(in_slots[Row1W-1:0]),
      .crc (row1_crc)
  );

  bry_rs_parity #(
      .FirstBit(Row0W),
      .Width   (Row1W)
  ) u_row1_parity (
      .data  (in_slots[Row1W-1:0]),
      .parity(row1_parity)
  );

  assign row1_follows = in_valid && in_row && first_valid;

  // Hold the first row until the second half goes out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      first_valid  <= in_valid && !in_row;
      second_valid <= row1_follows;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_row) begin
      first_data   <= {in_slots, in_hdr};
      first_crc    <= row0_crc;
      first_parity <= row0_parity;
    end
    if (row1_follows) begin
      second_data   <= in_slots[Row1W-1:0];
      second_crc    <= row1_crc;
      second_parity <= row1_parity;
    end
  end

  // Combine the contributions, then add the parity of the CRC bytes
  assign crc = first_crc ^ second_crc ^ CrcZero;

  bry_rs_parity #(
      .FirstBit(MsgBits),
      .Width   (CrcW)
  ) u_crc_parity (
      .data  (crc),
      .parity(crc_parity)
  );

  assign parity = first_parity ^ second_parity ^ crc_parity;

  // Split the flit at the wire boundary
  assign half0  = first_data[HalfW-1:0];
  assign half1  = {parity, crc, second_data, first_data[Row0W-1-:SpillW]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_out.valid <= 1'b0;
      tx_out.half  <= 1'b0;
    end else begin
      tx_out.valid <= row1_follows || second_valid;
      tx_out.half  <= second_valid;
    end
  end

  always_ff @(posedge clk) begin
    tx_out.bytes <= second_valid ? half1 : half0;
  end

endmodule
