// AXI burst legality check

module bry_axi_sub_legal
  import bry_pkg::*;
#(
    localparam int unsigned PageBits = 12
) (
    input  logic [PageBits-1:0] page_offset,
    input  logic [    LenW-1:0] len,
    input  logic [         2:0] size,
    input  logic [         1:0] burst,
    output logic                illegal
);

  localparam int unsigned MaxSize = 7;
  localparam int unsigned OffsetW = PageBits + 4;
  localparam logic [1:0] BurstReserved = 2'b11;
  localparam logic [LenW-1:0] MaxFixedLen = 8'd15;

  logic [         MaxSize-1:0] size_mask;
  logic [OffsetW-PageBits-1:0] page_step;
  logic [        PageBits-1:0] last_offset_unused;
  logic                        crosses_page;
  logic                        wrap_len_ok;
  logic                        wrap_aligned;

  // Mask of the byte offset within one beat
  assign size_mask = {MaxSize{1'b1}} >> (3'(MaxSize) - size);

  // Offset of the last byte from the page base, (addr | mask) + len * 2^size
  assign {page_step, last_offset_unused} = OffsetW'(page_offset | PageBits'(size_mask))
      + (OffsetW'(len) << size);
  assign crosses_page = (page_step != '0);

  // Check WRAP length and start alignment
  assign wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  assign wrap_aligned = ((page_offset[MaxSize-1:0] & size_mask) == '0);

  always_comb begin
    unique case (burst)
      BurstFixed: illegal = (len > MaxFixedLen);
      BurstIncr: illegal = crosses_page;
      BurstWrap: illegal = !(wrap_len_ok && wrap_aligned);
      BurstReserved: illegal = 1'b1;
      default: illegal = 1'b1;
    endcase
  end

endmodule
