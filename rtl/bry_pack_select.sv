// Slot packer row decision

module bry_pack_select #(
    parameter int unsigned RBufBeats = bry_pkg::RBufBeats,
    parameter int unsigned WBufBeats = bry_pkg::WBufBeats,
    parameter int unsigned QueueDepth = bry_pkg::QueueDepth,
    localparam int unsigned CountW = $clog2(bry_pkg::MaxMsgBeats) + 1
) (
    input logic clk,
    input logic rst_n,
    bry_ax_if.dst aw,
    bry_ax_if.dst ar,
    bry_wstage_if.dst w,
    bry_rstage_if.dst r,
    bry_b_if.dst b,
    bry_link_if.dst link,
    bry_peer_if.dst peer,
    output logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] consumed,
    output logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] returned,
    output logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] in_use,
    output logic issue,
    output logic take_b,
    output logic take_aw,
    output logic take_ar,
    output logic take_r,
    output logic take_w,
    output logic sb_valid,
    output logic sb_row,
    output logic sb_buf,
    output bry_pack_pkg::slot_sel_t [bry_pkg::SlotsPerRow-1:0] sb_sel,
    output logic [bry_pkg::SlotsPerRow-1:0][bry_pack_pkg::HdrSlotW-1:0] hdr_slots,
    output logic pop_r_late,
    output logic pop_w_late,
    output logic rd_buf,
    output logic out_row1,
    input logic payload_ready,
    output logic payload_valid,
    output logic payload_row
);

  import bry_pkg::*;
  import bry_pack_pkg::*;

  localparam int unsigned PosW = 4;
  localparam int unsigned BodyW = 6;
  localparam int unsigned BeatIdxW = $clog2(MaxMsgBeats);
  localparam int unsigned PoolW = CreditW + 1;
  localparam int unsigned PendW = 10;
  localparam int unsigned RunW = 4;
  localparam int unsigned Row1Slots = SlotsPerFlit - SlotsPerRow;
  localparam int unsigned Decisions = 4;

  // Receive pools, indexed by credit_ch_e
  localparam logic [Channels-1:0][PoolW-1:0] Pool = {
    PoolW'(QueueDepth), PoolW'(QueueDepth), PoolW'(QueueDepth), PoolW'(WBufBeats), PoolW'(RBufBeats)
  };

  // Request turns, taken round robin
  localparam int unsigned Requests = 3;
  localparam logic [1:0] ReqAw = 2'd0;
  localparam logic [1:0] ReqAr = 2'd1;
  localparam logic [1:0] ReqW = 2'd2;

  function automatic logic [1:0] rotate(input logic [1:0] start, input logic [1:0] step);
    logic [2:0] sum;
    sum = {1'b0, start} + {1'b0, step};
    return (sum >= 3'(Requests)) ? 2'(sum - 3'(Requests)) : sum[1:0];
  endfunction

  // Row issue state
  logic flit_phase;
  logic wr_buf;
  logic [1:0] buf_busy;
  logic [PendW-1:0] aw_pending;
  logic [RunW-1:0] resp_run;
  logic [1:0] req_turn;

  // Message in progress
  logic msg_active;
  logic msg_is_w;
  logic [BeatIdxW-1:0] msg_last_beat;
  logic [MaxMsgBeats-1:0] msg_full;
  logic [MaxMsgBeats-1:0][BodyW-1:0] msg_start;
  logic [BodyW-1:0] msg_len;
  logic [BodyW-1:0] msg_pos;

  // Headers of the second stage
  axi_ax_t aw_hdr;
  axi_ax_t ar_hdr;
  axi_b_t b_hdr;
  r_msg_hdr_t r_hdr;
  w_msg_hdr_t w_hdr;

  // Flits waiting for replay
  logic [1:0] row0_ready;

  // Staged runs
  logic [CountW-1:0] r_beats;
  logic [CountW-1:0] w_beats;
  logic [MaxMsgBeats-1:0] r_run;
  logic [MaxMsgBeats-1:0] w_run;
  logic [MaxMsgBeats-1:0][BodyW-1:0] w_start;
  logic [BodyW-1:0] w_len;
  r_msg_hdr_t r_hdr_new;
  w_msg_hdr_t w_hdr_new;

  // Eligibility
  logic [RunW-1:0] weight;
  logic new_ok;
  logic b_ok;
  logic aw_ok;
  logic ar_ok;
  logic r_ok;
  logic w_ok;
  logic any_ok;

  // Row decision
  logic [PosW-1:0] row_wid;
  logic [BodyW-1:0] cont_left;
  logic cont_ends;
  logic [PosW-1:0] cont_cnt;
  logic [SlotsPerRow-1:0][SrcW-1:0] hdr_src;
  logic [PosW-1:0] long_pos;
  logic [RunW-1:0] run_after;
  logic [1:0] turn_after;
  logic long_valid;
  logic long_body_here;
  logic cont_pop;
  slot_sel_t [SlotsPerRow-1:0] sel;
  logic issue_row0;
  logic pop_r;
  logic pop_w;

  function automatic logic has_credit(input logic [CreditW-1:0] used, input logic [PoolW-1:0] size,
                                      input logic [CountW-1:0] need);
    return ({1'b0, used} + PoolW'(need)) <= size;
  endfunction

  // Find the head runs of R and W staging
  always_comb begin
    logic r_ok_so_far;
    logic w_ok_so_far;

    for (int i = 0; i < MaxMsgBeats; i++) begin
      r_ok_so_far = 1'b1;
      w_ok_so_far = 1'b1;
      for (int j = 0; j <= i; j++) begin
        r_ok_so_far = r_ok_so_far && r.valid[j] && (r.side[j].id == r.side[0].id);
        w_ok_so_far = w_ok_so_far && w.valid[j];
        if (j < i) begin
          r_ok_so_far = r_ok_so_far && !r.side[j].last;
          w_ok_so_far = w_ok_so_far && !w.last[j];
        end
      end
      r_run[i] = r_ok_so_far;
      w_run[i] = w_ok_so_far;
    end
    r_beats = CountW'(1);
    w_beats = CountW'(1);
    for (int i = 1; i < MaxMsgBeats; i++) begin
      if (r_run[i]) r_beats = CountW'(i + 1);
      if (w_run[i]) w_beats = CountW'(i + 1);
    end
  end

  // Build new R and W headers and W beat offsets
  always_comb begin
    logic [BodyW-1:0] offset;

    r_hdr_new = '0;
    r_hdr_new.tag = MsgR;
    r_hdr_new.id = r.side[0].id;
    r_hdr_new.beats = BeatIdxW'(r_beats - 1'b1);
    r_hdr_new.last = r.side[BeatIdxW'(r_beats-1'b1)].last;
    for (int j = 0; j < MaxMsgBeats; j++) begin
      r_hdr_new.resp[j] = r_run[j] ? r.side[j].resp : 2'b00;
    end

    w_hdr_new = '0;
    w_hdr_new.tag = MsgW;
    w_hdr_new.beats = BeatIdxW'(w_beats - 1'b1);
    w_hdr_new.last = w.last[BeatIdxW'(w_beats-1'b1)];
    w_hdr_new.full = w_run & w.full;

    offset = '0;
    w_len = '0;
    for (int j = 0; j < MaxMsgBeats; j++) begin
      w_start[j] = offset;
      offset = offset + (w.full[j] ? BodyW'(BeatSlots) : BodyW'(BeatSlots + 1));
      if (w_run[j]) w_len = offset;
    end
  end

  // Check staging, credit and write order
  assign weight = (link.resp_weight == '0) ? RunW'(1) : link.resp_weight;
  assign new_ok = (link.state == LinkRun) && !link.clear;
  assign b_ok = new_ok && b.valid && has_credit(in_use[ChB], Pool[ChB], CountW'(1));
  assign aw_ok = new_ok && aw.valid && has_credit(in_use[ChAw], Pool[ChAw], CountW'(1));
  assign ar_ok = new_ok && ar.valid && has_credit(in_use[ChAr], Pool[ChAr], CountW'(1));
  assign r_ok = new_ok && r_run[0] && has_credit(in_use[ChR], Pool[ChR], r_beats);
  assign w_ok = new_ok && w_run[0] && has_credit(in_use[ChW], Pool[ChW], w_beats);
  assign any_ok = b_ok || aw_ok || ar_ok || r_ok || (w_ok && (aw_pending != '0 || aw_ok));

  // Place the rest of the message in progress
  assign row_wid = flit_phase ? PosW'(Row1Slots) : PosW'(SlotsPerRow);
  assign cont_left = msg_active ? (msg_len - msg_pos) : '0;
  assign cont_ends = !msg_active || (cont_left <= BodyW'(row_wid));
  assign cont_cnt = cont_ends ? PosW'(cont_left) : row_wid;

  // Choose new messages, responses first. An R or W message is longer than a row, so at most
  // one starts in a row and it ends the row.
  always_comb begin
    logic [PosW-1:0] pos;
    logic done;
    logic pick_b;
    logic pick_r;
    logic pick_aw;
    logic pick_ar;
    logic pick_w;
    logic resp_any;
    logic req_any;
    logic [1:0] choice;
    logic [Requests-1:0] req_vec;

    choice = ReqAw;
    req_vec = '0;
    pos = cont_cnt;
    done = !cont_ends;
    run_after = resp_run;
    turn_after = req_turn;
    hdr_src = '0;
    take_b = 1'b0;
    take_aw = 1'b0;
    take_ar = 1'b0;
    take_r = 1'b0;
    take_w = 1'b0;
    long_pos = '0;
    for (int step = 0; step < Decisions; step++) begin
      pick_b   = b_ok && !take_b;
      pick_r   = r_ok && !take_r;
      pick_aw  = aw_ok && !take_aw;
      pick_ar  = ar_ok && !take_ar;
      pick_w   = w_ok && !take_w && ((aw_pending != '0) || take_aw);
      resp_any = pick_b || pick_r;
      req_any  = pick_aw || pick_ar || pick_w;
      if (!done && (pos < row_wid)) begin
        if (resp_any && !(req_any && (run_after >= weight))) begin
          if (!req_any) run_after = '0;
          else if (run_after != '1) run_after = run_after + 1'b1;
          if (pick_b) begin
            take_b = 1'b1;
            hdr_src[pos[2:0]] = MsgB;
            pos = pos + 1'b1;
          end else begin
            take_r = 1'b1;
            hdr_src[pos[2:0]] = MsgR;
            long_pos = pos;
            done = 1'b1;
          end
        end else if (req_any) begin
          run_after = '0;
          choice = ReqW;
          req_vec = {pick_w, pick_ar, pick_aw};
          for (int k = Requests - 1; k >= 0; k--) begin
            if (req_vec[rotate(turn_after, 2'(k))]) choice = rotate(turn_after, 2'(k));
          end
          turn_after = rotate(choice, 2'd1);
          if (choice == ReqAw) begin
            take_aw = 1'b1;
            hdr_src[pos[2:0]] = MsgAw;
            pos = pos + 1'b1;
          end else if (choice == ReqAr) begin
            take_ar = 1'b1;
            hdr_src[pos[2:0]] = MsgAr;
            pos = pos + 1'b1;
          end else begin
            take_w = 1'b1;
            hdr_src[pos[2:0]] = MsgW;
            long_pos = pos;
            done = 1'b1;
          end
        end else begin
          done = 1'b1;
        end
      end
    end
  end

  assign long_valid = take_r || take_w;
  assign long_body_here = long_valid && ((long_pos + 1'b1) < row_wid);

  // Map every slot position of the row to its source
  always_comb begin
    logic [BodyW-1:0] body;
    logic [BeatIdxW-1:0] beat;
    logic [BodyW-1:0] offset;
    logic [PosW-1:0] new_body;
    logic strobed;

    cont_pop = 1'b0;
    for (int p = 0; p < SlotsPerRow; p++) begin
      sel[p] = '0;
      body   = msg_pos + BodyW'(p);
      beat   = '0;
      for (int j = 1; j < MaxMsgBeats; j++) begin
        if ((BeatIdxW'(j) <= msg_last_beat) && (body >= msg_start[j])) beat = BeatIdxW'(j);
      end
      offset   = body - msg_start[beat];
      strobed  = msg_is_w && !msg_full[beat];
      new_body = PosW'(p) - long_pos - 1'b1;
      if (PosW'(p) < cont_cnt) begin
        sel[p].fresh = (BodyW'(p) >= offset);
        if (offset == '0) cont_pop = 1'b1;
        if (strobed && (offset == '0)) begin
          sel[p].src = SrcStrb;
        end else begin
          sel[p].src  = SrcData;
          sel[p].slot = strobed ? SlotIdxW'(offset - 1'b1) : SlotIdxW'(offset);
        end
      end else if (hdr_src[p] != SrcPad) begin
        sel[p].src = hdr_src[p];
      end else if (long_valid && (PosW'(p) > long_pos) && (PosW'(p) < row_wid)) begin
        sel[p].fresh = 1'b1;
        if (take_w && !w.full[0] && (new_body == '0)) begin
          sel[p].src = SrcStrb;
        end else begin
          sel[p].src  = SrcData;
          sel[p].slot = (take_w && !w.full[0]) ? SlotIdxW'(new_body - 1'b1) : SlotIdxW'(new_body);
        end
      end
    end
  end

  // Issue a row: a flit starts only with something to send
  assign issue_row0 = !flit_phase && !buf_busy[wr_buf] && (msg_active || any_ok) && !link.clear;
  assign issue = issue_row0 || (flit_phase && !link.clear);

  // Pop staging
  assign pop_r = issue && ((msg_active && !msg_is_w && cont_pop) || (take_r && long_body_here));
  assign pop_w = issue && ((msg_active && msg_is_w && cont_pop) || (take_w && long_body_here));
  assign r.pop = pop_r;
  assign w.pop = pop_w;
  assign aw.ready = issue && take_aw;
  assign ar.ready = issue && take_ar;
  assign b.ready = issue && take_b;

  // Track rows, messages and write order
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      flit_phase <= 1'b0;
      wr_buf <= 1'b0;
      aw_pending <= '0;
      resp_run <= '0;
      req_turn <= ReqAw;
      msg_active <= 1'b0;
      msg_is_w <= 1'b0;
      msg_last_beat <= '0;
      msg_full <= '0;
      msg_start <= '0;
      msg_len <= '0;
      msg_pos <= '0;
      sb_valid <= 1'b0;
      sb_row <= 1'b0;
      sb_buf <= 1'b0;
    end else begin
      sb_valid <= issue;
      if (issue) begin
        flit_phase <= !flit_phase;
        if (flit_phase) wr_buf <= !wr_buf;
        sb_row <= flit_phase;
        sb_buf <= wr_buf;
        resp_run <= run_after;
        req_turn <= turn_after;
        aw_pending <= aw_pending + PendW'(take_aw) - PendW'(take_w && w_hdr_new.last);
        if (long_valid) begin
          msg_active <= 1'b1;
          msg_is_w <= take_w;
          msg_last_beat <= take_w ? w_hdr_new.beats : r_hdr_new.beats;
          msg_full <= take_w ? w_hdr_new.full : '0;
          for (int j = 0; j < MaxMsgBeats; j++) begin
            msg_start[j] <= take_w ? w_start[j] : BodyW'(j * BeatSlots);
          end
          msg_len <= take_w ? w_len : BodyW'(r_beats) * BodyW'(BeatSlots);
          msg_pos <= BodyW'(row_wid) - BodyW'(long_pos) - 1'b1;
        end else if (cont_ends) begin
          msg_active <= 1'b0;
        end else begin
          msg_pos <= msg_pos + BodyW'(row_wid);
        end
      end
    end
  end

  // Capture slot sources and headers every cycle
  always_ff @(posedge clk) begin
    sb_sel <= sel;
    aw_hdr <= aw.ax;
    ar_hdr <= ar.ax;
    b_hdr  <= b.b;
    r_hdr  <= r_hdr_new;
    w_hdr  <= w_hdr_new;
  end

  // Delay the pops for the datapath
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      pop_r_late <= 1'b0;
      pop_w_late <= 1'b0;
    end else begin
      pop_r_late <= pop_r;
      pop_w_late <= pop_w;
    end
  end

  // Place the headers of the second stage in their slot positions
  always_comb begin
    for (int p = 0; p < SlotsPerRow; p++) begin
      unique case (sb_sel[p].src)
        MsgAw: hdr_slots[p] = HdrSlotW'({aw_hdr, MsgAw});
        MsgAr: hdr_slots[p] = HdrSlotW'({ar_hdr, MsgAr});
        MsgB: hdr_slots[p] = HdrSlotW'({b_hdr, MsgB});
        MsgR: hdr_slots[p] = HdrSlotW'(r_hdr);
        MsgW: hdr_slots[p] = HdrSlotW'(w_hdr);
        default: hdr_slots[p] = '0;
      endcase
    end
  end

  // Hand flits to replay, row 1 right after row 0
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      buf_busy <= '0;
      row0_ready <= '0;
      rd_buf <= 1'b0;
      out_row1 <= 1'b0;
    end else begin
      if (issue_row0) buf_busy[wr_buf] <= 1'b1;
      if (sb_valid && !sb_row) row0_ready[sb_buf] <= 1'b1;
      if (!out_row1 && row0_ready[rd_buf] && payload_ready) begin
        row0_ready[rd_buf] <= 1'b0;
        out_row1 <= 1'b1;
      end
      if (out_row1 && payload_ready) begin
        out_row1 <= 1'b0;
        buf_busy[rd_buf] <= 1'b0;
        rd_buf <= !rd_buf;
      end
    end
  end

  assign payload_valid = out_row1 || row0_ready[rd_buf];
  assign payload_row   = out_row1;

  // Available credit
  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      in_use[ch] = consumed[ch] - returned[ch];
    end
  end

  // Count credits
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      consumed <= '0;
      returned <= '0;
    end else begin
      if (issue) begin
        consumed[ChR]  <= consumed[ChR] + (take_r ? CreditW'(r_beats) : '0);
        consumed[ChW]  <= consumed[ChW] + (take_w ? CreditW'(w_beats) : '0);
        consumed[ChAw] <= consumed[ChAw] + CreditW'(take_aw);
        consumed[ChAr] <= consumed[ChAr] + CreditW'(take_ar);
        consumed[ChB]  <= consumed[ChB] + CreditW'(take_b);
      end
      if (peer.valid && (peer.hdr.link_state == LinkRun) && (link.state == LinkRun) &&
          (peer.hdr.credit_ch <= ChB)) begin
        returned[peer.hdr.credit_ch] <= peer.hdr.credit_cnt;
      end
    end
  end

endmodule
