// Slot packer types

package bry_pack_pkg;
  import bry_pkg::*;

  localparam int unsigned SrcW = TagW;
  localparam int unsigned SlotIdxW = $clog2(BeatSlots);

  // Datapath bit slices, each with the same bits of every slot
  localparam int unsigned Slices = 2;
  localparam int unsigned SliceW = SlotW / Slices;

  // Slot bits that a header can occupy (tag and AW or AR request)
  localparam int unsigned HdrSlotW = TagW + AxW;

  // Header bits in the slice that starts at slot bit lsb
  function automatic int unsigned slice_hdr_w(input int unsigned lsb);
    return (HdrSlotW - lsb < SliceW) ? HdrSlotW - lsb : SliceW;
  endfunction

  // Slot sources: a header slot uses its message tag
  localparam logic [SrcW-1:0] SrcPad = MsgPad;
  localparam logic [SrcW-1:0] SrcStrb = 3'd6;
  localparam logic [SrcW-1:0] SrcData = 3'd7;

  typedef struct packed {
    logic [SrcW-1:0]     src;
    logic                fresh;
    logic [SlotIdxW-1:0] slot;
  } slot_sel_t;

endpackage
