// Replay cover points

module bry_replay_cov #(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReorderDepth = 128
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
    input logic            nak_act,
    input logic            peer_single,
    input logic [SeqW-1:0] peer_nak_seq,
    input logic [SeqW-1:0] peer_ack,
    input logic            fire_full,
    input logic            full_retrain_q,
    input logic            take_resend,
    input logic [SeqW-1:0] held_span,
    input logic            resend_on,
    input logic            data_ok,
    input logic            phase,
    input logic            slot_resend,
    input logic [SeqW-1:0] slot_seq,
    input logic            hold_load,
    input logic            hold_drain,
    input logic            bypass
);

  localparam int unsigned SeqSpace = 1 << SeqW;

  // Remember the last NAK acted on
  logic            last_nak_valid_q;
  logic [SeqW-1:0] last_nak_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_nak_valid_q <= 1'b0;
      last_nak_seq_q   <= '0;
    end else if (nak_act) begin
      last_nak_valid_q <= 1'b1;
      last_nak_seq_q   <= peer_nak_seq;
    end
  end

  // NAK modes
  c_nak_single :
  cover property (@(posedge clk) disable iff (!rst_n) nak_act && peer_single);
  c_nak_range :
  cover property (@(posedge clk) disable iff (!rst_n) nak_act && !peer_single);

  // The NAK'd run touches the sequence wrap
  c_nak_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_act && ((peer_nak_seq == '1) || (peer_nak_seq == '0) ||
      (!peer_single && (peer_ack < peer_nak_seq))));

  // A resend that was itself lost is NAK'd and acted on again
  c_resend_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_act && last_nak_valid_q && (peer_nak_seq == last_nak_seq_q));

  // Full resends
  c_full_resend_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fire_full && !full_retrain_q);
  c_full_resend_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) fire_full && full_retrain_q);

  // A resend while more flits are held than the far reorder buffer takes, so the far side has
  // dropped flits ahead and is catching up. The span is compared with the reorder depth because
  // the send window bounds it, and the window equals ReplayDepth at the default sizes.
  c_resend_catch_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_resend && ({1'b0, held_span} > (SeqW + 1)'(ReorderDepth)));

  // A retrain while a selective resend runs
  c_retrain_in_resend :
  cover property (@(posedge clk) disable iff (!rst_n) resend_on && !data_ok);

  // Row 1 of a new flit waits in the write-holding register and drains to the SRAM, and a
  // resend takes row 1 from the register
  c_hold_drain :
  cover property (@(posedge clk) disable iff (!rst_n) hold_drain);
  c_hold_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) phase && bypass);

  // Record the last cycle of each step by sequence number, for the directed tests
  longint hold_loaded_at[SeqSpace];
  longint hold_drained_at[SeqSpace];
  longint bypass_at[SeqSpace];
  longint ram_row1_at[SeqSpace];
  int held_seq = -1;
  int hold_loads = 0;
  int hold_drains = 0;
  int bypasses = 0;
  longint cycle = 0;

  initial begin
    foreach (hold_loaded_at[i]) begin
      hold_loaded_at[i] = -1;
      hold_drained_at[i] = -1;
      bypass_at[i] = -1;
      ram_row1_at[i] = -1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && hold_load) begin
      held_seq = int'(slot_seq);
      hold_loaded_at[held_seq] = cycle;
      hold_loads++;
    end else if (rst_n && hold_drain && held_seq >= 0) begin
      hold_drained_at[held_seq] = cycle;
      hold_drains++;
    end
    if (rst_n && phase && slot_resend && bypass) begin
      bypass_at[slot_seq] = cycle;
      bypasses++;
    end else if (rst_n && phase && slot_resend) begin
      ram_row1_at[slot_seq] = cycle;
    end
  end

endmodule

// Bound at the top, where the reorder depth is known
bind bry_top bry_replay_cov #(
    .SeqW        (SeqW),
    .ReorderDepth(ReorderDepth)
) u_replay_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (link.clear),
    .nak_act       (u_replay.nak_act),
    .peer_single   (u_replay.peer_single),
    .peer_nak_seq  (u_replay.peer_nak_seq),
    .peer_ack      (u_replay.peer_ack),
    .fire_full     (u_replay.fire_full),
    .full_retrain_q(u_replay.full_retrain_q),
    .take_resend   (u_replay.take_resend),
    .held_span     (u_replay.held_span),
    .resend_on     (u_replay.resend_on),
    .data_ok       (link.data_ok),
    .phase         (u_replay.phase),
    .slot_resend   (u_replay.slot_resend),
    .slot_seq      (u_replay.slot_seq),
    .hold_load     (u_replay.hold_load),
    .hold_drain    (u_replay.hold_drain),
    .bypass        (u_replay.bypass)
);
