// Link state machine and link-state handshake

module bry_lsm_fsm
  import bry_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Settings
    input  logic               train_en,
    input  logic        [ 7:0] retrain_thresh,
    input  logic        [ 7:0] retrain_limit,
    input  logic        [15:0] recover_flits,
    input  logic        [19:0] train_timeout,
    input  logic        [15:0] align_timeout,
    input  logic        [15:0] silence_timeout,
    // PHY training
    output logic               phy_train_req,
    input  logic               phy_train_done,
    // Receive side
    input  logic               rx_start,
    input  logic               flit_good,
    input  logic               flit_bad,
    input  logic               peer_valid,
    input  link_state_e        peer_state,
    input  credit_ch_e         peer_credit_ch,
    input  logic               proto_fail,
    // State
    output lsm_state_e         state,
    output lsm_state_e         state_next,
    output link_state_e        hs_state,
    output logic               link_up,
    output logic               ever_up,
    // Link control
    output logic               clear,
    output logic               open,
    output logic               full_resend,
    // Counted events
    output logic               retrain_event,
    output logic               fail_event,
    output logic               peer_reset_event,
    output logic               header_err_event
);

  localparam int unsigned TimerW = 20;

  lsm_state_e state_q;
  lsm_state_e state_d;
  link_state_e hs_q;
  link_state_e hs_d;
  logic train_done_q;
  logic [TimerW-1:0] timer_q;
  logic [TimerW-1:0] timer_load;
  logic [7:0] bad_run_q;
  logic [15:0] good_run_q;
  logic [7:0] retrain_run_q;
  logic ever_up_q;
  logic retrained_q;

  logic running;
  logic in_up;
  logic train_rise;
  logic train_fall;
  logic timer_done;
  logic silent;
  logic bad_limit;
  logic recovered;
  logic over_limit;
  logic retrain_cause;
  logic retrain;
  logic fail;
  logic header_ok;
  logic header_err;
  logic peer_reset;
  logic restart;
  logic up_entry;
  logic link_up_d;

  assign running = (state_q == LsmTrain) || (state_q == LsmAlign) || (state_q == LsmUp);
  assign in_up = state_q == LsmUp;

  // Detect edges of train_done
  assign train_rise = phy_train_done && !train_done_q;
  assign train_fall = !phy_train_done && train_done_q;

  // Compare timers and flit runs
  assign timer_done = timer_q <= TimerW'(1);
  assign silent = timer_done && !flit_good;
  assign bad_limit = flit_bad && ({1'b0, bad_run_q} + 9'd1 >= {1'b0, retrain_thresh});
  assign recovered = flit_good && ({1'b0, good_run_q} + 17'd1 >= {1'b0, recover_flits});

  // Retrains count towards the limit only after the first LINK_UP
  assign over_limit = ever_up_q && (retrain_run_q >= retrain_limit);

  // Collect retrain causes
  always_comb begin
    unique case (state_q)
      LsmTrain: retrain_cause = timer_done;
      LsmAlign: retrain_cause = timer_done || train_fall;
      LsmUp:    retrain_cause = silent || train_fall || bad_limit;
      default:  retrain_cause = 1'b0;
    endcase
  end

  // Choose the next link state
  always_comb begin
    state_d = state_q;
    retrain = 1'b0;
    fail = 1'b0;
    if (state_q != LsmDisabled && !train_en) begin
      state_d = LsmDisabled;
      fail = (state_q != LsmFailed);
    end else begin
      unique case (state_q)
        LsmDisabled: begin
          if (train_en) begin
            state_d = LsmTrain;
          end
        end
        LsmTrain, LsmAlign, LsmUp: begin
          if (proto_fail) begin
            fail = 1'b1;
            state_d = LsmFailed;
          end else if (retrain_cause) begin
            retrain = 1'b1;
            fail = over_limit;
            state_d = over_limit ? LsmFailed : LsmTrain;
          end else if (state_q == LsmTrain && train_rise) begin
            state_d = LsmAlign;
          end else if (state_q == LsmAlign && rx_start) begin
            state_d = LsmUp;
          end
        end
        LsmFailed: ;
        default:   state_d = LsmDisabled;
      endcase
    end
  end

  // Follow the handshake on good headers
  assign header_ok  = (peer_state != LinkRsvd) && (peer_credit_ch <= ChB);
  assign header_err = peer_valid && !header_ok;

  always_comb begin
    hs_d = hs_q;
    peer_reset = 1'b0;
    if (peer_valid && header_ok) begin
      unique case (hs_q)
        LinkFresh: begin
          if (peer_state != LinkRun) begin
            hs_d = LinkSync;
          end
        end
        LinkSync: begin
          if (peer_state != LinkFresh) begin
            hs_d = LinkRun;
          end
        end
        LinkRun: begin
          if (peer_state == LinkFresh) begin
            hs_d = LinkFresh;
            peer_reset = !fail;
          end
        end
        default: hs_d = LinkFresh;
      endcase
    end
    if (fail || state_d == LsmDisabled || state_d == LsmFailed) begin
      hs_d = LinkFresh;
    end
  end

  assign link_up_d = (state_d == LsmUp) && (hs_d == LinkRun);
  assign up_entry  = (state_d == LsmUp) && !in_up;

  // Reload the timer for the state ahead
  assign restart   = (state_d != state_q) || retrain || (in_up && flit_good);

  always_comb begin
    unique case (state_d)
      LsmTrain: timer_load = train_timeout;
      LsmAlign: timer_load = TimerW'(align_timeout);
      LsmUp:    timer_load = TimerW'(silence_timeout);
      default:  timer_load = '0;
    endcase
  end

  // Update state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LsmDisabled;
      hs_q <= LinkFresh;
      train_done_q <= 1'b0;
      timer_q <= '0;
      ever_up_q <= 1'b0;
      retrained_q <= 1'b0;
    end else begin
      state_q <= state_d;
      hs_q <= hs_d;
      train_done_q <= phy_train_done;

      if (restart) begin
        timer_q <= timer_load;
      end else if (running && timer_q != '0) begin
        timer_q <= timer_q - TimerW'(1);
      end

      if (state_q == LsmDisabled && train_en) begin
        ever_up_q <= 1'b0;
      end else if (link_up_d) begin
        ever_up_q <= 1'b1;
      end

      // Retrains before the first LINK_UP leave nothing to resend
      if (state_q == LsmDisabled || up_entry) begin
        retrained_q <= 1'b0;
      end else if (retrain && ever_up_q) begin
        retrained_q <= 1'b1;
      end
    end
  end

  // Count flit runs in UP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_run_q <= '0;
      good_run_q <= '0;
      retrain_run_q <= '0;
    end else begin
      if (!in_up || flit_good) begin
        bad_run_q <= '0;
      end else if (flit_bad && bad_run_q != '1) begin
        bad_run_q <= bad_run_q + 8'd1;
      end

      if (!in_up || flit_bad) begin
        good_run_q <= '0;
      end else if (flit_good && good_run_q != '1) begin
        good_run_q <= good_run_q + 16'd1;
      end

      if (state_q == LsmDisabled) begin
        retrain_run_q <= '0;
      end else if (retrain && ever_up_q && !over_limit) begin
        retrain_run_q <= retrain_run_q + 8'd1;
      end else if (in_up && recovered) begin
        retrain_run_q <= '0;
      end
    end
  end

  // Register the pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear <= 1'b0;
      full_resend <= 1'b0;
      retrain_event <= 1'b0;
      fail_event <= 1'b0;
      peer_reset_event <= 1'b0;
      header_err_event <= 1'b0;
    end else begin
      clear <= fail || peer_reset;
      full_resend <= up_entry && retrained_q;
      retrain_event <= retrain && ever_up_q;
      fail_event <= fail && ever_up_q;
      peer_reset_event <= peer_reset;
      header_err_event <= header_err;
    end
  end

  // Drive outputs
  assign state = state_q;
  assign state_next = state_d;
  assign hs_state = hs_q;
  assign link_up = in_up && (hs_q == LinkRun);
  assign ever_up = ever_up_q;
  assign open = train_en && running && ever_up_q;
  assign phy_train_req = state_q == LsmTrain;

endmodule
