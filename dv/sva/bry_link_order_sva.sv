// Link delivery order checker

module bry_link_order_sva #(
    parameter string Name = "link",
    parameter int unsigned SeqW = bry_pkg::SeqW,
    parameter int unsigned SlotW = bry_pkg::SlotW
) (
    input logic                                        clk,
    input logic                                        send_rst_n,
    input logic                                        send_clear,
    input logic                                        recv_rst_n,
    input logic                                        recv_clear,
    input logic                                        sent_valid,
    input logic                                        sent_ready,
    input logic                                        sent_row,
    input logic [ bry_pkg::SlotsPerRow-1:0][SlotW-1:0] sent_slots,
    input logic                                        release_valid,
    input logic [        bry_pkg::SeqW-1:0]            release_seq,
    input logic [bry_pkg::SlotsPerFlit-1:0][SlotW-1:0] release_slots
);

  import bry_pkg::SlotsPerRow;
  import bry_pkg::SlotsPerFlit;

  localparam int unsigned HdrSeqW = bry_pkg::SeqW;
  localparam int unsigned TagW = SeqW + 1;
  localparam int unsigned Tags = 2 ** TagW;
  localparam int unsigned Row1Slots = SlotsPerFlit - SlotsPerRow;

  typedef logic [SlotsPerFlit-1:0][SlotW-1:0] flit_t;

  // Record every new flit that the replay unit takes, by its count since the last clear
  flit_t sent_q[Tags];
  logic [SlotsPerRow-1:0][SlotW-1:0] row0_q;
  logic [TagW-1:0] sent_count_q;
  logic [TagW-1:0] released_count_q;
  logic [TagW-1:0] in_flight;
  logic send_fresh;
  logic recv_fresh;
  logic recv_waiting_q;
  logic stale_q;
  logic dropped_q;
  logic checking;
  logic owed;

  assign send_fresh = !send_rst_n || send_clear;
  assign recv_fresh = !recv_rst_n || recv_clear;
  assign in_flight  = sent_count_q - released_count_q;
  assign checking   = recv_rst_n && !recv_clear && !stale_q;
  assign owed       = checking && !dropped_q && in_flight != '0;

  always_ff @(posedge clk) begin
    if (send_fresh) begin
      sent_count_q <= '0;
    end else if (sent_valid && sent_ready && !sent_row) begin
      sent_count_q <= sent_count_q + 1'b1;
      row0_q <= sent_slots;
    end else if (sent_valid && sent_ready && sent_row) begin
      sent_q[sent_count_q-1'b1] <= {sent_slots[Row1Slots-1:0], row0_q};
    end
  end

  always_ff @(posedge clk) begin
    if (recv_fresh) begin
      released_count_q <= '0;
    end else if (release_valid) begin
      released_count_q <= released_count_q + 1'b1;
    end
  end

  // Stop checking from a clear of the sender until the receiver clears too, because flits of
  // the old sequence can still be released in between. A receiver that cleared first releases
  // nothing until both sides start over.
  always_ff @(posedge clk) begin
    if (recv_fresh) begin
      stale_q <= 1'b0;
      recv_waiting_q <= !send_fresh;
    end else if (send_fresh) begin
      stale_q <= !recv_waiting_q;
      recv_waiting_q <= 1'b0;
    end
  end

  // Mark flits of the sender's session that a clear of the receiver alone dropped, which a link
  // failure or peer reset allows. Nothing of that session is owed until the sender clears too.
  always_ff @(posedge clk) begin
    if (send_fresh) begin
      dropped_q <= 1'b0;
    end else if (recv_fresh && sent_count_q != '0) begin
      dropped_q <= 1'b1;
    end
  end

  // Each flit is released once, in order, with the payload it was sent with
  a_release_sent :
  assert property (@(posedge clk) disable iff (!checking) release_valid |-> in_flight != '0)
  else $error("%s: flit released with nothing sent", Name);

  a_release_seq :
  assert property (@(posedge clk) disable iff (!checking)
      release_valid |-> release_seq == HdrSeqW'(released_count_q[SeqW-1:0]))
  else $error("%s: released seq %0d, expected %0d", Name, release_seq, released_count_q[SeqW-1:0]);

  a_release_data :
  assert property (@(posedge clk) disable iff (!checking)
      release_valid |-> release_slots == sent_q[released_count_q])
  else $error("%s: released flit %0d does not carry its payload", Name, released_count_q);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!checking) in_flight != '1)
  else $error("%s: more than %0d flits between send and release", Name, Tags - 2);

  c_release :
  cover property (@(posedge clk) disable iff (!checking) release_valid);

  // Print the flits still owed at the end of the run. The test's drain step gives the verdict,
  // and this line names the sequence numbers behind a failure.
  final begin
    string state;
    state = "owed";
    if (!checking) state = "not compared across a one-sided clear";
    else if (dropped_q) state = "dropped by a clear of the receiver";
    if (in_flight == '0) begin
      $display("%s: no flit between send and release at the end of the run", Name);
    end else begin
      $display("%s: %0d flits between send and release at the end of the run (seq %0d to %0d), %s",
               Name, in_flight, released_count_q[SeqW-1:0], SeqW'(sent_count_q - 1'b1), state);
    end
  end

endmodule

// Check both directions of the two-instance testbench
bind bry_tb_top bry_link_order_sva #(
    .Name("A to B")
) u_order_ab_sva (
    .clk          (clk),
    .send_rst_n   (u_a.rst_n),
    .send_clear   (u_a.link.clear),
    .recv_rst_n   (u_b.rst_n),
    .recv_clear   (u_b.link.clear),
    .sent_valid   (u_a.payload.valid),
    .sent_ready   (u_a.payload.ready),
    .sent_row     (u_a.payload.row),
    .sent_slots   (u_a.payload.slots),
    .release_valid(u_b.rx_release.valid),
    .release_seq  (u_b.rx_release.seq),
    .release_slots(u_b.rx_release.slots)
);

bind bry_tb_top bry_link_order_sva #(
    .Name("B to A")
) u_order_ba_sva (
    .clk          (clk),
    .send_rst_n   (u_b.rst_n),
    .send_clear   (u_b.link.clear),
    .recv_rst_n   (u_a.rst_n),
    .recv_clear   (u_a.link.clear),
    .sent_valid   (u_b.payload.valid),
    .sent_ready   (u_b.payload.ready),
    .sent_row     (u_b.payload.row),
    .sent_slots   (u_b.payload.slots),
    .release_valid(u_a.rx_release.valid),
    .release_seq  (u_a.rx_release.seq),
    .release_slots(u_a.rx_release.slots)
);
