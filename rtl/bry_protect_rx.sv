// Flit protection, receive side

module bry_protect_rx
  import bry_pkg::*;
  import bry_fec_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          bry_wire_if.dst      rx_in,
          bry_flit_if.src      rx_out,
          bry_event_if.protect evt
);

  localparam int unsigned Row0W = HdrW + RowW;
  localparam int unsigned Row1W = MsgBits - Row0W;
  localparam int unsigned CheckedBytes = CheckedBits / 8;
  localparam int unsigned CountW = $clog2(Codewords + 1);

  // Input half
  logic                             in_valid;
  logic                             in_half;
  logic [       HalfW-1:0]          in_bytes;

  // First half and its partial syndromes
  logic                             lower_valid;
  logic [       HalfW-1:0]          lower_bytes;
  logic [   SyndromeW-1:0]          lower_syndrome;
  logic [   SyndromeW-1:0]          half0_syndrome;
  logic [   SyndromeW-1:0]          half1_syndrome;
  logic                             flit_whole;

  // Syndrome stage
  logic                             syndrome_valid;
  logic                             syndrome_missing;
  logic [   SyndromeW-1:0]          syndrome;
  logic [ CheckedBits-1:0]          received;

  // Locate stage
  logic [   Codewords-1:0]          locate_fix;
  logic [   Codewords-1:0]          locate_fail;
  logic [   Codewords-1:0][GfW-1:0] locate_position;
  logic [   Codewords-1:0][GfW-1:0] locate_value;
  logic                             found_valid;
  logic                             found_missing;
  logic [   Codewords-1:0]          found_fix;
  logic [   Codewords-1:0]          found_fail;
  logic [   Codewords-1:0][GfW-1:0] found_position;
  logic [   Codewords-1:0][GfW-1:0] found_value;

  // Correct stage
  logic [CheckedBytes-1:0][GfW-1:0] error;
  logic [      CountW-1:0]          fix_count;
  logic                             fixed_valid;
  logic                             fixed_bad;
  logic [      CountW-1:0]          fixed_count;
  logic [ CheckedBits-1:0]          fixed;

  // CRC stage
  logic [        CrcW-1:0]          fixed_crc;
  logic                             check_valid;
  logic                             check_bad;
  logic [      CountW-1:0]          check_count;
  logic [        CrcW-1:0]          check_residue;
  logic                             good;

  // Output rows
  logic                             row1_pending;
  logic [       Row1W-1:0]          row1_slots;

  // Register the input half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= rx_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_half  <= rx_in.half;
    in_bytes <= rx_in.bytes;
  end

  // Accumulate syndromes over the two halves
  bry_rs_syndrome #(
      .FirstBit(0),
      .Width   (HalfW)
  ) u_half0_syndrome (
      .data    (in_bytes),
      .syndrome(half0_syndrome)
  );

  bry_rs_syndrome #(
      .FirstBit(HalfW),
      .Width   (HalfW)
  ) u_half1_syndrome (
      .data    (in_bytes),
      .syndrome(half1_syndrome)
  );

  // End a flit in the cycle after its first half, whole only when the second half is there
  assign flit_whole = lower_valid && in_valid && in_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_valid      <= 1'b0;
      syndrome_valid   <= 1'b0;
      syndrome_missing <= 1'b0;
    end else begin
      lower_valid      <= in_valid && !in_half;
      syndrome_valid   <= lower_valid;
      syndrome_missing <= !flit_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_half) begin
      lower_bytes    <= in_bytes;
      lower_syndrome <= half0_syndrome;
    end
    syndrome <= lower_syndrome ^ half1_syndrome;
    if (flit_whole) begin
      received <= {in_bytes[CheckedBits-HalfW-1:0], lower_bytes};
    end
  end

  // Locate one error per codeword
  for (genvar c = 0; c < Codewords; c++) begin : g_locate
    bry_rs_locate #(
        .Length(CodewordLength[c])
    ) u_locate (
        .s0      (syndrome[2*GfW*c+:GfW]),
        .s1      (syndrome[2*GfW*c+GfW+:GfW]),
        .fix     (locate_fix[c]),
        .fail    (locate_fail[c]),
        .position(locate_position[c]),
        .value   (locate_value[c])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_valid   <= 1'b0;
      found_missing <= 1'b0;
    end else begin
      found_valid   <= syndrome_valid;
      found_missing <= syndrome_missing;
    end
  end

  always_ff @(posedge clk) begin
    found_fix      <= locate_fix;
    found_fail     <= locate_fail;
    found_position <= locate_position;
    found_value    <= locate_value;
  end

  // Place each located error on its flit byte
  for (genvar i = 0; i < CheckedBytes; i++) begin : g_error
    localparam int unsigned Codeword = i % Codewords;
    localparam int unsigned Degree = CodewordLength[Codeword] - 1 - i / Codewords;
    assign error[i] = (found_fix[Codeword] && found_position[Codeword] == GfW'(Degree))
        ? found_value[Codeword] : '0;
  end

  always_comb begin
    fix_count = '0;
    for (int c = 0; c < Codewords; c++) begin
      fix_count = fix_count + CountW'(found_fix[c]);
    end
  end

  // Correct the flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_valid <= 1'b0;
      fixed_bad   <= 1'b0;
      fixed_count <= '0;
    end else begin
      fixed_valid <= found_valid;
      fixed_bad   <= found_missing || (found_fail != '0);
      fixed_count <= fix_count;
    end
  end

  always_ff @(posedge clk) begin
    if (found_valid && !found_missing) begin
      fixed <= received ^ error;
    end
  end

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
      rx_out.valid      <= 1'b0;
      rx_out.row        <= 1'b0;
      row1_pending      <= 1'b0;
      evt.fec_flit      <= 1'b0;
      evt.fec_bad       <= 1'b0;
      evt.fec_corrected <= '0;
    end else begin
      rx_out.valid      <= good || row1_pending;
      rx_out.row        <= row1_pending;
      row1_pending      <= good;
      evt.fec_flit      <= check_valid;
      evt.fec_bad       <= check_valid && !good;
      evt.fec_corrected <= good ? check_count : '0;
    end
  end

  // Load the rows on every checked flit, not only good ones, so that the wide enables come
  // straight from flops instead of from the CRC compare.
  always_ff @(posedge clk) begin
    if (row1_pending) begin
      rx_out.slots <= {SlotW'(0), row1_slots};
    end else if (check_valid) begin
      rx_out.hdr   <= fixed[HdrW-1:0];
      rx_out.slots <= fixed[Row0W-1:HdrW];
      row1_slots   <= fixed[MsgBits-1:Row0W];
    end
  end

endmodule
