// Link state cover points

module bry_lsm_cov
  import bry_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        train_en,
    input lsm_state_e  state_q,
    input link_state_e hs_q,
    input logic        retrain,
    input logic        fail,
    input logic        over_limit,
    input logic        peer_reset,
    input logic        timer_done,
    input logic        silent,
    input logic        train_fall,
    input logic        bad_limit,
    input logic        peer_valid,
    input link_state_e peer_state
);

  // Keep the previous states in flops
  lsm_state_e  prev_q;
  link_state_e hs_prev_q;
  logic        live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_q    <= LsmDisabled;
      hs_prev_q <= LinkFresh;
      live_q    <= 1'b0;
    end else begin
      prev_q    <= state_q;
      hs_prev_q <= hs_q;
      live_q    <= 1'b1;
    end
  end

  // Every state
  c_state_disabled :
  cover property (@(posedge clk) rst_n && state_q == LsmDisabled);
  c_state_train :
  cover property (@(posedge clk) rst_n && state_q == LsmTrain);
  c_state_align :
  cover property (@(posedge clk) rst_n && state_q == LsmAlign);
  c_state_up :
  cover property (@(posedge clk) rst_n && state_q == LsmUp);
  c_state_failed :
  cover property (@(posedge clk) rst_n && state_q == LsmFailed);

  // Every transition
  c_disabled_to_train :
  cover property (@(posedge clk) live_q && prev_q == LsmDisabled && state_q == LsmTrain);
  c_train_to_align :
  cover property (@(posedge clk) live_q && prev_q == LsmTrain && state_q == LsmAlign);
  c_align_to_up :
  cover property (@(posedge clk) live_q && prev_q == LsmAlign && state_q == LsmUp);
  c_align_to_train :
  cover property (@(posedge clk) live_q && prev_q == LsmAlign && state_q == LsmTrain);
  c_up_to_train :
  cover property (@(posedge clk) live_q && prev_q == LsmUp && state_q == LsmTrain);
  c_train_to_failed :
  cover property (@(posedge clk) live_q && prev_q == LsmTrain && state_q == LsmFailed);
  c_align_to_failed :
  cover property (@(posedge clk) live_q && prev_q == LsmAlign && state_q == LsmFailed);
  c_up_to_failed :
  cover property (@(posedge clk) live_q && prev_q == LsmUp && state_q == LsmFailed);
  c_train_to_disabled :
  cover property (@(posedge clk) live_q && prev_q == LsmTrain && state_q == LsmDisabled);
  c_align_to_disabled :
  cover property (@(posedge clk) live_q && prev_q == LsmAlign && state_q == LsmDisabled);
  c_up_to_disabled :
  cover property (@(posedge clk) live_q && prev_q == LsmUp && state_q == LsmDisabled);
  c_failed_to_disabled :
  cover property (@(posedge clk) live_q && prev_q == LsmFailed && state_q == LsmDisabled);

  // Retrain causes. A training timeout below the limit is the only way from TRAIN
  // back to TRAIN, so its point stands for that transition too. At the limit it
  // is the move to FAILED above.
  c_retrain_train_timeout :
  cover property (@(posedge clk) rst_n && retrain && state_q == LsmTrain && timer_done &&
                  !over_limit);
  c_retrain_align_timeout :
  cover property (@(posedge clk) rst_n && retrain && state_q == LsmAlign && timer_done);
  c_retrain_bad_flits :
  cover property (@(posedge clk) rst_n && retrain && state_q == LsmUp && bad_limit);
  c_retrain_silence :
  cover property (@(posedge clk) rst_n && retrain && state_q == LsmUp && silent);
  c_retrain_train_fall :
  cover property (@(posedge clk) rst_n && retrain && train_fall);

  // Clear causes
  c_clear_link_fail :
  cover property (@(posedge clk) rst_n && fail && train_en && over_limit);
  c_clear_peer_reset :
  cover property (@(posedge clk) rst_n && peer_reset);
  c_clear_train_en_fall :
  cover property (@(posedge clk) rst_n && fail && !train_en);

  // Handshake steps
  c_hs_fresh_to_sync :
  cover property (@(posedge clk) live_q && hs_prev_q == LinkFresh && hs_q == LinkSync);
  c_hs_sync_to_run :
  cover property (@(posedge clk) live_q && hs_prev_q == LinkSync && hs_q == LinkRun);
  c_hs_stale_peer :
  cover property (@(posedge clk) rst_n && hs_q == LinkFresh && peer_valid && peer_state == LinkRun);

  // SYNC moves to RUN on a RUN header, as it does when the peer's SYNC flits are lost
  c_hs_sync_to_run_on_run :
  cover property (@(posedge clk) rst_n && hs_q == LinkSync && peer_valid && peer_state == LinkRun);

  // Count those moves for the directed tests
  int sync_to_run_on_run = 0;

  always @(posedge clk) begin
    if (rst_n && hs_q == LinkSync && peer_valid && peer_state == LinkRun) sync_to_run_on_run++;
  end

endmodule

bind bry_lsm_fsm bry_lsm_cov u_lsm_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .train_en  (train_en),
    .state_q   (state_q),
    .hs_q      (hs_q),
    .retrain   (retrain),
    .fail      (fail),
    .over_limit(over_limit),
    .peer_reset(peer_reset),
    .timer_done(timer_done),
    .silent    (silent),
    .train_fall(train_fall),
    .bad_limit (bad_limit),
    .peer_valid(peer_valid),
    .peer_state(peer_state)
);
