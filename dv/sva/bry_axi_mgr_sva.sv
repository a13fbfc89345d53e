// Remote manager port checker

module bry_axi_mgr_sva
  import bry_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   awvalid,
    input logic                   awready,
    input logic [        AxW-1:0] aw,
    input logic [       LenW-1:0] awlen,
    input logic                   wvalid,
    input logic                   wready,
    input logic [      DataW-1:0] wdata,
    input logic [      StrbW-1:0] wstrb,
    input logic                   wlast,
    input logic                   arvalid,
    input logic                   arready,
    input logic [        AxW-1:0] ar,
    input logic                   bvalid,
    input logic                   bready,
    input logic                   rvalid,
    input logic                   rready,
    input logic                   rlast,
    input logic                   stage_pop,
    input logic [MaxMsgBeats-1:0] stage_valid,
    input logic                   stage_b_valid,
    input logic                   stage_b_ready,
    input logic                   aw_rx_valid,
    input logic                   aw_rx_ready,
    input logic                   ar_rx_valid,
    input logic                   ar_rx_ready,
    input logic                   w_rx_valid,
    input logic                   w_rx_ready,
    input logic                   w_rx_last,
    input logic                   w_beat_last
);

  localparam int unsigned Slots = 4 * MaxOutstanding;

  // Independent record of presented AW lengths and open transactions
  logic [LenW-1:0] len_list[Slots];
  int unsigned len_wr;
  int unsigned len_rd;
  int unsigned w_beat;
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned wlast_done;
  logic aw_new;
  logic old_work;
  logic aw_present;

  assign aw_present = awvalid && aw_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_wr <= 0;
      len_rd <= 0;
      w_beat <= 0;
      reads_open <= 0;
      writes_open <= 0;
      wlast_done <= 0;
      aw_new <= 1'b1;
      old_work <= 1'b0;
    end else begin
      aw_new <= !awvalid || awready;
      if (aw_present) begin
        len_list[len_wr%Slots] <= awlen;
        len_wr <= len_wr + 1;
      end
      if (wvalid && wready) begin
        if (wlast) begin
          len_rd <= len_rd + 1;
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      reads_open  <= reads_open + 32'(arvalid && arready) - 32'(rvalid && rready && rlast);
      writes_open <= writes_open + 32'(awvalid && awready) - 32'(bvalid && bready);
      wlast_done  <= wlast_done + 32'(wvalid && wready && wlast) - 32'(bvalid && bready);
      if (clear) begin
        old_work <= 1'b1;
      end else if (!awvalid && !arvalid && !wvalid && (len_wr == len_rd) && (reads_open == 0) &&
                   (writes_open == 0)) begin
        old_work <= 1'b0;
      end
    end
  end

  // Hold VALID and payload until READY
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      aw
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      ar
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));

  // W beats follow their AW and end on len+1
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> (len_wr != len_rd));
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && (len_wr != len_rd) |-> (wlast == (w_beat == int'(len_list[len_rd%Slots]))));

  // The far side's WLAST agrees with the burst length
  a_w_rx_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_rx_valid && w_rx_ready |-> (w_rx_last == w_beat_last));

  // Responses only for issued transactions
  a_r_issued :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> (reads_open != 0));
  a_b_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> (writes_open != 0) && (wlast_done != 0));

  // Nothing new until the work before a clear has completed
  a_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n) old_work |-> !(aw_rx_valid && aw_rx_ready));
  a_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n) old_work |-> !(ar_rx_valid && ar_rx_ready));

  // Keep the request fields of the last cycle in flops
  logic           rst_n_q;
  logic [AxW-1:0] aw_prev_q;
  logic [AxW-1:0] ar_prev_q;
  logic [StrbW:0] w_control;
  logic [StrbW:0] w_control_q;

  assign w_control = {wlast, wstrb};

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    aw_prev_q <= aw;
    ar_prev_q <= ar;
    w_control_q <= w_control;
  end

  // Leave reset with zero request fields, and change them only with VALID.
  // A two-state simulator has no X, so these stand in for the gate-level
  // check that the fields are known: a field that is not reset, or that
  // follows a receive queue while VALID is low, shows up here from random state.
  a_aw_reset_value :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> aw == '0);
  a_ar_reset_value :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> ar == '0);
  a_w_reset_value :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> w_control == '0);
  a_aw_idle_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !awvalid |-> aw == aw_prev_q);
  a_ar_idle_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !arvalid |-> ar == ar_prev_q);
  a_w_idle_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !wvalid |-> w_control == w_control_q);

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid && !rready && !bready);

  // Staging lookahead is contiguous and popped only when valid
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!stage_valid[3] || stage_valid[2]) && (!stage_valid[2] || stage_valid[1]) &&
      (!stage_valid[1] || stage_valid[0]));
  a_stage_pop :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> stage_valid[0]);
  a_b_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      stage_b_valid && !stage_b_ready |=> stage_b_valid);

endmodule

bind bry_axi_mgr bry_axi_mgr_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (link.clear),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .aw           (aw_q),
    .awlen        (m_axi_awlen),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .wdata        (m_axi_wdata),
    .wstrb        (m_axi_wstrb),
    .wlast        (m_axi_wlast),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .ar           (ar_q),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .rlast        (m_axi_rlast),
    .stage_pop    (r_stage.pop),
    .stage_valid  (r_stage.valid),
    .stage_b_valid(b_stage.valid),
    .stage_b_ready(b_stage.ready),
    .aw_rx_valid  (aw_rx.valid),
    .aw_rx_ready  (aw_rx.ready),
    .ar_rx_valid  (ar_rx.valid),
    .ar_rx_ready  (ar_rx.ready),
    .w_rx_valid   (w_rx.valid),
    .w_rx_ready   (w_rx.ready),
    .w_rx_last    (w_rx.last),
    .w_beat_last  (beat_last)
);
