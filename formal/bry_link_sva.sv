// Link delivery, credit and response checker

module bry_link_sva #(
    parameter int unsigned SeqW = 10,
    parameter int unsigned RBufBeats = 512,
    parameter int unsigned WBufBeats = 512,
    parameter int unsigned QueueDepth = 64,
    parameter int unsigned RespBound = 400
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               sent_valid,
    input logic                                               sent_row,
    input logic [    bry_pkg::RowW-1:0]                       sent_slots,
    input logic                                               released_valid,
    input logic                                               released_row,
    input logic [    bry_pkg::RowW-1:0]                       released_slots,
    input logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] in_use,
    input logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] held,
    input logic                                               clean,
    input logic                                               far_b_fire,
    input logic                                               far_r_fire,
    input logic                                               near_b_fire,
    input logic                                               near_r_fire
);

  import bry_pkg::*;

  localparam int unsigned IndexW = SeqW + 1;
  localparam int unsigned Tags = 2 ** IndexW;
  localparam int unsigned SigW = 8;
  localparam int unsigned PendW = 16;
  localparam int unsigned AgeW = $clog2(RespBound + 2);
  localparam logic [Channels-1:0][CreditW-1:0] Pool = {
    CreditW'(QueueDepth),
    CreditW'(QueueDepth),
    CreditW'(QueueDepth),
    CreditW'(WBufBeats),
    CreditW'(RBufBeats)
  };

  typedef logic [SigW-1:0] sig_t;

  function automatic sig_t row_sig(input logic [RowW-1:0] slots);
    sig_t sig;
    sig = '0;
    for (int slot = 0; slot < SlotsPerRow; slot++) begin
      sig = sig ^ slots[slot*SlotW+:SigW] ^ slots[slot*SlotW+SigW+:SigW];
      sig = {sig[SigW-2:0], sig[SigW-1]};
    end
    return sig;
  endfunction

  function automatic sig_t rotate(input sig_t sig);
    return {sig[SigW-4:0], sig[SigW-1:SigW-3]};
  endfunction

  // Tag every accepted payload and follow the far release
  sig_t [Tags-1:0] sent_sig_q;
  sig_t sent_row0_q;
  sig_t released_row0_q;
  sig_t released_sig;
  logic [IndexW-1:0] sent_count_q;
  logic [IndexW-1:0] released_count_q;
  logic [IndexW-1:0] in_flight;
  logic flit_released;

  assign in_flight = sent_count_q - released_count_q;
  assign released_sig = released_row0_q ^ row_sig(released_slots);
  assign flit_released = released_valid && released_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count_q <= '0;
      released_count_q <= '0;
    end else begin
      if (sent_valid && sent_row) begin
        sent_count_q <= sent_count_q + 1'b1;
      end
      if (flit_released) begin
        released_count_q <= released_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sent_valid && !sent_row) begin
      sent_row0_q <= rotate(row_sig(sent_slots));
    end
    if (sent_valid && sent_row) begin
      sent_sig_q[sent_count_q] <= sent_row0_q ^ row_sig(sent_slots);
    end
    if (released_valid && !released_row) begin
      released_row0_q <= rotate(row_sig(released_slots));
    end
  end

  // Age of the oldest response waiting for the near port
  logic [PendW-1:0] pending_q;
  logic [ AgeW-1:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      age_q <= '0;
    end else begin
      pending_q <= pending_q + PendW'(far_b_fire) + PendW'(far_r_fire) - PendW'(near_b_fire)
          - PendW'(near_r_fire);
      if (pending_q == '0 || near_b_fire || near_r_fire || !clean) begin
        age_q <= '0;
      end else if (age_q != AgeW'(RespBound + 1)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // Each sequenced flit is released once and in order
  a_release_sent :
  assert property (@(posedge clk) disable iff (!rst_n) flit_released |-> in_flight != '0);
  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_released |-> released_sig == sent_sig_q[released_count_q]);
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid && sent_row |->
      in_flight != IndexW'(Tags - 1));

  // No credit above its buffer
  for (genvar ch = 0; ch < Channels; ch++) begin : g_ch
    a_in_use_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_use[ch] <= Pool[ch]);
    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held[ch] <= in_use[ch]);
  end

  // On a clean channel a waiting response reaches the near port within RespBound cycles
  a_resp_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !clean)
      pending_q != '0 |-> age_q <= AgeW'(RespBound));

endmodule
