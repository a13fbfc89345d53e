// Error location and correction, receive side

module bry_protect_rx_correct
  import bry_pkg::*;
  import bry_fec_pkg::*;
#(
    localparam int unsigned CountW = $clog2(Codewords + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   syndrome_valid,
    input  logic                   syndrome_missing,
    input  logic [  SyndromeW-1:0] syndrome,
    input  logic [CheckedBits-1:0] received,
    output logic                   fixed_valid,
    output logic                   fixed_bad,
    output logic [     CountW-1:0] fixed_count,
    output logic [CheckedBits-1:0] fixed
);

  localparam int unsigned CheckedBytes = CheckedBits / 8;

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

endmodule
