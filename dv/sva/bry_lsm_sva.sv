// Link state machine checker

module bry_lsm_sva
  import bry_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic        [ApbAddrW-1:0]       apb_paddr,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pwrite,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    input logic                             phy_train_req,
    input logic                             phy_tx_valid,
    input logic                             phy_tx_sos,
    input logic                             rx_valid,
    input logic                             rx_half,
    input logic                             clear,
    input logic                             open,
    input logic                             data_ok,
    input logic                             full_resend,
    input lsm_state_e                       state,
    input link_state_e                      hs_state,
    input logic                             peer_reset_event,
    input logic        [        11:0][31:0] counts
);

  localparam int unsigned Counters = 12;

  // Keep history in flops. Verilator 5.052 returned stale $past values of
  // combinational nets in this bound checker, so neither $past nor disable iff is used.
  logic live_q;
  logic clear_q;
  logic full_resend_q;
  logic rx_first_q;
  lsm_state_e state_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    clear_q <= clear;
    full_resend_q <= full_resend;
    rx_first_q <= rx_valid && !rx_half;
    state_q <= state;
  end

  // Link control
  a_clear_pulse :
  assert property (@(posedge clk) rst_n && live_q && clear_q |-> !clear);

  a_full_resend_pulse :
  assert property (@(posedge clk) rst_n && live_q && full_resend_q |-> !full_resend);

  a_full_resend_up :
  assert property (@(posedge clk) rst_n && full_resend |-> state == LsmUp);

  a_data_ok :
  assert property (@(posedge clk) rst_n && data_ok |-> state == LsmUp && hs_state == LinkRun);

  a_open :
  assert property (@(posedge clk) rst_n && open |-> state != LsmFailed && state != LsmDisabled);

  a_fail_clear :
  assert property (@(posedge clk)
      rst_n && live_q && state_q != LsmFailed && state == LsmFailed |-> clear);

  a_disable_clear :
  assert property (@(posedge clk)
      rst_n && live_q && state_q != LsmDisabled && state_q != LsmFailed && state == LsmDisabled
      |-> clear);

  // Handshake state
  a_hs_legal :
  assert property (@(posedge clk) rst_n |-> hs_state != LinkRsvd);

  a_hs_fresh :
  assert property (@(posedge clk)
      rst_n && (state == LsmDisabled || state == LsmFailed) |-> hs_state == LinkFresh);

  // PHY
  a_tx_idle :
  assert property (@(posedge clk)
      rst_n && live_q && (state == LsmDisabled || state == LsmTrain || state == LsmFailed)
      |-> !phy_tx_valid);

  a_tx_sos :
  assert property (@(posedge clk) rst_n && live_q && phy_tx_sos |-> phy_tx_valid);

  a_train_req :
  assert property (@(posedge clk) rst_n && live_q |-> phy_train_req == (state == LsmTrain));

  a_reset_idle :
  assert property (@(posedge clk)
      rst_n && !live_q |-> !phy_tx_valid && !phy_tx_sos && !phy_train_req && !clear);

  // Mark the first flit of a stream and then every SosPeriodFlits-th flit
  localparam int unsigned SosCycles = 2 * SosPeriodFlits;

  logic [$clog2(SosCycles)-1:0] sos_age_q;
  logic stream_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !phy_tx_valid) begin
      stream_q  <= 1'b0;
      sos_age_q <= '0;
    end else begin
      stream_q  <= 1'b1;
      sos_age_q <= phy_tx_sos ? 1 : sos_age_q + 1'b1;
    end
  end

  a_sos_first :
  assert property (@(posedge clk) rst_n && live_q && phy_tx_valid && !stream_q |-> phy_tx_sos);

  a_sos_period :
  assert property (@(posedge clk)
      rst_n && live_q && phy_tx_valid && stream_q |-> phy_tx_sos == (sos_age_q == '0));

  // Receive halves
  a_rx_pair :
  assert property (@(posedge clk) rst_n && live_q && rx_valid && rx_half |-> rx_first_q);

  // APB
  a_pready_access :
  assert property (@(posedge clk) apb_pready |-> apb_psel && apb_penable);

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  a_pready_zero_wait :
  assert property (@(posedge clk) rst_n && apb_psel && apb_penable |-> apb_pready);

  a_pslverr_ready :
  assert property (@(posedge clk) rst_n && apb_pslverr |-> apb_pready);

  // Counters move only up unless written
  for (genvar index = 0; index < Counters; index++) begin : g_counter
    logic written_q;
    logic [31:0] count_q;

    always_ff @(posedge clk) begin
      written_q <= apb_psel && apb_penable && apb_pwrite
          && (apb_paddr == RegErrCnt + ApbAddrW'(4 * index));
      count_q <= counts[index];
    end

    a_no_decrease :
    assert property (@(posedge clk) rst_n && live_q && !written_q |-> counts[index] >= count_q);
  end

  // Paths worth seeing
  c_retrain :
  cover property (@(posedge clk) rst_n && state_q == LsmUp && state == LsmTrain);

  c_failed :
  cover property (@(posedge clk) rst_n && state_q != LsmFailed && state == LsmFailed);

  // The clear and the handshake's move to FRESH land in the same cycle, so the cause is taken
  // from the peer reset event that is registered with the clear
  c_peer_reset :
  cover property (@(posedge clk) rst_n && peer_reset_event && clear);

  c_full_resend :
  cover property (@(posedge clk) rst_n && full_resend && hs_state == LinkRun);

endmodule

bind bry_lsm bry_lsm_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_paddr       (apb_paddr),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .phy_train_req   (phy_train_req),
    .phy_tx_valid    (phy_tx_valid),
    .phy_tx_sos      (phy_tx_sos),
    .rx_valid        (rx_out.valid),
    .rx_half         (rx_out.half),
    .clear           (link.clear),
    .open            (link.open),
    .data_ok         (link.data_ok),
    .full_resend     (link.full_resend),
    .state           (state),
    .hs_state        (hs_state),
    .peer_reset_event(peer_reset_event),
    .counts          (u_regs.counts)
);
