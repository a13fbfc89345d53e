// Link response bound checker

module bry_link_resp_sva #(
    parameter string Name = "link",
    parameter int unsigned OwnLoop = 31,
    parameter int unsigned ResendQuiet = 4
) (
    input logic                            clk,
    // Far instance, whose manager port takes the responses
    input logic                            far_rst_n,
    input logic                            far_clear,
    input logic                            far_data_ok,
    input logic                            far_resend,
    input logic                            far_arvalid,
    input logic                            far_arready,
    input logic        [bry_pkg::LenW-1:0] far_arlen,
    input logic                            far_rvalid,
    input logic                            far_rready,
    input logic                            far_awvalid,
    input logic                            far_awready,
    input logic                            far_bvalid,
    input logic                            far_bready,
    // Near instance, whose subordinate port returns them
    input logic                            near_rst_n,
    input logic                            near_clear,
    input logic                            near_data_ok,
    input logic                            near_nak,
    input logic                            near_bvalid,
    input logic                            near_bready,
    input logic                            near_rvalid,
    input logic                            near_rready,
    // Channel round trip and the flits it has spoiled or dropped
    input int unsigned                     round_trip,
    input longint                          losses
);

  localparam int unsigned CountW = 16;
  localparam int unsigned AgeW = 16;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam int unsigned Channels = 2;
  localparam int unsigned ChannelR = 0;
  localparam int unsigned ChannelB = 1;

  // Bound and ack loop from the channel round trip
  logic [31:0] ack_loop;
  logic [31:0] bound;

  assign ack_loop = OwnLoop + round_trip;
  assign bound = 2 * ack_loop;

  // Transfers at both ports, with R in bit 0 and B in bit 1 of each vector
  logic                far_ar_fire;
  logic                far_aw_fire;
  logic [Channels-1:0] far_fire;
  logic [Channels-1:0] near_fire;
  logic [Channels-1:0] near_refused;

  assign far_ar_fire  = far_arvalid && far_arready;
  assign far_aw_fire  = far_awvalid && far_awready;
  assign far_fire     = {far_bvalid && far_bready, far_rvalid && far_rready};
  assign near_fire    = {near_bvalid && near_bready, near_rvalid && near_rready};
  assign near_refused = {near_bvalid && !near_bready, near_rvalid && !near_rready};

  // Count what the far subordinate still owes the far manager port
  logic [CountW-1:0] far_beats_q;
  logic [CountW-1:0] far_writes_q;

  always_ff @(posedge clk) begin
    if (!far_rst_n) begin
      far_beats_q  <= '0;
      far_writes_q <= '0;
    end else begin
      far_beats_q <= far_beats_q + (far_ar_fire ? CountW'(far_arlen) + 1'b1 : '0)
          - CountW'(far_fire[ChannelR]);
      far_writes_q <= far_writes_q + CountW'(far_aw_fire) - CountW'(far_fire[ChannelB]);
    end
  end

  // Wait after a far clear until the requests issued before it have completed, counting an
  // AR or AW presented at the clear. The far manager port issues nothing new until then and
  // discards their responses.
  logic far_fresh;
  logic far_drained_q;
  logic ar_held_q;
  logic aw_held_q;

  assign far_fresh = !far_rst_n || far_clear;

  always_ff @(posedge clk) begin
    if (far_fresh) begin
      far_drained_q <= 1'b0;
      ar_held_q <= far_arvalid && !far_arready;
      aw_held_q <= far_awvalid && !far_awready;
    end else begin
      if (far_ar_fire) ar_held_q <= 1'b0;
      if (far_aw_fire) aw_held_q <= 1'b0;
      if (far_beats_q == '0 && far_writes_q == '0 && !ar_held_q && !aw_held_q) begin
        far_drained_q <= 1'b1;
      end
    end
  end

  // Stop counting from a clear or reset of either side until both sides have cleared and the
  // far port has drained, because the near port completes its old requests locally
  logic near_fresh;
  logic resync_q;
  logic far_seen_q;
  logic near_seen_q;

  assign near_fresh = !near_rst_n || near_clear;

  always_ff @(posedge clk) begin
    if (far_fresh || near_fresh) begin
      resync_q <= 1'b1;
      far_seen_q <= (resync_q && far_seen_q) || far_fresh;
      near_seen_q <= (resync_q && near_seen_q) || near_fresh;
    end else if (resync_q && far_seen_q && near_seen_q && far_drained_q) begin
      resync_q <= 1'b0;
    end
  end

  // Count responses between the far manager port and the near subordinate port. A local
  // completion at the near port can only lower the count, so it floors at zero.
  logic [Channels-1:0][CountW-1:0] pend_q;

  function automatic logic [CountW-1:0] step(logic [CountW-1:0] count, logic arrive, logic leave);
    if (arrive && !leave) return count + 1'b1;
    if (leave && !arrive && count != '0) return count - 1'b1;
    return count;
  endfunction

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < Channels; channel++) begin
      if (resync_q || far_fresh || near_fresh) begin
        pend_q[channel] <= '0;
      end else begin
        pend_q[channel] <= step(pend_q[channel], far_fire[channel], near_fire[channel]);
      end
    end
  end

  // Hold the check off around replays. A resend holds back new flits, and a spoiled or dropped
  // flit in either direction can stall the far sender on acks or credits for an ack loop.
  logic [3:0] resend_timer_q;
  logic [31:0] loss_timer_q;
  longint losses_q;
  logic replay;
  logic excused;

  always_ff @(posedge clk) begin
    losses_q <= losses;
    if (!far_rst_n || !near_rst_n) begin
      resend_timer_q <= '0;
    end else if (far_resend) begin
      resend_timer_q <= 4'(ResendQuiet);
    end else if (resend_timer_q != '0) begin
      resend_timer_q <= resend_timer_q - 1'b1;
    end
    if (!far_rst_n || !near_rst_n) begin
      loss_timer_q <= '0;
    end else if (losses != losses_q) begin
      loss_timer_q <= ack_loop;
    end else if (loss_timer_q != '0) begin
      loss_timer_q <= loss_timer_q - 1'b1;
    end
  end

  assign replay  = near_nak || resend_timer_q != '0 || loss_timer_q != '0;
  assign excused = resync_q || !far_data_ok || !near_data_ok || replay;

  // Count the cycles that each channel waits with a response owed and READY not refusing one
  logic [Channels-1:0][AgeW-1:0] age_q;
  logic checking;

  assign checking = far_rst_n && near_rst_n;

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < Channels; channel++) begin
      if (!checking || excused || pend_q[channel] == '0 || near_fire[channel] ||
          near_refused[channel]) begin
        age_q[channel] <= '0;
      end else if (age_q[channel] != AgeMax) begin
        age_q[channel] <= age_q[channel] + 1'b1;
      end
    end
  end

  // Record the longest waits and how much of the run was checked
  longint longest[Channels] = '{default: 0};
  longint longest_bound[Channels] = '{default: 0};
  longint checked = 0;
  longint held_off = 0;
  longint resends = 0;

  always @(posedge clk) begin
    if (checking) begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (longint'(age_q[channel]) > longest[channel]) begin
          longest[channel] = longint'(age_q[channel]);
          longest_bound[channel] = longint'(bound);
        end
      end
      if (pend_q != '0) begin
        if (excused) held_off++;
        else checked++;
      end
      if (far_resend) resends++;
    end
  end

  final begin
    $display(
        "STATS %s responses: longest wait R %0d cycles (bound %0d), B %0d cycles (bound %0d), %0d cycles checked, %0d held off, %0d resend pulses",
        Name, longest[ChannelR], longest_bound[ChannelR], longest[ChannelB],
        longest_bound[ChannelB], checked, held_off, resends);
  end

  // A pending response reaches the near port within the bound
  a_resp_r_bound :
  assert property (@(posedge clk) disable iff (!checking) 32'(age_q[ChannelR]) < bound)
  else
    $error(
        "%s: no R beat for %0d cycles with %0d owed, bound %0d",
        Name,
        age_q[ChannelR],
        pend_q[ChannelR],
        bound
    );

  a_resp_b_bound :
  assert property (@(posedge clk) disable iff (!checking) 32'(age_q[ChannelB]) < bound)
  else
    $error(
        "%s: no B for %0d cycles with %0d owed, bound %0d",
        Name,
        age_q[ChannelB],
        pend_q[ChannelB],
        bound
    );

  c_resp_r_waited :
  cover property (@(posedge clk) disable iff (!checking) near_fire[ChannelR] && age_q[ChannelR] != '0);

  c_resp_b_waited :
  cover property (@(posedge clk) disable iff (!checking) near_fire[ChannelB] && age_q[ChannelB] != '0);

endmodule

// Check the responses of both directions of the two-instance testbench
bind bry_tb_top bry_link_resp_sva #(
    .Name("B to A")
) u_resp_ba_sva (
    .clk         (clk),
    .far_rst_n   (u_b.rst_n),
    .far_clear   (u_b.link.clear),
    .far_data_ok (u_b.link.data_ok),
    .far_resend  (u_b.events.resend || u_b.events.full_resend),
    .far_arvalid (b_m_arvalid),
    .far_arready (b_m_arready),
    .far_arlen   (b_m_arlen),
    .far_rvalid  (b_m_rvalid),
    .far_rready  (b_m_rready),
    .far_awvalid (b_m_awvalid),
    .far_awready (b_m_awready),
    .far_bvalid  (b_m_bvalid),
    .far_bready  (b_m_bready),
    .near_rst_n  (u_a.rst_n),
    .near_clear  (u_a.link.clear),
    .near_data_ok(u_a.link.data_ok),
    .near_nak    (u_a.rxstate.nak_valid),
    .near_bvalid (a_s_bvalid),
    .near_bready (a_s_bready),
    .near_rvalid (a_s_rvalid),
    .near_rready (a_s_rready),
    .round_trip  (u_ab.delay + u_ba.delay),
    .losses      (u_ab.spoiled + u_ab.dropped + u_ba.spoiled + u_ba.dropped)
);

bind bry_tb_top bry_link_resp_sva #(
    .Name("A to B")
) u_resp_ab_sva (
    .clk         (clk),
    .far_rst_n   (u_a.rst_n),
    .far_clear   (u_a.link.clear),
    .far_data_ok (u_a.link.data_ok),
    .far_resend  (u_a.events.resend || u_a.events.full_resend),
    .far_arvalid (a_m_arvalid),
    .far_arready (a_m_arready),
    .far_arlen   (a_m_arlen),
    .far_rvalid  (a_m_rvalid),
    .far_rready  (a_m_rready),
    .far_awvalid (a_m_awvalid),
    .far_awready (a_m_awready),
    .far_bvalid  (a_m_bvalid),
    .far_bready  (a_m_bready),
    .near_rst_n  (u_b.rst_n),
    .near_clear  (u_b.link.clear),
    .near_data_ok(u_b.link.data_ok),
    .near_nak    (u_b.rxstate.nak_valid),
    .near_bvalid (b_s_bvalid),
    .near_bready (b_s_bready),
    .near_rvalid (b_s_rvalid),
    .near_rready (b_s_rready),
    .round_trip  (u_ab.delay + u_ba.delay),
    .losses      (u_ab.spoiled + u_ab.dropped + u_ba.spoiled + u_ba.dropped)
);
