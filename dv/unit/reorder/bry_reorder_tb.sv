// bry_reorder unit testbench

module bry_reorder_tb #(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReorderDepth = 128,
    parameter int unsigned SendWindow = 0
);
  import bry_pkg::*;

  localparam int HdrSeqW = bry_pkg::SeqW;
  localparam int SeqSpace = 1 << SeqW;
  localparam int HalfSpace = SeqSpace / 2;
  localparam int Depth = int'(ReorderDepth);
  localparam int Window = (SendWindow != 0) ? int'(SendWindow) :
      (2 * Depth < HalfSpace) ? 2 * Depth : HalfSpace;
  localparam int Row1W = RowSeqLsb;
  localparam longint PeerLatency = 4;
  localparam longint StateLatency = 8;
  localparam longint ReleaseSlack = 16;
  localparam longint NakMatch = 3;
  localparam int ResetCycles = 4;
  localparam int MaxShown = 30;
  localparam int MaxErrors = 200;

  typedef logic [HdrSeqW-1:0] hdr_seq_t;

  typedef struct {
    longint    cycle;
    logic      nak_valid;
    nak_mode_e nak_mode;
    int        nak_abs;
    int        ack_abs;
  } rx_state_t;

  typedef struct {
    int     id;
    longint ready;
  } release_t;

  typedef struct {
    flit_hdr_t hdr;
    longint    cycle;
  } peer_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  bry_flit_if rx ();
  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_release_if rel_out ();
  bry_link_if link ();
  bry_event_if evt ();

  bry_reorder #(
      .SeqW        (SeqW),
      .ReorderDepth(ReorderDepth)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx),
      .peer       (peer),
      .rxstate    (rxstate),
      .release_out(rel_out),
      .link       (link),
      .evt        (evt)
  );

  // Test control
  string                  test_name;
  int unsigned            seed;
  int                     errors = 0;
  int                     session = 0;
  link_state_e            local_state = LinkRun;
  int                     next_report = 1000;
  bit                     trace;

  // Flit store, indexed by flit number
  logic        [RowW-1:0] flit_row0                  [$];
  logic        [RowW-1:0] flit_row1                  [$];
  int                     flit_abs                   [$];
  int                     sent_id                    [int];

  // Receiver reference model, in unwrapped sequence numbers
  int                     m_exp = 0;
  int                     m_known = 0;
  int                     m_held                     [int];
  release_t               release_q                  [$];
  rx_state_t              snaps                      [$];
  rx_state_t              feedback_q                 [$];
  int                     snap_lo = 0;
  int                     n_accepted = 0;
  int                     n_duplicate = 0;
  int                     n_dropped = 0;
  int                     n_null = 0;
  int                     n_ignored = 0;
  int                     n_nak_model = 0;
  int                     n_waits = 0;
  rx_state_t              last_model;

  // Monitor state
  peer_t                  peer_q                     [$];
  longint                 nak_changes                [$];
  longint                 nak_pulses                 [$];
  int                     released_count = 0;
  longint                 last_ideal = -1000;
  longint                 last_release_cycle = -1000;
  int                     release_run = 0;
  int                     longest_run = 0;
  int                     n_fill_behind = 0;
  bit                     late_shown = 1'b0;
  longint                 clear_cycle = -1000;
  bit                     in_reset = 1'b0;
  logic                   prev_nak_valid = 1'b0;
  nak_mode_e              prev_nak_mode = NakSingle;
  hdr_seq_t               prev_nak_seq = '0;
  int                     n_rows = 0;
  int                     n_headers = 0;
  int                     n_states = 0;
  int                     n_nak_events = 0;
  int                     n_expects = 0;
  longint                 first_row_cycle = -1;
  longint                 last_row_cycle = -1;

  // Sender model of the random tests
  int                     s_next;
  int                     s_held                     [int];
  int                     resend_q                   [$];
  int                     s_hold_seq;
  longint                 s_hold_until;
  int                     s_oldest_seen;
  longint                 s_progress_cycle;
  int                     new_left;
  longint                 rtt;
  longint                 holdoff;
  longint                 replay_timeout;
  int                     loss_pm;
  int                     burst_pct;
  int                     dup_pm;
  int                     null_pct;
  int                     idle_pct;
  int                     clear_pm;
  int                     reset_pm;
  bit                     in_burst;

  // Clock count: rising edges at odd times
  function automatic longint now();
    return ($time + 1) / 2;
  endfunction

  function automatic hdr_seq_t wrap(int value);
    return hdr_seq_t'(((value % SeqSpace) + SeqSpace) % SeqSpace);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit chance_pm(int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= MaxShown) $display("ERROR cycle %0d: %s", now(), what);
    if (errors == MaxErrors) begin
      $display("FAIL %s seed %0d: stopped after %0d errors", test_name, seed, errors);
      $display("%0d passed, 1 failed", 0);
      $finish;
    end
  endfunction

  // Payloads
  function automatic logic [RowW-1:0] random_row();
    logic [RowW-1:0] value;
    for (int w = 0; w < RowW / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // Tag every payload with its flit number, sequence and session
  function automatic int new_flit(int abs_seq);
    logic [RowW-1:0] row0;
    logic [RowW-1:0] row1;
    int id;
    id = flit_row0.size();
    row0 = random_row();
    row1 = random_row();
    row0[31:0] = id;
    row0[63:32] = abs_seq;
    row0[95:64] = session;
    row1[31:0] = id;
    row1[RowW-1-:SlotW] = '0;
    flit_row0.push_back(row0);
    flit_row1.push_back(row1);
    flit_abs.push_back(abs_seq);
    return id;
  endfunction

  function automatic int flit_for(int abs_seq);
    if (!sent_id.exists(abs_seq)) sent_id[abs_seq] = new_flit(abs_seq);
    return sent_id[abs_seq];
  endfunction

  function automatic string flit_name(int id);
    return $sformatf("flit %0d (seq %0d, wire %0d)", id, flit_abs[id], wrap(flit_abs[id]));
  endfunction

  // Header state of the model
  function automatic rx_state_t model_state();
    rx_state_t state;
    state.cycle = 0;
    state.nak_valid = m_known > m_exp;
    state.nak_mode = NakSingle;
    state.nak_abs = m_exp;
    if (!state.nak_valid) begin
      state.ack_abs = m_exp - 1;
    end else if (m_held.exists(m_exp + 1)) begin
      state.ack_abs = m_exp + 1;
      while (m_held.exists(state.ack_abs + 1)) state.ack_abs++;
    end else if (m_known == m_exp + 1) begin
      state.ack_abs = m_exp;
    end else begin
      state.nak_mode = NakRange;
      state.ack_abs  = m_known - 1;
      for (int s = m_exp + 2; s < m_known; s++) begin
        if (m_held.exists(s)) begin
          state.ack_abs = s - 1;
          break;
        end
      end
    end
    return state;
  endfunction

  function automatic string mode_name(nak_mode_e mode);
    if (mode == NakRange) return "RANGE";
    return "SINGLE";
  endfunction

  function automatic string state_text(rx_state_t state);
    if (!state.nak_valid) return $sformatf("ack %0d (seq %0d)", wrap(state.ack_abs), state.ack_abs);
    return $sformatf(
        "%s NAK %0d ack %0d (seq %0d..%0d)",
        mode_name(
            state.nak_mode
        ),
        wrap(
            state.nak_abs
        ),
        wrap(
            state.ack_abs
        ),
        state.nak_abs,
        state.ack_abs
    );
  endfunction

  function automatic bit same_state(rx_state_t a, rx_state_t b);
    if (a.nak_valid != b.nak_valid || a.ack_abs != b.ack_abs) return 1'b0;
    return !a.nak_valid || (a.nak_mode == b.nak_mode && a.nak_abs == b.nak_abs);
  endfunction

  function automatic void push_snapshot(longint cycle);
    rx_state_t state;
    state = model_state();
    state.cycle = cycle;
    if (state.nak_valid && (!last_model.nak_valid || state.nak_mode != last_model.nak_mode ||
                            state.nak_abs != last_model.nak_abs))
      n_nak_model++;
    last_model = state;
    snaps.push_back(state);
    feedback_q.push_back(state);
  endfunction

  function automatic void model_reset(longint cycle);
    m_exp   = 0;
    m_known = 0;
    m_held.delete();
    release_q.delete();
    sent_id.delete();
    feedback_q.delete();
    last_model = model_state();
    session++;
    push_snapshot(cycle);
  endfunction

  // Apply one accepted DATA flit
  function automatic void model_data(int abs_seq, int id, longint cycle);
    if (abs_seq < m_exp) begin
      n_duplicate++;
    end else if (abs_seq - released_count >= Depth) begin
      n_dropped++;
      if (abs_seq + 1 > m_known) m_known = abs_seq + 1;
    end else if (m_held.exists(abs_seq)) begin
      n_duplicate++;
    end else begin
      n_accepted++;
      m_held[abs_seq] = id;
      if (abs_seq + 1 > m_known) m_known = abs_seq + 1;
      while (m_held.exists(
          m_exp
      )) begin
        release_q.push_back('{id: m_held[m_exp], ready: cycle});
        m_held.delete(m_exp);
        m_exp++;
      end
    end
  endfunction

  function automatic void model_null(int abs_next);
    n_null++;
    if (abs_next > m_known) m_known = abs_next;
  endfunction

  function automatic bit accepted(flit_hdr_t hdr);
    return hdr.link_state == LinkRun && (local_state == LinkRun || local_state == LinkSync) &&
        hdr.credit_ch <= ChB;
  endfunction

  // A flit is sent only when its fate does not depend on the cycle at which the unit moves its
  // release point. It is surely held below Depth from the rows already out, and surely dropped at
  // Depth or more from m_exp.
  function automatic bit ambiguous(int abs_seq);
    return abs_seq >= m_exp && abs_seq - released_count >= Depth && abs_seq - m_exp < Depth;
  endfunction

  function automatic flit_hdr_t random_hdr(flit_type_e kind, int abs_seq);
    flit_hdr_t hdr;
    hdr = flit_hdr_t'(HdrW'({$urandom, $urandom}));
    hdr.flit_type = kind;
    hdr.link_state = LinkRun;
    hdr.seq = wrap(abs_seq);
    hdr.ack = wrap(int'(hdr.ack));
    hdr.nak_seq = wrap(int'(hdr.nak_seq));
    hdr.credit_ch = credit_ch_e'($urandom_range(4, 0));
    return hdr;
  endfunction

  // Drive one flit on falling edges, so the model never changes in a monitor's time step
  task automatic present(flit_hdr_t hdr, int abs_seq, int id);
    longint row0_cycle;
    row0_cycle = now() + 1;
    if (accepted(hdr)) begin
      if (hdr.flit_type == FlitData) begin
        if (abs_seq - m_exp >= Window || m_exp - abs_seq >= Window)
          error($sformatf("stimulus: seq %0d outside the sender window from %0d", abs_seq, m_exp));
        model_data(abs_seq, id, row0_cycle + 1);
      end else begin
        if (abs_seq < m_exp || abs_seq - m_exp > Window)
          error($sformatf("stimulus: NULL next %0d outside the window from %0d", abs_seq, m_exp));
        model_null(abs_seq);
      end
      push_snapshot(row0_cycle + 1);
    end else begin
      n_ignored++;
    end
    peer_q.push_back('{hdr: hdr, cycle: row0_cycle});
    rx.valid = 1'b1;
    rx.row   = 1'b0;
    rx.hdr   = hdr;
    rx.slots = (id < 0) ? '0 : flit_row0[id];
    @(negedge clk);
    rx.row   = 1'b1;
    rx.hdr   = flit_hdr_t'(HdrW'({$urandom, $urandom}));
    rx.slots = (id < 0) ? '0 : flit_row1[id];
    @(negedge clk);
    rx.valid = 1'b0;
    rx.row   = 1'b0;
  endtask

  task automatic wait_unambiguous(int abs_seq);
    int waited;
    waited = 0;
    while (ambiguous(
        abs_seq
    )) begin
      if (waited == 0) n_waits++;
      @(negedge clk);
      waited++;
      if (waited > 4 * Depth + 100) begin
        error($sformatf("no release for %0d cycles while seq %0d waits", waited, abs_seq));
        return;
      end
    end
  endtask

  task automatic send_hdr(flit_hdr_t hdr, int abs_seq);
    int id;
    id = flit_for(abs_seq);
    if (accepted(hdr)) wait_unambiguous(abs_seq);
    present(hdr, abs_seq, id);
  endtask

  task automatic send(int abs_seq);
    send_hdr(random_hdr(FlitData, abs_seq), abs_seq);
  endtask

  task automatic send_range(int first, int last);
    for (int s = first; s <= last; s++) send(s);
  endtask

  // Same sequence with a new payload: a duplicate must be dropped, never stored
  task automatic send_poisoned(int abs_seq);
    int id;
    id = new_flit(abs_seq);
    wait_unambiguous(abs_seq);
    present(random_hdr(FlitData, abs_seq), abs_seq, id);
  endtask

  task automatic send_null(int abs_next);
    present(random_hdr(FlitNull, abs_next), abs_next, -1);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_drain();
    longint waited;
    longint limit;
    waited = 0;
    limit  = 2 * release_q.size() + 4 * ReleaseSlack + 100;
    while (release_q.size() != 0 || peer_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        error($sformatf("%0d releasable flits not released", release_q.size()));
        return;
      end
    end
    idle(int'(StateLatency + 2));
  endtask

  // Compare the model with a value worked out by hand, then the unit after its latency
  task automatic expect_state(string what, bit nak_valid, nak_mode_e nak_mode, int nak_abs,
                              int ack_abs);
    rx_state_t want;
    rx_state_t have;
    want.cycle = 0;
    want.nak_valid = nak_valid;
    want.nak_mode = nak_mode;
    want.nak_abs = nak_abs;
    want.ack_abs = ack_abs;
    have = model_state();
    n_expects++;
    if (!same_state(want, have))
      error($sformatf("%s: model has %s, expected %s", what, state_text(have), state_text(want)));
    idle(int'(StateLatency + 2));
    if (rxstate.ack !== wrap(
            ack_abs
        ) || rxstate.nak_valid !== nak_valid ||
            (nak_valid && (rxstate.nak_mode !== nak_mode || rxstate.nak_seq !== wrap(
            nak_abs
        ))))
      error($sformatf(
            "%s: expected %s, seen ack %0d nak_valid %0d mode %0d nak_seq %0d",
            what,
            state_text(
                want
            ),
            rxstate.ack,
            rxstate.nak_valid,
            rxstate.nak_mode,
            rxstate.nak_seq
            ));
    else $display("state: %s: %s", what, state_text(want));
  endtask

  task automatic expect_released(string what, int count);
    wait_drain();
    if (released_count != count)
      error($sformatf("%s: %0d flits released, expected %0d", what, released_count, count));
  endtask

  // Link control, with a copy of the state that the model reads at once
  function automatic void drive_state(link_state_e state);
    local_state  = state;
    link.state   = state;
    link.data_ok = state == LinkRun;
  endfunction

  task automatic set_state(link_state_e state);
    drive_state(state);
    @(negedge clk);
  endtask

  task automatic pulse_clear();
    idle(int'(PeerLatency + 2));
    link.clear = 1'b1;
    drive_state(LinkFresh);
    snaps.push_back('{cycle: now() + 1, nak_valid: 1'b0, nak_mode: NakSingle, nak_abs: 0,
                    ack_abs: -1});
    @(negedge clk);
    link.clear = 1'b0;
    model_reset(now());
  endtask

  task automatic pulse_reset(int cycles);
    rst_n = 1'b0;
    drive_state(LinkFresh);
    model_reset(now() + 1);
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Output monitors
  // Released flits: one whole flit a cycle at most, in order, no later than the model allows
  function automatic void check_release(longint t);
    if (rel_out.valid) begin
      release_t head;
      longint   ideal;
      if (t == clear_cycle + 1) begin
        error("flit released in the cycle after a clear");
      end else if (release_q.size() == 0) begin
        error($sformatf(
              "flit released with nothing releasable, seen tag %0d seq %0d",
              rel_out.slots[0][31:0],
              rel_out.slots[0][63:32]
              ));
      end else begin
        head = release_q.pop_front();
        ideal = (head.ready > last_ideal + 1) ? head.ready : last_ideal + 1;
        last_ideal = ideal;
        late_shown = 1'b0;
        if (t > ideal + ReleaseSlack)
          error($sformatf(
                "%s released at %0d, due by %0d", flit_name(head.id), t, ideal + ReleaseSlack));
        if (rel_out.slots !== {flit_row1[head.id][Row1W-1:0], flit_row0[head.id]})
          error($sformatf(
                "flit differs: expected %s, seen tag %0d seq %0d session %0d, row 1 tag %0d",
                flit_name(
                    head.id
                ),
                rel_out.slots[0][31:0],
                rel_out.slots[0][63:32],
                rel_out.slots[0][95:64],
                rel_out.slots[SlotsPerRow][31:0]
                ));
        if (rel_out.seq !== wrap(flit_abs[head.id]))
          error($sformatf("%s released with seq %0d", flit_name(head.id), rel_out.seq));
        if (first_row_cycle < 0) first_row_cycle = t;
        last_row_cycle = t;
        n_rows++;
        released_count++;
      end
      release_run = (t == last_release_cycle + 1) ? release_run + 1 : 1;
      if (release_run > longest_run) longest_run = release_run;
      last_release_cycle = t;
    end else if (release_q.size() != 0 && t > clear_cycle + 1 && !late_shown) begin
      longint ideal;
      ideal = (release_q[0].ready > last_ideal + 1) ? release_q[0].ready : last_ideal + 1;
      if (t > ideal + ReleaseSlack) begin
        error(
            $sformatf(
            "%s releasable since %0d, not released", flit_name(release_q[0].id), release_q[0].ready
            ));
        late_shown = 1'b1;
      end
    end
  endfunction

  function automatic void check_peer(longint t);
    if (peer.valid) begin
      if (peer_q.size() == 0) begin
        error($sformatf("peer header seq %0d without a received flit", peer.hdr.seq));
      end else begin
        peer_t head;
        head = peer_q.pop_front();
        n_headers++;
        if (peer.hdr !== head.hdr)
          error($sformatf("peer header %h, expected %h", peer.hdr, head.hdr));
        if (t > head.cycle + PeerLatency)
          error($sformatf("peer header of the flit at %0d seen at %0d", head.cycle, t));
      end
    end
    if (peer_q.size() != 0 && t > peer_q[0].cycle + PeerLatency) begin
      error($sformatf(
            "no peer header for the flit at %0d (seq %0d)", peer_q[0].cycle, peer_q[0].hdr.seq));
      void'(peer_q.pop_front());
    end
  endfunction

  function automatic bit shows(rx_state_t state);
    if (rxstate.ack !== wrap(state.ack_abs) || rxstate.nak_valid !== state.nak_valid) return 1'b0;
    return !state.nak_valid || (rxstate.nak_mode === state.nak_mode && rxstate.nak_seq === wrap(
        state.nak_abs
    ));
  endfunction

  // rxstate must show a model state no older than StateLatency, never going back
  function automatic void check_state(longint t);
    int must;
    int found;
    int last;
    must  = snap_lo;
    found = -1;
    last  = snap_lo;
    for (int j = snap_lo; j < snaps.size(); j++) begin
      if (snaps[j].cycle <= t - StateLatency) must = j;
      if (snaps[j].cycle <= t + 1) last = j;
    end
    for (int j = must; j <= last && j < snaps.size(); j++) begin
      if (shows(snaps[j])) begin
        found = j;
        break;
      end
    end
    n_states++;
    if (found < 0) begin
      error($sformatf(
            "rxstate ack %0d nak_valid %0d mode %0d nak_seq %0d, expected %s",
            rxstate.ack,
            rxstate.nak_valid,
            rxstate.nak_mode,
            rxstate.nak_seq,
            state_text(
                snaps[last]
            )
            ));
      snap_lo = last;
    end else begin
      snap_lo = found;
    end
    if (HdrSeqW > SeqW && ((rxstate.ack >> SeqW) != 0 ||
                           (rxstate.nak_valid && (rxstate.nak_seq >> SeqW) != 0)))
      error("rxstate sequence bits above SeqW are not zero");
    while (snap_lo > 64) begin
      void'(snaps.pop_front());
      snap_lo--;
    end
  endfunction

  // Every new NAK on rxstate comes with one nak_tx pulse
  function automatic void check_nak_event(longint t);
    if (rxstate.nak_valid &&
        (!prev_nak_valid || rxstate.nak_seq != prev_nak_seq || rxstate.nak_mode != prev_nak_mode))
      nak_changes.push_back(t);
    if (evt.nak_tx) nak_pulses.push_back(t);
    prev_nak_valid = rxstate.nak_valid;
    prev_nak_mode  = rxstate.nak_mode;
    prev_nak_seq   = rxstate.nak_seq;
    while (nak_changes.size() != 0 && nak_pulses.size() != 0) begin
      longint change;
      longint pulse;
      change = nak_changes.pop_front();
      pulse  = nak_pulses.pop_front();
      n_nak_events++;
      if (change - pulse > NakMatch || pulse - change > NakMatch)
        error($sformatf("nak_tx at %0d for the NAK shown at %0d", pulse, change));
    end
    if (nak_changes.size() != 0 && nak_changes[0] < t - NakMatch) begin
      error($sformatf("NAK shown at %0d without a nak_tx pulse", nak_changes[0]));
      void'(nak_changes.pop_front());
    end
    if (nak_pulses.size() != 0 && nak_pulses[0] < t - NakMatch) begin
      error($sformatf("nak_tx at %0d without a new NAK", nak_pulses[0]));
      void'(nak_pulses.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    longint t;
    t = now();
    if (trace)
      $display(
          "trace %0d: rx %b%b seq %0d, peer %b seq %0d, release %b seq %0d, ack %0d nak %b %0d %0d, nak_tx %b",
          t,
          rx.valid,
          rx.row,
          rx.hdr.seq,
          peer.valid,
          peer.hdr.seq,
          rel_out.valid,
          rel_out.seq,
          rxstate.ack,
          rxstate.nak_valid,
          rxstate.nak_mode,
          rxstate.nak_seq,
          evt.nak_tx
      );
    if (!rst_n) begin
      if (in_reset) begin
        if (rel_out.valid) error("release valid during reset");
        if (peer.valid) error("peer.valid during reset");
        if (evt.nak_tx) error("nak_tx during reset");
        if (rxstate.nak_valid) error("nak_valid during reset");
      end
      in_reset = 1'b1;
      released_count = 0;
      last_ideal = -1000;
      peer_q.delete();
      nak_changes.delete();
      nak_pulses.delete();
      prev_nak_valid = 1'b0;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        snap_lo  = snaps.size() - 1;
        while (snap_lo > 0 && snaps[snap_lo].cycle > t) snap_lo--;
      end
      check_release(t);
      if (u_dut.release_start && $countones(
              u_dut.valid_q
          ) == 1 && u_dut.in_data && u_dut.in_dist == SeqW'(1))
        n_fill_behind++;
      check_peer(t);
      check_state(t);
      check_nak_event(t);
      if (link.clear) begin
        clear_cycle = t;
        released_count = 0;
        last_ideal = -1000;
      end
    end
  end

  // Directed tests
  task automatic test_single();
    send_range(0, 4);
    send(6);
    send(7);
    expect_state("flit 5 lost", 1, NakSingle, 5, 7);
    send(5);
    expect_state("flit 5 resent", 0, NakSingle, 0, 7);
    send_null(9);
    expect_state("flit 8 lost, NULL announces 9", 1, NakSingle, 8, 8);
    send(8);
    expect_state("flit 8 resent", 0, NakSingle, 0, 8);
    send(10);
    send(12);
    expect_state("flits 9 and 11 lost", 1, NakSingle, 9, 10);
    send(9);
    expect_state("flit 9 resent", 1, NakSingle, 11, 12);
    send(11);
    expect_state("flit 11 resent", 0, NakSingle, 0, 12);
    expect_released("single", 13);
  endtask

  task automatic test_range();
    send_range(0, 4);
    send(7);
    send(8);
    expect_state("flits 5 and 6 lost", 1, NakRange, 5, 6);
    send(6);
    expect_state("flit 6 resent first", 1, NakSingle, 5, 8);
    send(5);
    expect_state("flit 5 resent", 0, NakSingle, 0, 8);
    send(12);
    expect_state("flits 9 to 11 lost", 1, NakRange, 9, 11);
    send(9);
    expect_state("flit 9 resent", 1, NakRange, 10, 11);
    send(10);
    expect_state("flit 10 resent", 1, NakSingle, 11, 12);
    send(11);
    expect_state("flit 11 resent", 0, NakSingle, 0, 12);
    send(15);
    expect_state("flits 13 and 14 lost", 1, NakRange, 13, 14);
    send_null(17);
    expect_state("flit 16 lost behind a held flit", 1, NakRange, 13, 14);
    send(13);
    expect_state("flit 13 resent", 1, NakSingle, 14, 15);
    send(14);
    expect_state("flit 14 resent", 1, NakSingle, 16, 16);
    send(16);
    expect_state("flit 16 resent", 0, NakSingle, 0, 16);
    send_null(19);
    expect_state("tail flits 17 and 18 lost", 1, NakRange, 17, 18);
    send(17);
    expect_state("flit 17 resent", 1, NakSingle, 18, 18);
    send(18);
    expect_state("flit 18 resent", 0, NakSingle, 0, 18);
    send(21);
    send_null(23);
    expect_state("flits 19, 20 and 22 lost", 1, NakRange, 19, 20);
    send(19);
    send(20);
    expect_state("flits 19 and 20 resent", 1, NakSingle, 22, 22);
    send(22);
    expect_state("flit 22 resent", 0, NakSingle, 0, 22);
    expect_released("range", 23);
  endtask

  task automatic test_wrap();
    int space;
    space = SeqSpace;
    send_range(0, space - 2);
    send(space);
    send(space + 1);
    expect_state("last sequence start_count the wrap lost", 1, NakSingle, space - 1, space + 1);
    send(space - 1);
    expect_state("last sequence resent", 0, NakSingle, 0, space + 1);
    send_range(space + 2, 2 * space - 2);
    send(2 * space + 1);
    send(2 * space + 2);
    expect_state("both sides of the wrap lost", 1, NakRange, 2 * space - 1, 2 * space);
    send(2 * space - 1);
    expect_state("first of the pair resent", 1, NakSingle, 2 * space, 2 * space + 2);
    send(2 * space);
    expect_state("second of the pair resent", 0, NakSingle, 0, 2 * space + 2);
    send_range(2 * space + 3, 3 * space - 2);
    send_null(3 * space);
    expect_state("tail loss at the wrap", 1, NakSingle, 3 * space - 1, 3 * space - 1);
    send(3 * space - 1);
    expect_state("tail flit resent", 0, NakSingle, 0, 3 * space - 1);
    send(3 * space + 1);
    send(3 * space + 2);
    expect_state("sequence 0 lost", 1, NakSingle, 3 * space, 3 * space + 2);
    send(3 * space);
    expect_state("sequence 0 resent", 0, NakSingle, 0, 3 * space + 2);
    expect_released("wrap", 3 * space + 3);
  endtask

  task automatic test_dup();
    int start_count;
    send_range(0, 3);
    send(5);
    send(6);
    expect_state("flit 4 lost", 1, NakSingle, 4, 6);
    start_count = n_duplicate;
    send_poisoned(5);
    send_poisoned(6);
    send_poisoned(2);
    send_poisoned(0);
    expect_state("duplicates of held and released flits", 1, NakSingle, 4, 6);
    send(4);
    send_poisoned(6);
    send_poisoned(4);
    send_poisoned(5);
    expect_state("duplicates of flits being released", 0, NakSingle, 0, 6);
    send(7);
    send_poisoned(7);
    send(8);
    send_poisoned(8);
    send(10);
    send(11);
    send(12);
    send(9);
    send_poisoned(10);
    send_poisoned(11);
    send_poisoned(12);
    send_poisoned(9);
    expect_state("duplicates of a backlog", 0, NakSingle, 0, 12);
    if (n_duplicate - start_count != 13)
      error($sformatf("model counted %0d duplicates, expected 13", n_duplicate - start_count));
    expect_released("dup", 13);
  endtask

  task automatic test_ahead();
    int base;
    int start_count;
    start_count = n_dropped;
    send_range(1, Window - 1);
    expect_state("flit 0 lost, later flits reach past the buffer", 1, NakSingle, 0, Depth - 1);
    if (n_dropped - start_count != Window - Depth)
      error($sformatf("model dropped %0d, expected %0d", n_dropped - start_count, Window - Depth));
    send(0);
    expect_state("dropped flits named as a range", 1, NakRange, Depth, Window - 1);
    send_range(Depth, Window - 1);
    expect_state("dropped flits resent", 0, NakSingle, 0, Window - 1);
    expect_released("drop ahead", Window);
    base = Window;
    send(base + Depth);
    send(base + Depth - 1);
    // At depth 2 the held flit is the one right after the gap, so the NAK is SINGLE
    if (Depth > 2)
      expect_state("flit Depth ahead dropped, Depth-1 ahead held", 1, NakRange, base,
                   base + Depth - 2);
    else expect_state("flit Depth ahead dropped, Depth-1 ahead held", 1, NakSingle, base, base + 1);
    send(base);
    if (Depth > 2)
      expect_state("first missing flit resent", 1, NakRange, base + 1, base + Depth - 2);
    send_range(base + 1, base + Depth - 2);
    expect_state("only the dropped flit missing", 1, NakSingle, base + Depth, base + Depth);
    send(base + Depth);
    expect_state("dropped flit resent", 0, NakSingle, 0, base + Depth);
    expect_released("drop boundary", base + Depth + 1);
  endtask

  task automatic test_tail();
    int last;
    send_range(0, 5);
    send_null(7);
    expect_state("last flit lost", 1, NakSingle, 6, 6);
    send_null(7);
    expect_state("NULL repeated", 1, NakSingle, 6, 6);
    send(6);
    expect_state("last flit resent", 0, NakSingle, 0, 6);
    send(7);
    send_null(11);
    expect_state("three tail flits lost", 1, NakRange, 8, 10);
    send(8);
    expect_state("flit 8 resent", 1, NakRange, 9, 10);
    send(9);
    expect_state("flit 9 resent", 1, NakSingle, 10, 10);
    send(10);
    expect_state("flit 10 resent", 0, NakSingle, 0, 10);
    send(12);
    send_null(13);
    expect_state("flit 11 lost", 1, NakSingle, 11, 12);
    send_null(14);
    expect_state("flit 13 lost behind it", 1, NakSingle, 11, 12);
    send(11);
    expect_state("flit 11 resent", 1, NakSingle, 13, 13);
    send(13);
    expect_state("flit 13 resent", 0, NakSingle, 0, 13);
    send_null(14);
    expect_state("NULL with nothing lost", 0, NakSingle, 0, 13);
    last = 14 + Window - 3;
    send_null(last + 1);
    expect_state("tail longer than the buffer", 1, NakRange, 14, last);
    send_range(14, last);
    expect_state("tail resent", 0, NakSingle, 0, last);
    expect_released("tail", last + 1);
  endtask

  task automatic test_fullrate();
    int count;
    int lost;
    longint start;
    count = 4 * Depth + 64;
    start = now() + 2;
    send_range(0, count - 1);
    expect_released("full rate", count);
    $display("rate: %0d flits in order, first row %0d cycles after the first flit, last row %0d",
             count, first_row_cycle - start, last_row_cycle - start);
    if (last_row_cycle - start > 2 * count + ReleaseSlack)
      error($sformatf("release of %0d flits took %0d cycles", count, last_row_cycle - start));
    lost  = count;
    start = now() + 2;
    send_range(lost + 1, lost + Depth - 1);
    send(lost);
    send_range(lost + Depth, lost + 3 * Depth);
    expect_released("full rate after a loss", lost + 3 * Depth + 1);
    $display("rate: %0d flits with one loss released over %0d cycles", 3 * Depth + 1,
             last_row_cycle - start);
  endtask

  task automatic test_handshake();
    flit_hdr_t hdr;
    int start_count;
    start_count = n_ignored;
    set_state(LinkFresh);
    send(0);
    hdr = random_hdr(FlitNull, 0);
    hdr.link_state = LinkFresh;
    present(hdr, 0, -1);
    set_state(LinkSync);
    hdr = random_hdr(FlitData, 0);
    hdr.link_state = LinkSync;
    send_hdr(hdr, 0);
    send(0);
    set_state(LinkRun);
    send(1);
    hdr = random_hdr(FlitData, 2);
    hdr.link_state = LinkFresh;
    send_hdr(hdr, 2);
    hdr.link_state = LinkSync;
    send_hdr(hdr, 2);
    hdr.link_state = LinkRsvd;
    send_hdr(hdr, 2);
    send(2);
    expect_state("handshake", 0, NakSingle, 0, 2);
    if (n_ignored - start_count != 6)
      error($sformatf("model ignored %0d flits, expected 6", n_ignored - start_count));
    expect_released("handshake", 3);
  endtask

  task automatic test_badhdr();
    flit_hdr_t hdr;
    send(0);
    for (int ch = 5; ch <= 7; ch++) begin
      hdr = random_hdr(FlitData, 1);
      hdr.credit_ch = credit_ch_e'(ch);
      send_hdr(hdr, 1);
      hdr = random_hdr(FlitNull, 3);
      hdr.credit_ch = credit_ch_e'(ch);
      present(hdr, 3, -1);
    end
    expect_state("headers with a reserved credit channel", 0, NakSingle, 0, 0);
    send(1);
    expect_state("flit 1 with a legal header", 0, NakSingle, 0, 1);
    expect_released("reserved credit channel", 2);
  endtask

  // The only held flit s-1 is read in the cycle that row 0 of s arrives
  task automatic test_fillbehind();
    int base;
    int start_count;
    start_count = n_fill_behind;
    base = 0;
    for (int round = 0; round < 4; round++) begin
      send(base);
      send(base + 2);
      expect_state("one flit lost", 1, NakSingle, base + 1, base + 2);
      send(base + 1);
      send_range(base + 3, base + 7);
      expect_state("gap filled, next flits one cycle behind the release", 0, NakSingle, 0,
                   base + 7);
      base += 8;
    end
    expect_released("fill behind a release", base);
    $display("state: case reached %0d times", n_fill_behind - start_count);
    if (n_fill_behind == start_count) error("no flit arrived one cycle behind the last held one");
  endtask

  // A flit 200 ahead of the release point is held at depth 256, then released in order
  task automatic test_far();
    int gap;
    int far;
    gap = 10;
    far = gap + 200;
    if (Depth <= 200 || Window <= 200) begin
      error($sformatf(
            "far needs ReorderDepth and the send window above 200, not %0d and %0d", Depth, Window
            ));
      return;
    end
    send_range(0, gap - 1);
    send(far);
    expect_state("flit 200 ahead held", 1, NakRange, gap, far - 1);
    if (n_dropped != 0) error($sformatf("model dropped %0d flits", n_dropped));
    send_range(gap + 1, far - 1);
    expect_state("only the gap missing", 1, NakSingle, gap, far);
    send(gap);
    expect_state("gap filled", 0, NakSingle, 0, far);
    expect_released("far ahead", far + 1);
  endtask

  // Flits dropped ahead of the buffer are NAK'd as soon as the gap below them fills
  task automatic test_lagnak();
    int gap;
    int first_drop;
    int last;
    longint start;
    bit seen;
    int released_then;
    gap = 5;
    first_drop = gap + Depth;
    last = gap + Window - 1;
    if (Window <= Depth + 8) begin
      error($sformatf("lagnak needs a send window above ReorderDepth + 8, not %0d", Window));
      return;
    end
    send_range(0, gap - 1);
    send_range(gap + 1, last);
    expect_state("gap with a dropped range above the buffer", 1, NakSingle, gap, first_drop - 1);
    send(gap);
    start = now();
    seen = 1'b0;
    released_then = 0;
    while (!seen && now() < start + StateLatency + 2) begin
      @(negedge clk);
      if (rxstate.nak_valid && rxstate.nak_mode == NakRange && rxstate.nak_seq == wrap(
              first_drop
          ) && rxstate.ack == wrap(
              last
          )) begin
        seen = 1'b1;
        released_then = released_count;
      end
    end
    if (!seen) begin
      error($sformatf(
            "no RANGE NAK %0d..%0d within %0d cycles of the gap filling",
            first_drop,
            last,
            StateLatency + 2
            ));
    end else begin
      $display("state: RANGE NAK %0d..%0d shown %0d cycles after the gap filled, %0d flits out",
               first_drop, last, now() - start, released_then);
      if (released_then >= first_drop)
        error($sformatf("release had reached %0d before the NAK", released_then));
    end
    expect_state("dropped range", 1, NakRange, first_drop, last);
    send_range(first_drop, last);
    expect_state("dropped range resent", 0, NakSingle, 0, last);
    expect_released("dropped range", last + 1);
  endtask

  // A full buffer drains at one flit a cycle, also while new flits keep arriving
  task automatic test_backlog();
    int base;
    base = 0;
    for (int round = 0; round < 3; round++) begin
      send_range(base, base + 2);
      send_range(base + 4, base + 2 + Depth);
      wait_drain();
      longest_run = 0;
      send(base + 3);
      if (round == 2) send_range(base + 3 + Depth, base + 2 + 3 * Depth);
      else wait_drain();
      $display("rate: round %0d, %0d held flits, longest run %0d flits on consecutive cycles",
               round, Depth - 1, longest_run);
      if (longest_run < Depth)
        error($sformatf("backlog of %0d left in runs of at most %0d cycles", Depth, longest_run));
      base = (round == 2) ? base + 3 + 3 * Depth : base + 3 + Depth;
    end
    expect_released("backlog", base);
  endtask

  // Traffic with a loss, held flits and a backlog on the way out
  task automatic busy_traffic(int first, int held);
    send_range(first, first + 2);
    send_range(first + 4, first + 3 + held);
    send(first + 3);
    send_range(first + 4 + held, first + 6 + held);
    send(first + 8 + held);
  endtask

  task automatic test_clear();
    flit_hdr_t hdr;
    int held;
    int base;
    set_state(LinkRun);
    for (int round = 0; round < 4; round++) begin
      held = (round == 0) ? Depth - 1 : $urandom_range(Depth - 1, 1);
      busy_traffic(0, held);
      idle($urandom_range(2 * held, 0));
      $display("clear: round %0d with %0d releasable, %0d flits out", round, release_q.size(),
               released_count);
      pulse_clear();
      expect_state("after the clear", 0, NakSingle, 0, -1);
      hdr  = random_hdr(FlitData, held + 12);
      base = new_flit(held + 12);
      present(hdr, held + 12, base);
      present(random_hdr(FlitNull, held + 20), held + 20, -1);
      expect_state("stale flits ignored", 0, NakSingle, 0, -1);
      set_state(LinkSync);
      hdr = random_hdr(FlitNull, 0);
      hdr.link_state = LinkSync;
      present(hdr, 0, -1);
      send(0);
      set_state(LinkRun);
      send_range(1, 5);
      expect_state("new session", 0, NakSingle, 0, 5);
      expect_released("new session", 6);
      pulse_clear();
      set_state(LinkRun);
    end
  endtask

  task automatic test_reset();
    int held;
    set_state(LinkRun);
    for (int round = 0; round < 4; round++) begin
      held = $urandom_range(Depth - 1, 1);
      busy_traffic(0, held);
      idle($urandom_range(held, 0));
      $display("reset: round %0d with %0d releasable", round, release_q.size());
      pulse_reset($urandom_range(5, 1));
      drive_state(LinkSync);
      present(random_hdr(FlitData, 0), 0, flit_for(0));
      set_state(LinkRun);
      send_range(1, 4);
      expect_state("after the reset", 0, NakSingle, 0, 4);
      expect_released("after the reset", 5);
      pulse_reset(1);
      set_state(LinkRun);
    end
  endtask

  // Closed-loop traffic: the sender acts on the model's header state one round trip later
  function automatic void sender_reset();
    s_next = 0;
    s_held.delete();
    resend_q.delete();
    s_hold_seq = -1;
    s_hold_until = 0;
    s_oldest_seen = 0;
    s_progress_cycle = now();
    in_burst = 1'b0;
  endfunction

  function automatic void sender_free_below(int limit);
    int s;
    while (s_held.first(s) != 0 && s < limit) s_held.delete(s);
  endfunction

  function automatic void sender_feedback();
    while (feedback_q.size() != 0 && feedback_q[0].cycle <= now() - rtt) begin
      rx_state_t fb;
      fb = feedback_q.pop_front();
      if (!fb.nak_valid) begin
        sender_free_below(fb.ack_abs + 1);
        continue;
      end
      sender_free_below(fb.nak_abs);
      if (fb.nak_mode == NakSingle)
        for (int s = fb.nak_abs + 1; s <= fb.ack_abs; s++) if (s_held.exists(s)) s_held.delete(s);
      if (resend_q.size() == 0 && !(fb.nak_abs == s_hold_seq && now() < s_hold_until)) begin
        s_hold_seq   = fb.nak_abs;
        s_hold_until = now() + holdoff;
        if (fb.nak_mode == NakSingle) begin
          if (s_held.exists(fb.nak_abs)) resend_q.push_back(fb.nak_abs);
        end else begin
          for (int s = fb.nak_abs; s <= fb.ack_abs; s++)
          if (s_held.exists(s)) resend_q.push_back(s);
        end
      end
    end
    begin
      int oldest;
      if (s_held.first(oldest) == 0) oldest = s_next;
      if (oldest != s_oldest_seen) begin
        s_oldest_seen = oldest;
        s_progress_cycle = now();
      end else if (s_held.size() != 0 && resend_q.size() == 0 &&
                   now() - s_progress_cycle > replay_timeout) begin
        foreach (s_held[s]) resend_q.push_back(s);
        s_progress_cycle = now();
      end
    end
  endfunction

  // Lost flits take their slot on the wire but never reach the unit
  task automatic channel_send(int abs_seq, bit is_null);
    bit lose;
    lose = in_burst ? chance(burst_pct) : chance_pm(loss_pm);
    in_burst = lose;
    if (lose) begin
      idle(2);
    end else if (is_null) begin
      send_null(abs_seq);
    end else begin
      send(abs_seq);
    end
  endtask

  task automatic random_clear();
    pulse_clear();
    sender_reset();
    repeat ($urandom_range(2, 0)) present(random_hdr(FlitData, $urandom_range(Window, 0)), 0, -1);
    set_state(LinkSync);
    idle($urandom_range(3, 0));
  endtask

  task automatic random_reset();
    idle($urandom_range(3, 0));
    pulse_reset($urandom_range(4, 1));
    sender_reset();
    drive_state(LinkSync);
  endtask

  task automatic test_random(int flits);
    int oldest;
    int s;
    longint guard;
    set_state(LinkRun);
    sender_reset();
    new_left = flits;
    guard = now() + 60 * flits + 20 * rtt + 20000;
    $display("random: %0d flits, loss %0d/1000, burst %0d%%, rtt %0d, depth %0d, window %0d",
             flits, loss_pm, burst_pct, rtt, Depth, Window);
    while (1) begin
      sender_feedback();
      if (new_left == 0 && s_held.size() == 0 && m_exp == s_next) break;
      if (now() > guard) begin
        error($sformatf(
              "traffic did not complete: %0d new flits left, %0d held", new_left, s_held.size()));
        break;
      end
      if (chance_pm(clear_pm)) begin
        random_clear();
        continue;
      end
      if (chance_pm(reset_pm)) begin
        random_reset();
        continue;
      end
      if (local_state == LinkSync && (s_next != 0 || m_exp != 0)) set_state(LinkRun);
      while (resend_q.size() != 0 && !s_held.exists(resend_q[0])) void'(resend_q.pop_front());
      if (s_held.first(oldest) == 0) oldest = s_next;
      if (resend_q.size() != 0) begin
        channel_send(resend_q.pop_front(), 1'b0);
      end else if (new_left != 0 && s_next - oldest < Window - 1 && !chance(idle_pct)) begin
        s = s_next;
        s_next++;
        s_held[s] = 1;
        new_left--;
        channel_send(s, 1'b0);
      end else if (s_next > 0 && chance_pm(dup_pm)) begin
        s = $urandom_range(s_next - 1, (s_next > Window - 1) ? s_next - Window + 1 : 0);
        channel_send(s, 1'b0);
      end else if (chance(null_pct)) begin
        channel_send(s_next, 1'b1);
      end else begin
        idle($urandom_range(3, 1));
      end
      if (chance(idle_pct)) idle($urandom_range(4, 1));
      if (n_rows >= next_report) begin
        $display("random: %0d flits checked at cycle %0d", n_rows, now());
        next_report += 1000;
      end
    end
    $display("random: done at cycle %0d, session %0d, %0d flits released in the last session",
             now(), session, m_exp);
    wait_drain();
  endtask

  function automatic void random_settings(int loss, int burst, int dup, int nulls, int idles,
                                          int clears, int resets);
    rtt = (Depth > 16) ? longint'($urandom_range(220, 40)) : longint'($urandom_range(40, 8));
    loss_pm = loss;
    burst_pct = burst;
    dup_pm = dup;
    null_pct = nulls;
    idle_pct = idles;
    clear_pm = clears;
    reset_pm = resets;
    void'($value$plusargs("rtt=%d", rtt));
    void'($value$plusargs("loss=%d", loss_pm));
    void'($value$plusargs("burst=%d", burst_pct));
    void'($value$plusargs("dup=%d", dup_pm));
    holdoff = rtt + 32;
    replay_timeout = 3 * rtt + 64;
  endfunction

  initial begin
    int flits;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", flits)) flits = (Depth > 16) ? 4000 : 1500;
    trace = $test$plusargs("trace");
    process::self().srandom(seed);
    $display("test %s seed %0d SeqW %0d ReorderDepth %0d", test_name, seed, SeqW, ReorderDepth);

    // Reset with every input idle
    rx.valid = 1'b0;
    rx.row = 1'b0;
    rx.hdr = '0;
    rx.slots = '0;
    link.clear = 1'b0;
    link.open = 1'b1;
    link.data_ok = 1'b1;
    link.full_resend = 1'b0;
    link.state = LinkRun;
    link.resp_weight = RespWeightReset;
    link.nak_holdoff = NakHoldoffReset;
    link.replay_timeout = ReplayTimeoutReset;
    rst_n = 1'b0;
    last_model = model_state();
    snaps.push_back('{cycle: 0, nak_valid: 1'b0, nak_mode: NakSingle, nak_abs: 0, ack_abs: -1
                    });
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "single": test_single();
      "range": test_range();
      "wrap": test_wrap();
      "dup": test_dup();
      "ahead": test_ahead();
      "tail": test_tail();
      "fullrate": test_fullrate();
      "handshake": test_handshake();
      "badhdr": test_badhdr();
      "fillbehind": test_fillbehind();
      "far": test_far();
      "lagnak": test_lagnak();
      "backlog": test_backlog();
      "clear": test_clear();
      "reset": test_reset();
      "random": begin
        random_settings(10, 30, 20, 40, 20, 0, 0);
        test_random(flits);
      end
      "storm": begin
        random_settings(100, 50, 50, 40, 10, 0, 0);
        test_random(flits);
      end
      "backtoback": begin
        random_settings(20, 40, 10, 0, 0, 0, 0);
        test_random(flits);
      end
      "chaos": begin
        random_settings(40, 40, 30, 40, 20, 2, 1);
        test_random(flits);
      end
      default: error($sformatf("unknown test %s", test_name));
    endcase
    idle(int'(PeerLatency + StateLatency + 4));

    $display(
        "model: %0d held or cut through, %0d duplicates, %0d dropped ahead, %0d NULL, %0d ignored",
        n_accepted, n_duplicate, n_dropped, n_null, n_ignored);
    $display("checked: %0d flits, %0d headers, %0d rxstate cycles, %0d NAK events, %0d hand values",
             n_rows, n_headers, n_states, n_nak_events, n_expects);
    $display("model: %0d NAKs started, %0d sends waited for the release point", n_nak_model,
             n_waits);
    if (release_q.size() != 0) error($sformatf("%0d flits never released", release_q.size()));
    if (n_rows == 0 || n_headers == 0) error("nothing was checked");
    if (errors == 0) begin
      $display("PASS %s seed %0d", test_name, seed);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
