// CRC check and output rows, receive side

module bry_protect_rx_check
  import bry_pkg::*;
  import bry_fec_pkg::*;
#(
    localparam int unsigned CountW = $clog2(Codewords + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        fixed_valid,
    input  logic                        fixed_bad,
    input  logic      [     CountW-1:0] fixed_count,
    input  logic      [CheckedBits-1:0] fixed,
    output logic                        out_valid,
    output logic                        out_row,
    output flit_hdr_t                   out_hdr,
    output logic      [       RowW-1:0] out_slots,
    output logic                        fec_flit,
    output logic                        fec_bad,
    output logic      [     CountW-1:0] fec_corrected
);

  localparam int unsigned Row0W = HdrW + RowW;
  localparam int unsigned Row1W = MsgBits - Row0W;

  // CRC stage
  logic [  CrcW-1:0] fixed_crc;
  logic              check_valid;
  logic              check_bad;
  logic [CountW-1:0] check_count;
  logic [  CrcW-1:0] check_residue;
  logic              good;

  // Output rows
  logic              row1_pending;
  logic [ Row1W-1:0] row1_slots;

  // Check the CRC over the corrected bytes
  bry_crc32 #(
      .FirstBit(0),
      .Width   (MsgBits)
  ) u_fixed_crc (
      .data(fixed[MsgBits-1:0]),
      .crc (fixed_crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_bad   <= 1'b0;
      check_count <= '0;
    end else begin
      check_valid <= fixed_valid;
      check_bad   <= fixed_bad;
      check_count <= fixed_count;
    end
  end

  always_ff @(posedge clk) begin
    check_residue <= fixed_crc ^ CrcZero ^ fixed[CheckedBits-1:MsgBits];
  end

  assign good = check_valid && !check_bad && (check_residue == '0);

  // Present good flits as two rows, and report every flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      out_row       <= 1'b0;
      row1_pending  <= 1'b0;
      fec_flit      <= 1'b0;
      fec_bad       <= 1'b0;
      fec_corrected <= '0;
    end else begin
      out_valid     <= good || row1_pending;
      out_row       <= row1_pending;
      row1_pending  <= good;
      fec_flit      <= check_valid;
      fec_bad       <= check_valid && !good;
      fec_corrected <= good ? check_count : '0;
    end
  end

  // Load the rows on every checked flit, not only good ones, so that the wide enables come
  // straight from flops instead of from the CRC compare.
  always_ff @(posedge clk) begin
    if (row1_pending) begin
      out_slots <= {SlotW'(0), row1_slots};
    end else if (check_valid) begin
      out_hdr    <= fixed[HdrW-1:0];
      out_slots  <= fixed[Row0W-1:HdrW];
      row1_slots <= fixed[MsgBits-1:Row0W];
    end
  end

endmodule
