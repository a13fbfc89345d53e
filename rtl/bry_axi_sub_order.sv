// Outstanding table with per-ID answer order

module bry_axi_sub_order
  import bry_pkg::*;
#(
    parameter  int unsigned Entries = MaxOutstanding,
    localparam int unsigned IndexW  = $clog2(Entries)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               alloc,
    input  logic [    IdW-1:0] alloc_id,
    input  logic               alloc_local,
    input  logic               port_done,
    output logic               full,
    output logic [ IndexW-1:0] free_index,
    input  logic [Entries-1:0] ready_mask,
    input  logic [Entries-1:0] last_mask,
    input  logic               rx_valid,
    input  logic [    IdW-1:0] rx_id,
    output logic               rx_ready,
    output logic               rx_last,
    output logic               out_valid,
    input  logic               out_ready,
    output logic               out_local,
    output logic [    IdW-1:0] out_local_id,
    output logic               out_last,
    output logic [Entries-1:0] answer_sel,
    output logic [Entries-1:0] valid,
    output logic [Entries-1:0] local_mask
);

  localparam int unsigned AheadW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(Entries + 1);

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] local_q;
  logic [    IdW-1:0] id_q            [Entries];
  logic [ AheadW-1:0] ahead_q         [Entries];

  logic [Entries-1:0] head;
  logic [Entries-1:0] rx_id_eq;
  logic [Entries-1:0] engine_id_eq;
  logic [Entries-1:0] alloc_id_eq;
  logic [Entries-1:0] free_onehot;
  logic               free_any;
  logic [Entries-1:0] rx_match;
  logic               rx_hit;
  logic [Entries-1:0] candidates;
  logic               pick_any;
  logic [Entries-1:0] pick_onehot;
  logic [ IndexW-1:0] pick_index;
  logic               engine_busy_q;
  logic [Entries-1:0] engine_sel_q;
  logic [    IdW-1:0] engine_id_q;
  logic               engine_last;
  logic               prefer_local_q;
  logic               remote_request;
  logic               grant_local;
  logic               grant_remote;
  logic               fire;
  logic               retire;
  logic [Entries-1:0] retire_id_eq;
  logic [Entries-1:0] successor;
  logic [ CountW-1:0] same_id_count;
  logic [ AheadW-1:0] alloc_ahead;
  logic [ CountW-1:0] open_count_q;
  logic               free_any_unused;

  assign valid = valid_q;
  assign local_mask = local_q;

  // Compare every entry against the three IDs in play
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      head[i] = (ahead_q[i] == '0);
      rx_id_eq[i] = (id_q[i] == rx_id);
      engine_id_eq[i] = (id_q[i] == engine_id_q);
      alloc_id_eq[i] = valid_q[i] && (id_q[i] == alloc_id);
    end
  end

  // Pick a free entry
  bry_axi_sub_first #(
      .Width(Entries)
  ) u_free (
      .request(~valid_q),
      .any    (free_any),
      .onehot (free_onehot),
      .index  (free_index)
  );

  // Count a transaction as open until its last response leaves the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count_q <= '0;
    end else begin
      open_count_q <= open_count_q + CountW'(alloc) - CountW'(port_done);
    end
  end

  // Entries retire before their last response leaves the port, so a free entry always exists here
  assign full = (open_count_q == CountW'(Entries));
  assign free_any_unused = free_any;

  // Match the receive head to the oldest entry of its ID
  assign rx_match = valid_q & ~local_q & head & ready_mask & rx_id_eq;
  assign rx_hit = |rx_match;
  assign rx_last = |(rx_match & last_mask);

  // Pick the next local completion among entries at the head of their ID
  assign candidates = valid_q & local_q & head & ready_mask;

  bry_axi_sub_first #(
      .Width(Entries)
  ) u_pick (
      .request(candidates),
      .any    (pick_any),
      .onehot (pick_onehot),
      .index  (pick_index)
  );

  assign engine_last = |(engine_sel_q & last_mask);

  // Alternate between remote and local answers when both wait
  assign remote_request = rx_valid && rx_hit && !clear;
  assign grant_local = engine_busy_q && (!remote_request || prefer_local_q);
  assign grant_remote = remote_request && !grant_local;
  assign fire = (grant_local || grant_remote) && out_ready;
  assign rx_ready = rst_n && rx_hit && !clear && !grant_local && out_ready;

  assign out_valid = grant_local || grant_remote;
  assign out_local = grant_local;
  assign out_local_id = engine_id_q;
  assign out_last = grant_local ? engine_last : rx_last;

  // Retire the answered entry and promote the next one of its ID
  assign answer_sel = !fire ? '0 : (grant_remote ? rx_match : engine_sel_q);
  assign retire = fire && out_last;
  assign retire_id_eq = grant_remote ? rx_id_eq : engine_id_eq;
  assign successor = retire ? (valid_q & retire_id_eq & ~answer_sel) : '0;

  // Count older entries of the new ID, less one that retires now
  always_comb begin
    logic [CountW-1:0] sum[Entries];
    for (int i = 0; i < Entries; i++) begin
      sum[i] = CountW'(alloc_id_eq[i]);
    end
    for (int span = 1; span < Entries; span = span * 2) begin
      for (int i = 0; i + span < Entries; i = i + 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    same_id_count = sum[0];
  end

  assign alloc_ahead = AheadW'(same_id_count - CountW'(retire && |(answer_sel & alloc_id_eq)));

  // Update entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      local_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (alloc && free_onehot[i]) begin
          valid_q[i] <= 1'b1;
          local_q[i] <= alloc_local || clear;
        end else begin
          if (retire && answer_sel[i]) begin
            valid_q[i] <= 1'b0;
          end
          if (clear) begin
            local_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (alloc && free_onehot[i]) begin
        id_q[i] <= alloc_id;
        ahead_q[i] <= alloc_ahead;
      end else if (successor[i]) begin
        ahead_q[i] <= ahead_q[i] - 1'b1;
      end
    end
  end

  // Run one local completion at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_busy_q  <= 1'b0;
      engine_sel_q   <= '0;
      prefer_local_q <= 1'b0;
    end else begin
      if (engine_busy_q) begin
        if (grant_local && retire) begin
          engine_busy_q <= 1'b0;
          engine_sel_q  <= '0;
        end
      end else if (pick_any) begin
        engine_busy_q <= 1'b1;
        engine_sel_q  <= pick_onehot;
      end
      if (fire) begin
        prefer_local_q <= grant_remote;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!engine_busy_q && pick_any) begin
      engine_id_q <= id_q[pick_index];
    end
  end

endmodule
