// Receive unpacker checker

module bry_unpack_sva
  import bry_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic                                 row_valid,
    input logic                                 row_odd,
    input logic                                 in_valid,
    input logic                                 in_odd,
    input logic    [SlotsPerRow-1:0][SlotW-1:0] in_slot,
    input logic    [SlotsPerRow-1:0]            slot_hdr,
    input logic    [SlotsPerRow-1:0]            aw_hit,
    input logic    [SlotsPerRow-1:0]            ar_hit,
    input logic    [SlotsPerRow-1:0]            b_hit,
    input logic                                 r_valid,
    input logic                                 r_ready,
    input logic    [      DataW-1:0]            r_data,
    input r_side_t                              r_side,
    input logic                                 w_valid,
    input logic                                 w_ready,
    input logic    [      DataW-1:0]            w_data,
    input logic    [      StrbW-1:0]            w_strb,
    input logic                                 w_last,
    input logic                                 aw_valid,
    input logic                                 aw_ready,
    input axi_ax_t                              aw_ax,
    input logic                                 ar_valid,
    input logic                                 ar_ready,
    input axi_ax_t                              ar_ax,
    input logic                                 b_valid,
    input logic                                 b_ready,
    input axi_b_t                               b_b
);

  // Reference message boundaries from each header's length
  int unsigned ref_left;
  int unsigned ref_left_next;
  logic [SlotsPerRow-1:0] ref_hdr;

  always_comb begin
    int unsigned left;
    int unsigned count;
    logic [TagW-1:0] tag;
    left = ref_left;
    ref_hdr = '0;
    count = in_odd ? SlotsPerRow - 1 : SlotsPerRow;
    for (int i = 0; i < SlotsPerRow; i++) begin
      if (i < count) begin
        if (left == 0) begin
          ref_hdr[i] = 1'b1;
          tag = in_slot[i][TagW-1:0];
          if (tag == MsgR) begin
            left = BeatSlots * (int'(in_slot[i][12:11]) + 1);
          end else if (tag == MsgW) begin
            left = 0;
            for (int j = 0; j <= int'(in_slot[i][4:3]); j++) begin
              left += BeatSlots + (in_slot[i][5+j] ? 0 : 1);
            end
          end
        end else begin
          left--;
        end
      end
    end
    ref_left_next = left;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_left <= 0;
    end else if (in_valid) begin
      ref_left <= ref_left_next;
    end
  end

  // Headers only where a message can start
  a_no_hdr_inside :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid |-> (slot_hdr & ~ref_hdr) == '0);
  a_no_hdr_missed :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid |-> (ref_hdr & ~slot_hdr) == '0);

  // One header of each tag per row
  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot0(aw_hit));
  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot0(ar_hit));
  a_one_b :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot0(b_hit));

  // Row 1 follows row 0
  a_row1_follows :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      row_valid && !row_odd |=> row_valid && row_odd);
  a_row1_preceded :
  assert property (@(posedge clk) disable iff (!rst_n || clear) row_valid && row_odd |-> $past(
      row_valid && !row_odd
  ));

  // Heads hold until taken
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      r_valid && !r_ready |=> r_valid && $stable(
      r_data
  ) && $stable(
      r_side
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_ax
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_ax
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      b_valid && !b_ready |=> b_valid && $stable(
      b_b
  ));

endmodule

bind bry_unpack bry_unpack_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (link.clear),
    .row_valid(rows.valid),
    .row_odd  (rows.row),
    .in_valid (in_valid_q),
    .in_odd   (in_odd_q),
    .in_slot  (in_slot_q),
    .slot_hdr (slot_hdr),
    .aw_hit   (aw_hit),
    .ar_hit   (ar_hit),
    .b_hit    (b_hit),
    .r_valid  (r_out.valid),
    .r_ready  (r_out.ready),
    .r_data   (r_out.data),
    .r_side   (r_out.side),
    .w_valid  (w_out.valid),
    .w_ready  (w_out.ready),
    .w_data   (w_out.data),
    .w_strb   (w_out.strb),
    .w_last   (w_out.last),
    .aw_valid (aw_out.valid),
    .aw_ready (aw_out.ready),
    .aw_ax    (aw_out.ax),
    .ar_valid (ar_out.valid),
    .ar_ready (ar_out.ready),
    .ar_ax    (ar_out.ax),
    .b_valid  (b_out.valid),
    .b_ready  (b_out.ready),
    .b_b      (b_out.b)
);
