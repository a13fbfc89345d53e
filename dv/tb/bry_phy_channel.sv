// PHY and channel model, one direction

module bry_phy_channel #(
    parameter string Name = "channel",
    parameter int MaxDelay = 1024
) (
    input  logic          clk,
    input  logic          train_req,
    output logic          train_done,
    input  logic          tx_valid,
    input  logic          tx_sos,
    input  logic [1023:0] tx_data,
    output logic          rx_valid,
    output logic          rx_sos,
    output logic [1023:0] rx_data,
    input  logic          rx_rst_n,
    input  logic          rx_train_req,
    input  logic          rx_tx_valid,
    output logic          hdr_valid,
    output logic [  47:0] hdr,
    input  logic          rev_hdr_valid,
    input  logic [  47:0] rev_hdr,
    input  logic          rev_sos
);

  localparam int SeqSpace = 1024;
  localparam logic [1:0] StateSync = 2'd1;
  localparam logic [1:0] StateRun = 2'd2;

  typedef struct {
    int byte_index;
    logic [7:0] mask;
  } flip_t;

  typedef struct {
    int seq;
    longint sent;
  } sent_t;

  typedef struct {
    int seq;
    int flit_type;
    bit resend_only;
    bit drop;
    int count;
    int run;
  } loss_rule_t;

  typedef struct {
    int seq;
    longint lost;
    longint recovered;
  } recovery_t;

  typedef struct {
    int nak_seq;
    bit range;
    int ack;
    longint seen;
  } nak_t;

  localparam int AnySeq = -1;
  localparam int AnyType = -1;
  localparam int TypeNull = 0;
  localparam int TypeData = 1;
  localparam int Window = 256;

  // Settings
  // With 87 cycles each way rd_stream measures an ack loop of 191 cycles (the far instance
  // turns a flit into an ack in 17). The flit period makes 191 the nearest to the modeled 192.
  int delay = 87;
  int train_delay_min = 20;
  int train_delay_max = 60;
  bit train_hold = 0;
  int flit_err = 0;
  int byte_err = 0;
  bit quiet = 0;

  // Hooks for directed tests
  int spoil_seq[$];
  int spoil_next = 0;
  int drop_next = 0;
  loss_rule_t rules[$];
  int tail_loss = 0;
  int spoil_ack = -1;
  int ack_spoiled = -1;
  int ack_after_spoil = -1;
  int tail_nulls = 8;
  bit tail_drop = 0;

  // Drop every SYNC flit, and every RUN NULL flit up to the first DATA flit, so that the far
  // receiver sees the first RUN flit of the session, DATA 0, right after the FRESH flits
  bit skip_sync = 0;
  longint skipped_sync = 0;
  longint skipped_null = 0;

  // Spoil the new DATA flit sent directly before the next resend. The flit has passed the
  // ingress by then, so it is spoiled in the delay line.
  int spoil_before_resend = 0;
  int spoiled_before_resend = -1;
  bit last_new_valid = 0;
  int last_new_seq = 0;
  int last_new_ptr = 0;
  longint last_new_cycle = 0;

  // Resend checks on the wire. A resend may trail the header that freed its flit by the two
  // instances' pipelines, which the margin covers.
  bit check_order = 0;
  bit check_skip = 0;
  bit check_timeout = 0;
  int resend_margin = 40;
  int order_errors = 0;
  longint resends = 0;
  longint overtaken = 0;
  int window_max = 0;
  int replay_timeout = 1024;
  longint last_progress = 0;
  longint full_starts = 0;
  longint full_gap_min = -1;
  int run_count = 0;
  bit in_run = 0;
  longint run_start = 0;

  // Resend runs against the resend rules. A run is the resends between two NULL or new DATA
  // flits, or a resend that does not continue the one before. A NAK run answers a NAK seen at
  // most resend_margin cycles earlier whose holdoff has run out, and walks that NAK's range in
  // order. A full resend is due after a replay timeout or a retrain, once the full-resend holdoff
  // has run out, and walks every held flit from the oldest. A run passes over or stops short of
  // a held flit only once a header has freed it. A run that stops short is checked RunEndDelay
  // cycles later, because the retrain or link drop that may have ended it shows on the wire only
  // after the last resent flit.
  localparam int RunNak = 1;
  localparam int RunFull = 2;
  localparam int RunEither = 3;
  localparam int RunEndDelay = 64;
  localparam int HoldoffSlack = 4;

  typedef struct {
    int nak_seq;
    int last_seq;
    longint seen;
  } nak_note_t;

  typedef struct {
    int kind;
    int first_seq;
    int from_seq;
    int to_seq;
    longint began;
    longint stopped;
  } end_check_t;

  bit check_runs = 0;
  int nak_holdoff = 256;
  bit run_open = 0;
  int run_kind = 0;
  int run_first = 0;
  int run_last = 0;
  int run_end = 0;
  int run_nak_seq = 0;
  int run_nak_end = 0;
  int run_nak_due = 0;
  int run_length = 0;
  longint run_began = 0;
  bit run_overtaken = 0;
  bit run_overtaken_held = 0;
  bit run_flagged = 0;
  bit retrain_open = 0;
  bit retrain_reported = 0;
  bit listening = 1;
  longint retrain_at = -1;
  longint full_began = -1;
  int nak_acted = -1;
  longint nak_acted_at = -1;
  nak_note_t nak_notes[$];
  end_check_t end_checks[$];
  longint runs_nak = 0;
  longint runs_full = 0;
  longint runs_either = 0;
  longint full_flits = 0;
  longint full_complete = 0;
  longint end_overtakes = 0;
  longint end_overtakes_held = 0;
  longint end_cancels = 0;
  longint end_cancel_gap = 0;
  longint retrains_held_off = 0;
  longint progress_times[$];

  // A flit may go again only for a NAK that arrived after its last resend could have reached the
  // far side and come back (both delays and the far turn), or in a full resend that was due.
  localparam int FarTurn = 17;
  bit check_repeats = 0;
  int reverse_delay = 87;
  longint repeats = 0;
  longint repeats_named = 0;
  longint repeats_full = 0;
  longint repeats_wasted = 0;
  longint named_at[SeqSpace];
  longint trained_at = -1;

  // Loss recovery and header records
  recovery_t recoveries[$];
  nak_t naks[$];
  int watch_seq = -1;
  longint watch_loop = -1;
  int capture_seq = -1;
  longint capture_cycle = -1;
  logic [127:0] captured_slots[$];

  // Statistics
  longint cycle = 0;
  longint flits = 0;
  longint data_flits = 0;
  longint spoiled = 0;
  longint dropped = 0;
  longint byte_errors = 0;
  longint burst_errors = 0;
  longint loop_count = 0;
  longint loop_sum = 0;
  longint loop_min = 0;
  longint loop_max = 0;

  // Receiver state and expected counters
  localparam int QuietCycles = 1024;
  localparam int RxOff = 0;
  localparam int RxTrain = 1;
  localparam int RxAlign = 2;
  localparam int RxUp = 3;

  bit flit_bad = 0;
  int flit_fixed = 0;
  logic rx_first = 1'b0;
  logic rx_bad = 1'b0;
  int rx_fixed = 0;
  int rx_state = RxOff;
  longint quiet_end = 0;
  bit open_flit = 0;
  bit open_aligned = 0;
  bit open_bad = 0;
  int open_fixed = 0;
  longint open_cycle = 0;
  int open_state = RxOff;
  bit count_trace = 0;

  // Counts since the receiver's last reset, which clears its counters
  longint counted_bad = 0;
  longint counted_fixed = 0;

  // Totals over the run, for the report
  longint arrived_bad = 0;
  longint arrived_fixed = 0;
  longint unaligned_bad = 0;
  longint unaligned_fixed = 0;
  longint cut_flits = 0;
  longint unaligned_first = -1;
  longint unaligned_last = -1;

  // Flit dump for the FEC and CRC check
  int dump_fd = 0;
  int dump_limit = 0;
  int dumped = 0;
  logic [7:0] sent_bytes[256];
  logic [7:0] wire_bytes[256];

  task automatic open_dump(string file, int limit);
    dump_fd = $fopen(file, "w");
    dump_limit = limit;
  endtask

  task automatic close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endtask

  // Line per flit: class (0 clean, 1 correctable, 2 spoiled), bytes as sent, bytes on the wire
  function automatic void dump_half(logic [1023:0] sent, logic [1023:0] corrupted, bit which_half);
    string text;
    for (int b = 0; b < 128; b++) begin
      sent_bytes[128*which_half+b] = sent[wire_bit(b)+:8];
      wire_bytes[128*which_half+b] = corrupted[wire_bit(b)+:8];
    end
    if (!which_half || dump_fd == 0 || dumped >= dump_limit) return;
    text = $sformatf("F %0d ", flit_bad ? 2 : flit_fixed != 0 ? 1 : 0);
    for (int i = 0; i < 256; i++) text = {text, $sformatf("%02h", sent_bytes[i])};
    text = {text, " "};
    for (int i = 0; i < 256; i++) text = {text, $sformatf("%02h", wire_bytes[i])};
    $fdisplay(dump_fd, "%s", text);
    dumped++;
  endfunction

  // Delay line
  logic line_valid[MaxDelay];
  logic line_sos[MaxDelay];
  logic [1023:0] line_data[MaxDelay];
  logic line_header[MaxDelay];
  logic [47:0] line_hdr[MaxDelay];
  bit line_first[MaxDelay];
  bit line_bad[MaxDelay];
  int line_fixed[MaxDelay];
  int write_ptr = 0;

  // Ingress alignment and the errors of the current flit
  bit aligned = 0;
  bit half = 0;
  bit flit_spoiled = 0;
  bit flit_dropped = 0;
  flip_t flips[$];
  sent_t sent[$];
  int next_seq = 0;

  // Sequence history of the current session
  bit seq_sent[SeqSpace];
  longint first_sent[SeqSpace];
  longint freed_at[SeqSpace];
  bit nak_asked[SeqSpace];
  longint resent_at[SeqSpace];
  bit lost_pending[SeqSpace];
  longint lost_cycle[SeqSpace];
  int oldest = 0;
  bit session_live = 0;
  bit handshake_seen = 0;
  bit flit_data = 0;
  int flit_seq = 0;
  bit capturing = 0;
  logic [7:0] flit_bytes[256];

  // Last DATA flit in the delay line, for tail loss
  bit tail_valid = 0;
  bit tail_lost = 0;
  int tail_seq = 0;
  int tail_ptr[2];
  longint tail_cycle = 0;
  int nulls_since_data = 0;

  // Training
  logic train_req_q = 1'b0;
  int train_count = 0;

  initial begin
    train_done = 1'b0;
    rx_valid = 1'b0;
    rx_sos = 1'b0;
    rx_data = '0;
    hdr_valid = 1'b0;
    hdr = '0;
    if ($test$plusargs("CHECK_RUNS")) check_runs = 1;
    for (int i = 0; i < MaxDelay; i++) begin
      line_valid[i] = 1'b0;
      line_sos[i] = 1'b0;
      line_data[i] = '0;
      line_header[i] = 1'b0;
      line_hdr[i] = '0;
      line_first[i] = 0;
      line_bad[i] = 0;
      line_fixed[i] = 0;
    end
  end

  function automatic int wire_bit(int half_byte);
    return 128 * (half_byte % 8) + 8 * (half_byte / 8);
  endfunction

  // Two bytes of one codeword are beyond the FEC; the CRC catches the flit.
  function automatic void add_spoil();
    int codeword;
    int first;
    int second;
    codeword = $urandom_range(2);
    first = $urandom_range(84);
    do second = $urandom_range(84); while (second == first);
    flips.push_back('{codeword + 3 * first, 8'($urandom_range(255, 1))});
    flips.push_back('{codeword + 3 * second, 8'($urandom_range(255, 1))});
  endfunction

  // One byte, or three bytes of one lane, which fall in three codewords
  function automatic void add_byte_error();
    int index;
    if ($urandom_range(3) == 0) begin
      index = $urandom_range(239);
      for (int k = 0; k < 3; k++) flips.push_back('{index + 8 * k, 8'($urandom_range(255, 1))});
      burst_errors++;
    end else begin
      flips.push_back('{$urandom_range(255), 8'($urandom_range(255, 1))});
    end
    byte_errors++;
  endfunction

  function automatic logic [1023:0] apply_flips(logic [1023:0] data, bit which_half);
    foreach (flips[i]) begin
      if (flips[i].byte_index / 128 == int'(which_half)) begin
        data[wire_bit(flips[i].byte_index%128)+:8] ^= flips[i].mask;
      end
    end
    return data;
  endfunction

  function automatic logic [47:0] parse_header(logic [1023:0] data);
    logic [47:0] value;
    for (int k = 0; k < 6; k++) value[8*k+:8] = data[wire_bit(k)+:8];
    return value;
  endfunction

  // Forged headers for the protocol error tests
  //
  // Once armed, the next RUN flit that is neither spoiled nor dropped takes forge_value in the
  // header bits under forge_mask. Its CRC and RS parity are changed to match, so the far side
  // takes it as a good flit. Both codes are linear, so the change is the code of the header
  // difference alone: the CRC of the difference xor the CRC of zeros, then the RS parity of the
  // whole difference, CRC bytes included.
  localparam int FlitBytes = 256;
  localparam int HalfBytes = 128;
  localparam int HeaderBytes = 6;
  localparam int CrcOffset = 246;
  localparam int Codewords = 3;
  localparam logic [7:0] GfReduce = 8'h1D;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;

  // Generator x^2 + 3x + 2, from the roots alpha^0 and alpha^1
  localparam logic [7:0] RsG1 = 8'd3;
  localparam logic [7:0] RsG0 = 8'd2;

  bit forge_armed = 0;
  logic [47:0] forge_mask = '0;
  logic [47:0] forge_value = '0;
  logic [47:0] forged_header = '0;
  logic [47:0] forged_original = '0;
  longint forged_at = -1;
  bit forge_active = 0;
  logic [7:0] forge_delta[FlitBytes];

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= a;
      a = a[7] ? ((a << 1) ^ GfReduce) : (a << 1);
    end
    return product;
  endfunction

  // CRC-32 of the first count bytes of the delta
  function automatic logic [31:0] delta_crc(int count, bit zeros);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= zeros ? 32'd0 : 32'(forge_delta[i]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // Fill the CRC and parity bytes of the delta from its header bytes
  function automatic void seal_delta();
    logic [31:0] crc;
    logic [7:0] feedback;
    logic [7:0] high;
    logic [7:0] low;
    int length;
    crc = delta_crc(CrcOffset, 0) ^ delta_crc(CrcOffset, 1);
    for (int k = 0; k < 4; k++) forge_delta[CrcOffset+k] = crc[8*k+:8];
    for (int c = 0; c < Codewords; c++) begin
      length = (FlitBytes - c + Codewords - 1) / Codewords;
      high = '0;
      low = '0;
      for (int k = 0; k < length - 2; k++) begin
        feedback = forge_delta[c+Codewords*k] ^ high;
        high = low ^ gf_mul(feedback, RsG1);
        low = gf_mul(feedback, RsG0);
      end
      forge_delta[c+Codewords*(length-2)] = high;
      forge_delta[c+Codewords*(length-1)] = low;
    end
  endfunction

  // Replace the armed fields of this header and prepare the delta of its flit
  function automatic void forge_header(inout logic [47:0] header);
    logic [47:0] changed;
    changed = (header & ~forge_mask) | (forge_value & forge_mask);
    for (int i = 0; i < FlitBytes; i++) forge_delta[i] = '0;
    for (int k = 0; k < HeaderBytes; k++) forge_delta[k] = header[8*k+:8] ^ changed[8*k+:8];
    seal_delta();
    forged_original = header;
    forged_header = changed;
    forged_at = cycle;
    forge_armed = 0;
    forge_active = 1;
    header = changed;
    $display("%0d %s: forged header %012h in place of %012h", cycle, Name, changed,
             forged_original);
  endfunction

  function automatic logic [1023:0] forge_half(logic [1023:0] data, bit which_half);
    if (!forge_active) return data;
    for (int b = 0; b < HalfBytes; b++) begin
      data[wire_bit(b)+:8] ^= forge_delta[HalfBytes*which_half+b];
    end
    return data;
  endfunction

  // Ack loop: a sequenced flit is covered by ack, or by everything below nak_seq
  function automatic void observe_ack(logic [47:0] header);
    int covered;
    longint loop;
    if (header[2:1] != StateRun) return;
    covered = header[23] ? (int'(header[34:25]) + SeqSpace - 1) % SeqSpace : int'(header[22:13]);
    while (sent.size() != 0 && ((covered - sent[0].seq + SeqSpace) % SeqSpace) < SeqSpace / 2) begin
      loop = cycle - sent[0].sent;
      if (sent[0].seq == watch_seq) begin
        watch_loop = loop;
        watch_seq  = -1;
      end
      if (loop_count == 0 || loop < loop_min) loop_min = loop;
      if (loop > loop_max) loop_max = loop;
      loop_sum += loop;
      loop_count++;
      void'(sent.pop_front());
    end
  endfunction

  task automatic report();
    string span;
    span = "";
    if (unaligned_first >= 0) begin
      span = $sformatf(" (cycles %0d to %0d)", unaligned_first, unaligned_last);
    end
    $display("%s: flits %0d, DATA %0d, spoiled %0d, dropped %0d, byte errors %0d (%0d lane bursts)",
             Name, flits, data_flits, spoiled, dropped, byte_errors, burst_errors);
    $display(
        "%s: at the receiver %0d bad flits (%0d of them cut short) and %0d bytes to correct, of which %0d bad and %0d bytes came before it was aligned%s",
        Name, arrived_bad, cut_flits, arrived_fixed, unaligned_bad, unaligned_fixed, span);
    $display("%s: expected CNT_BAD_FLIT %0d, CNT_CORRECTED %0d since the receiver's reset", Name,
             counted_bad, counted_fixed);
    if (loop_count != 0) begin
      $display(
          "MEASURE %s: ack loop over %0d flits: min %0d, mean %0.1f, max %0d cycles (one-way delay %0d)",
          Name, loop_count, loop_min, real'(loop_sum) / real'(loop_count), loop_max, delay);
    end
    if (resends != 0 || recoveries.size() != 0 || check_order) begin
      $display(
          "%s: resent %0d, window peak %0d, resend checks %s with %0d errors, %0d frees overtook a resend",
          Name, resends, window_max, check_order ? "on" : "off", order_errors, overtaken);
      $display("%s: %0d full resends, the earliest %0d cycles after the last ack progress", Name,
               full_starts, full_gap_min);
    end
    if (check_repeats) begin
      $display(
          "%s: %0d resends of a flit already resent: %0d for a NAK after its last resend, %0d in a due full resend, %0d wasted",
          Name, repeats, repeats_named, repeats_full, repeats_wasted);
    end
    if (check_runs) begin
      $display(
          "%s: resend runs checked: %0d NAK, %0d full (%0d flits, %0d to their end), %0d either; %0d stopped short of their end by an ack past it, %0d of them with flits held beyond it",
          Name, runs_nak, runs_full, full_flits, full_complete, runs_either, end_overtakes,
          end_overtakes_held);
      $display(
          "%s: %0d end checks cancelled by a retrain or link drop, the latest %0d cycles after its run stopped; %0d retrains inside the full-resend holdoff",
          Name, end_cancels, end_cancel_gap, retrains_held_off);
    end
  endtask

  function automatic void clear_loop();
    loop_count = 0;
    loop_sum   = 0;
    loop_min   = 0;
    loop_max   = 0;
  endfunction

  // Lose the next transmission of a DATA sequence number
  function automatic void lose_seq(int seq, bit drop = 0);
    rules.push_back('{seq, TypeData, 0, drop, 1, 1});
  endfunction

  // Lose the next count resends of a sequence number, or of any one
  function automatic void lose_resend(int seq, int count, bit drop = 0);
    rules.push_back('{seq, TypeData, 1, drop, count, 1});
  endfunction

  // Lose the next count flits of one type
  function automatic void lose_type(int flit_type, int count, bit drop = 0);
    rules.push_back('{AnySeq, flit_type, 0, drop, count, 1});
  endfunction

  // Spoil count consecutive flits, starting with a DATA sequence number
  function automatic void spoil_run(int seq, int count);
    rules.push_back('{seq, TypeData, 0, 0, 1, count});
  endfunction

  function automatic longint recovery_of(int seq);
    foreach (recoveries[i]) begin
      if (recoveries[i].seq == seq && recoveries[i].recovered >= 0) begin
        return recoveries[i].recovered - recoveries[i].lost;
      end
    end
    return -1;
  endfunction

  function automatic longint lost_at(int seq);
    foreach (recoveries[i]) if (recoveries[i].seq == seq) return recoveries[i].lost;
    return -1;
  endfunction

  function automatic longint recovered_at(int seq);
    foreach (recoveries[i]) if (recoveries[i].seq == seq) return recoveries[i].recovered;
    return -1;
  endfunction

  function automatic int pending_losses();
    int count;
    count = 0;
    foreach (recoveries[i]) if (recoveries[i].recovered < 0) count++;
    return count;
  endfunction

  function automatic void order_error(string message);
    order_errors++;
    if (order_errors <= 20) $display("ERROR %0d %s: %s", cycle, Name, message);
  endfunction

  function automatic int seq_distance(int from, int to);
    return (to - from + SeqSpace) % SeqSpace;
  endfunction

  // Forget the sequence history when the session restarts
  function automatic void new_session();
    for (int i = 0; i < SeqSpace; i++) begin
      seq_sent[i] = 0;
      nak_asked[i] = 0;
      lost_pending[i] = 0;
      freed_at[i] = -1;
    end
    oldest = 0;
    in_run = 0;
    tail_valid = 0;
    nulls_since_data = 0;
    run_open = 0;
    cancel_end_checks();
    nak_notes.delete();
    retrain_open = 0;
    full_began = -1;
    nak_acted = -1;
  endfunction

  // Mark one held flit as freed, and count it when it overtakes a running resend
  function automatic void free_seq(int seq);
    if (!seq_sent[seq] || freed_at[seq] >= 0) return;
    freed_at[seq] = cycle;
    if (in_run && first_sent[seq] < run_start && resent_at[seq] < run_start) overtaken++;
  endfunction

  // Frees and resend requests of one header received by the transmitter
  function automatic void observe_frees(logic [47:0] header);
    int covered;
    int nak_seq;
    int ack;
    int outstanding;
    outstanding = seq_distance(oldest, next_seq);
    ack = int'(header[22:13]);
    nak_seq = int'(header[34:25]);
    covered = header[23] ? (nak_seq + SeqSpace - 1) % SeqSpace : ack;

    // Cumulative part
    if (seq_distance(oldest, (covered + 1) % SeqSpace) <= outstanding) begin
      if (oldest != (covered + 1) % SeqSpace || outstanding == 0) begin
        last_progress = cycle;
        note_progress();
      end
      while (oldest != (covered + 1) % SeqSpace) begin
        free_seq(oldest);
        oldest = (oldest + 1) % SeqSpace;
      end
      note_end_overtake();
    end else if (seq_distance((covered + 1) % SeqSpace, oldest) >= SeqSpace / 2) begin
      order_error($sformatf(
                  "ack covers %0d, beyond the last sequence sent %0d",
                  covered,
                  (next_seq + SeqSpace - 1) % SeqSpace
                  ));
    end
    if (!header[23]) return;

    // NAK ranges, and the run that a SINGLE NAK acknowledges
    outstanding = seq_distance(oldest, next_seq);
    if (seq_distance(
            oldest, nak_seq
        ) >= outstanding || seq_distance(
            nak_seq, ack
        ) >= outstanding) begin
      order_error($sformatf(
                  "NAK %0d %s ack %0d outside the held span %0d to %0d",
                  nak_seq,
                  header[24] ? "RANGE" : "SINGLE",
                  ack,
                  oldest,
                  next_seq
                  ));
      return;
    end
    if (naks.size() == 0 || naks[$].nak_seq != nak_seq || naks[$].range != header[24] ||
        naks[$].ack != ack) begin
      naks.push_back('{nak_seq, header[24], ack, cycle});
    end
    note_nak(nak_seq, header[24] ? ack : nak_seq);
    if (header[24]) begin
      for (int s = nak_seq; s != (ack + 1) % SeqSpace; s = (s + 1) % SeqSpace) begin
        nak_asked[s] = 1;
        named_at[s]  = cycle;
      end
    end else begin
      nak_asked[nak_seq] = 1;
      named_at[nak_seq]  = cycle;
      for (
          int s = (nak_seq + 1) % SeqSpace; s != (ack + 1) % SeqSpace; s = (s + 1) % SeqSpace
      ) begin
        free_seq(s);
      end
    end
  endfunction

  // Keep the ack progress that the transmitter can have seen, some cycles behind the wire
  function automatic void note_progress();
    while (progress_times.size() > 1 && progress_times[1] <= cycle - resend_margin) begin
      void'(progress_times.pop_front());
    end
    if (progress_times.size() == 0 || progress_times[$] != cycle) progress_times.push_back(cycle);
  endfunction

  function automatic longint settled_progress();
    while (progress_times.size() > 1 && progress_times[1] <= cycle - resend_margin) begin
      void'(progress_times.pop_front());
    end
    if (progress_times.size() == 0) return last_progress;
    return progress_times[0];
  endfunction

  // Note a NAK header for the runs that may answer it
  function automatic void note_nak(int nak_seq, int last);
    nak_notes.push_back('{nak_seq, last, cycle});
    prune_naks();
  endfunction

  function automatic void prune_naks();
    while (nak_notes.size() != 0 && nak_notes[0].seen < cycle - resend_margin) begin
      void'(nak_notes.pop_front());
    end
  endfunction

  // Give the distance from the first flit of the open run to its range end
  function automatic int run_span();
    return seq_distance(run_first, run_kind == RunNak ? run_nak_end : run_end);
  endfunction

  // Note an ack that passes the end of the open run before the run has reached it
  function automatic void note_end_overtake();
    int reach;
    int done;
    if (!run_open || run_overtaken) return;
    reach = seq_distance(run_first, oldest);
    done  = seq_distance(run_first, run_last);
    if (reach > run_span() && reach < SeqSpace / 2 && done < run_span()) begin
      run_overtaken = 1;
      run_overtaken_held = oldest != next_seq;
    end
  endfunction

  // Drop the end checks of runs that a retrain or a link drop has ended
  function automatic void cancel_end_checks();
    foreach (end_checks[i]) begin
      end_cancels++;
      if (cycle - end_checks[i].stopped > end_cancel_gap) begin
        end_cancel_gap = cycle - end_checks[i].stopped;
      end
    end
    end_checks.delete();
  endfunction

  // A retrain replaces a running resend. It owes a full resend unless the full-resend holdoff
  // still runs, in which case no resend is owed. The transmitter's own receiver takes no header
  // from the retrain start until it aligns on the first start of stream after training.
  function automatic void retrain_started();
    trained_at = cycle;
    run_open = 0;
    listening = 0;
    retrain_reported = 0;
    cancel_end_checks();
    if (!session_live) return;
    if (full_began >= 0 && cycle - full_began < nak_holdoff - HoldoffSlack) begin
      retrains_held_off++;
      return;
    end
    retrain_open = 1;
    retrain_at   = cycle;
    full_began   = cycle;
  endfunction

  // A held flit that was sent before the run and never freed must not be passed over
  function automatic bit held_unfreed(int seq, longint began, longint by);
    return seq_sent[seq] && first_sent[seq] < began && !(freed_at[seq] >= 0 && freed_at[seq] <= by);
  endfunction

  // Find the oldest held flit before seq that no header has freed, or seq when there is none
  function automatic int held_before(int seq);
    if (seq_distance(oldest, seq) > seq_distance(oldest, next_seq)) return seq;
    for (int s = oldest; s != seq; s = (s + 1) % SeqSpace) begin
      if (held_unfreed(s, cycle, cycle)) return s;
    end
    return seq;
  endfunction

  function automatic string run_name(int kind);
    if (kind == RunNak) return "NAK run";
    if (kind == RunFull) return "full resend";
    return "NAK run or full resend";
  endfunction

  // Check that a run that stopped short left only flits that a header had freed
  function automatic void check_end(end_check_t check);
    for (int s = check.from_seq;; s = (s + 1) % SeqSpace) begin
      if (held_unfreed(s, check.began, check.stopped)) begin
        order_error($sformatf(
                    "%s from %0d begun at %0d stopped in cycle %0d short of its end %0d, before held flit %0d, which no header had freed",
                    run_name(
                        check.kind
                    ),
                    check.first_seq,
                    check.began,
                    check.stopped,
                    check.to_seq,
                    s
                    ));
        break;
      end
      if (s == check.to_seq) break;
    end
  endfunction

  // Run the end checks that are due, and drop them when the transmitter stops
  function automatic void watch_end_checks();
    if (!tx_valid) cancel_end_checks();
    while (end_checks.size() != 0 && cycle - end_checks[0].stopped >= RunEndDelay) begin
      check_end(end_checks.pop_front());
    end
  endfunction

  // Close the open run at a NULL flit, a new DATA flit or the start of another run
  function automatic void run_break();
    int due;
    end_check_t check;
    if (!run_open) return;
    run_open = 0;
    if (run_overtaken && seq_distance(run_first, run_last) < run_span()) begin
      end_overtakes++;
      if (run_overtaken_held) end_overtakes_held++;
    end
    if (run_kind == RunFull) begin
      full_flits += run_length;
      if (run_last == run_end) full_complete++;
      due = run_end;
    end else begin
      due = run_nak_due;
    end
    if (!run_flagged && seq_distance(run_first, run_last) < seq_distance(run_first, due)) begin
      check.kind = run_kind;
      check.first_seq = run_first;
      check.from_seq = (run_last + 1) % SeqSpace;
      check.to_seq = due;
      check.began = run_began;
      check.stopped = cycle;
      end_checks.push_back(check);
    end
  endfunction

  // Find the NAKs that a run starting at seq may answer. The NAK was seen at most resend_margin
  // cycles ago, its range holds seq, every held flit before seq in that range has been freed,
  // and its holdoff has run out. Keep the narrowest and the widest range end.
  function automatic bit nak_answer(int seq, output bit held_off);
    bit found;
    bit clear;
    int first;
    int last;
    found = 0;
    held_off = 0;
    prune_naks();
    foreach (nak_notes[i]) begin
      first = nak_notes[i].nak_seq;
      last  = nak_notes[i].last_seq;
      if (seq_distance(first, seq) > seq_distance(first, last)) continue;
      clear = 1;
      for (int s = first; s != seq; s = (s + 1) % SeqSpace) begin
        if (held_unfreed(s, cycle, cycle)) clear = 0;
      end
      if (!clear) continue;
      if (first == nak_acted && cycle - nak_acted_at < nak_holdoff - HoldoffSlack) begin
        held_off = 1;
        continue;
      end
      if (!found || seq_distance(seq, last) > seq_distance(seq, run_nak_end)) run_nak_end = last;
      if (!found || seq_distance(seq, last) < seq_distance(seq, run_nak_due)) run_nak_due = last;
      if (!found || first == seq) run_nak_seq = first;
      found = 1;
    end
    return found;
  endfunction

  // Start a run. A NAK run answers a NAK. A full resend starts at the oldest held flit once a
  // replay timeout or a retrain has made it due, and after a retrain nothing else may go first.
  // A run that fails here may continue in order to the last flit sent without another error.
  function automatic void run_begin(int seq);
    bit may_nak;
    bit may_full;
    bit timer_due;
    bit held_off;
    int held;
    longint base;
    may_nak = nak_answer(seq, held_off);
    held = held_before(seq);
    base = settled_progress();
    if (full_began > base) base = full_began;
    timer_due = cycle - base >= replay_timeout - resend_margin &&
        (full_began < 0 || cycle - full_began >= nak_holdoff - HoldoffSlack);
    may_full = 0;
    run_flagged = 1;
    if (retrain_open && held != seq) begin
      order_error($sformatf(
                  "DATA %0d resent after the retrain at %0d, before the full resend from the oldest held flit %0d",
                  seq,
                  retrain_at,
                  held
                  ));
    end else if (retrain_open) begin
      may_nak = 0;
      may_full = 1;
      run_flagged = 0;
    end else if (timer_due && held == seq) begin
      may_full = 1;
      run_flagged = 0;
    end else if (may_nak) begin
      run_flagged = 0;
    end else if (timer_due) begin
      order_error($sformatf("full resend starts at %0d, not at the oldest held flit %0d", seq, held
                  ));
    end else if (held_off) begin
      order_error($sformatf(
                  "DATA %0d resent for NAK %0d again %0d cycles after the last resend for it, NAK_HOLDOFF %0d",
                  seq,
                  nak_acted,
                  cycle - nak_acted_at,
                  nak_holdoff
                  ));
    end else begin
      order_error($sformatf(
                  "DATA %0d resent, but no NAK of the last %0d cycles named it and no replay timeout or retrain was due",
                  seq,
                  resend_margin
                  ));
    end
    run_open = 1;
    run_first = seq;
    run_last = seq;
    run_length = 1;
    run_began = cycle;
    run_overtaken = 0;
    run_overtaken_held = 0;
    run_end = (next_seq + SeqSpace - 1) % SeqSpace;
    if (!may_nak) begin
      run_nak_seq = seq;
      run_nak_end = run_flagged ? run_end : seq;
      run_nak_due = seq;
    end
    if (may_nak && may_full) begin
      run_kind = RunEither;
      runs_either++;
    end else if (may_full) begin
      run_kind = RunFull;
      runs_full++;
      if (!retrain_open) full_began = cycle;
      retrain_open = 0;
    end else begin
      run_kind = RunNak;
      runs_nak++;
      if (may_nak) begin
        nak_acted = run_nak_seq;
        nak_acted_at = cycle;
      end
    end
  endfunction

  // Check one resend against the open run, or start a run with it
  function automatic void run_resend(int seq);
    int step;
    int reach;
    if (freed_at[seq] >= 0 && cycle - freed_at[seq] > resend_margin) begin
      order_error($sformatf(
                  "DATA %0d resent %0d cycles after a header freed it", seq, cycle - freed_at[seq]
                  ));
    end
    step  = seq_distance(run_last, seq);
    reach = seq_distance(run_first, seq);
    if (run_open && step != 0 && step < SeqSpace / 2 && first_sent[seq] < run_began &&
        reach <= run_span()) begin
      for (int s = (run_last + 1) % SeqSpace; s != seq; s = (s + 1) % SeqSpace) begin
        if (held_unfreed(s, run_began, cycle)) begin
          order_error($sformatf(
                      "resend run from %0d went from %0d to %0d, passing over held flit %0d, which no header had freed",
                      run_first,
                      run_last,
                      seq,
                      s
                      ));
          break;
        end
      end
      if (run_kind == RunEither && reach > seq_distance(run_first, run_nak_end)) begin
        run_kind = RunFull;
        runs_either--;
        runs_full++;
        full_began = run_began;
      end
      run_last = seq;
      run_length++;
      return;
    end
    run_break();
    run_begin(seq);
  endfunction

  // A new DATA flit ends the open run. After a retrain it may go only once nothing is held.
  function automatic void run_new_data(int seq);
    int held;
    run_break();
    if (!retrain_open) return;
    held = held_before(seq);
    if (held == seq) begin
      retrain_open = 0;
    end else if (check_runs && !retrain_reported) begin
      retrain_reported = 1;
      order_error($sformatf(
                  "new DATA %0d sent after the retrain at %0d while held flit %0d waited for the full resend",
                  seq,
                  retrain_at,
                  held
                  ));
    end
  endfunction

  // Check a flit that is resent again against the NAKs since its last resend
  function automatic void check_repeat(int seq);
    longint answered;
    string  named;
    repeats++;
    answered = resent_at[seq] + longint'(delay + reverse_delay + FarTurn);
    if (named_at[seq] >= answered) begin
      repeats_named++;
      return;
    end
    if (trained_at > resent_at[seq] ||
        cycle - settled_progress() >= longint'(replay_timeout - resend_margin)) begin
      repeats_full++;
      return;
    end
    repeats_wasted++;
    named = "no NAK named it after that resend";
    if (named_at[seq] > resent_at[seq]) begin
      named = $sformatf(
          "the last NAK naming it arrived %0d cycles after that resend",
          named_at[seq] - resent_at[seq]
      );
    end
    order_error($sformatf(
                "DATA %0d resent again %0d cycles after its last resend, %s, below the %0d cycles it takes to come back, and no full resend was due",
                seq,
                cycle - resent_at[seq],
                named,
                delay + reverse_delay + FarTurn
                ));
  endfunction

  // Check one DATA flit against what was sent and freed
  function automatic void check_data(int seq);
    bit asked;
    bit held_at_start;
    if (seq == next_seq) begin
      seq_sent[seq] = 1;
      first_sent[seq] = cycle;
      freed_at[seq] = -1;
      resent_at[seq] = -1;
      named_at[seq] = -1;
      nak_asked[seq] = 0;
      in_run = 0;
      run_new_data(seq);
      if (seq_distance(oldest, seq) + 1 > window_max) window_max = seq_distance(oldest, seq) + 1;
      if (check_order && seq_distance(oldest, seq) + 1 > Window) begin
        order_error($sformatf(
                    "DATA %0d is %0d past the oldest held %0d, window %0d",
                    seq,
                    seq_distance(
                        oldest, seq
                    ) + 1,
                    oldest,
                    Window
                    ));
      end
      return;
    end
    if (!seq_sent[seq] || seq_distance(seq, next_seq) > SeqSpace / 2) begin
      if (check_order)
        order_error($sformatf("DATA %0d was never sent, next is %0d", seq, next_seq));
      return;
    end

    // Resend. A run that starts with a flit no NAK asked for is a full resend, which only a
    // replay timeout starts here, as the tests that check it have no retrain.
    resends++;
    if (!in_run) begin
      in_run = 1;
      run_start = cycle;
      run_count = 0;
      if (!nak_asked[seq]) begin
        full_starts++;
        if (full_gap_min < 0 || cycle - last_progress < full_gap_min) begin
          full_gap_min = cycle - last_progress;
        end
        if (check_timeout && cycle - last_progress < replay_timeout - resend_margin) begin
          order_error($sformatf(
                      "full resend from %0d began %0d cycles after the last ack progress, REPLAY_TIMEOUT %0d",
                      seq,
                      cycle - last_progress,
                      replay_timeout
                      ));
        end
      end
    end
    run_count++;
    if (check_repeats && resent_at[seq] >= 0) check_repeat(seq);
    resent_at[seq] = cycle;
    if (check_runs) run_resend(seq);
    if (!check_order) return;
    if (check_skip && freed_at[seq] >= 0 && cycle - freed_at[seq] > resend_margin) begin
      order_error($sformatf(
                  "DATA %0d resent %0d cycles after it was freed", seq, cycle - freed_at[seq]));
    end
    asked = nak_asked[seq];
    held_at_start = first_sent[seq] < run_start &&
        (freed_at[seq] < 0 || freed_at[seq] > run_start - resend_margin);
    if (!asked && !held_at_start) begin
      order_error(
          $sformatf(
          "DATA %0d resent, neither NAK'd nor held when the resend began at %0d", seq, run_start));
    end
  endfunction

  // Find the rule that takes this flit
  function automatic void apply_rules(bit is_data, int seq, bit is_resend);
    foreach (rules[i]) begin
      if (rules[i].flit_type != AnyType && rules[i].flit_type != int'(is_data)) continue;
      if (rules[i].seq != AnySeq && (!is_data || rules[i].seq != seq)) continue;
      if (rules[i].resend_only && !is_resend) continue;
      if (rules[i].drop) begin
        flit_dropped = 1;
        dropped++;
      end else begin
        spoil_next += rules[i].run;
      end
      rules[i].count--;
      if (rules[i].count <= 0) rules.delete(i);
      return;
    end
  endfunction

  // Spoil or drop the last DATA flit once the link has gone idle behind it
  function automatic void lose_tail();
    if (tail_drop) begin
      line_valid[tail_ptr[0]] = 1'b0;
      line_valid[tail_ptr[1]] = 1'b0;
      dropped++;
    end else begin
      line_data[tail_ptr[0]][wire_bit(0)+:8] ^= 8'h5A;
      line_data[tail_ptr[0]][wire_bit(3)+:8] ^= 8'hC3;
      spoiled++;
    end
    line_header[tail_ptr[0]] = 1'b0;
    line_bad[tail_ptr[0]] = !tail_drop;
    line_fixed[tail_ptr[0]] = 0;
    tail_lost = 1;
    tail_loss--;
    note_loss(tail_seq, tail_cycle);
  endfunction

  function automatic void spoil_last_new();
    line_data[last_new_ptr][wire_bit(0)+:8] ^= 8'h5A;
    line_data[last_new_ptr][wire_bit(3)+:8] ^= 8'hC3;
    line_header[last_new_ptr] = 1'b0;
    line_bad[last_new_ptr] = 1'b1;
    line_fixed[last_new_ptr] = 0;
    spoiled++;
    spoil_before_resend--;
    spoiled_before_resend = last_new_seq;
    note_loss(last_new_seq, last_new_cycle);
    $display("%0d %s: DATA %0d, sent in cycle %0d, spoiled in the delay line before resend %0d",
             cycle, Name, last_new_seq, last_new_cycle, flit_seq);
  endfunction

  function automatic void note_loss(int seq, longint at);
    if (lost_pending[seq]) return;
    lost_pending[seq] = 1;
    lost_cycle[seq]   = at;
    recoveries.push_back('{seq, at, -1});
  endfunction

  function automatic void note_delivery(int seq);
    if (!lost_pending[seq]) return;
    lost_pending[seq] = 0;
    foreach (recoveries[i]) begin
      if (recoveries[i].seq == seq && recoveries[i].recovered < 0) recoveries[i].recovered = cycle;
    end
  endfunction

  // Payload slots of the captured flit
  function automatic void capture_flit();
    logic [127:0] slot;
    for (int s = 0; s < 15; s++) begin
      for (int j = 0; j < 16; j++) slot[8*j+:8] = flit_bytes[6+16*s+j];
      if (slot != '0) captured_slots.push_back(slot);
    end
  endfunction

  // Whether an R beat holds a slot of the captured flit
  function automatic bit beat_in_capture(logic [1023:0] beat);
    foreach (captured_slots[i]) begin
      for (int m = 0; m < 8; m++) if (beat[128*m+:128] == captured_slots[i]) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    logic [1023:0] data;
    logic [47:0] header;
    bit is_header;
    int read_ptr;

    cycle <= cycle + 1;
    watch_end_checks();

    // Train done follows a new train request after a while. A held PHY drops it and
    // finishes training only after the hold ends.
    train_req_q <= train_req;
    if (train_hold || (train_req && !train_req_q)) begin
      if (train_req && !train_req_q) retrain_started();
      train_done <= 1'b0;
      train_count = $urandom_range(train_delay_max, train_delay_min);
    end else if (train_count > 0) begin
      train_count--;
      if (train_count == 0) train_done <= 1'b1;
    end

    // Align on start of stream
    data = tx_data;
    is_header = 0;
    header = '0;
    if (!tx_valid) begin
      aligned = 0;
      forge_active = 0;
    end else begin
      if (tx_sos) begin
        aligned = 1;
        half = 0;
      end else if (aligned) begin
        half = !half;
      end
      if (aligned && !half) begin
        is_header = 1;
        header = parse_header(tx_data);
        flits++;
        flips.delete();
        flit_spoiled = 0;
        flit_dropped = 0;

        // Track first transmissions for the ack loop and the resend checks
        // Follow RUN flits only after a handshake, so that words before reset are ignored
        if (header[2:1] != StateRun) handshake_seen = 1;
        flit_data = header[0] && header[2:1] == StateRun && handshake_seen;
        flit_seq  = int'(header[12:3]);
        if (header[2:1] != StateRun) begin
          retrain_open = 0;
          sent.delete();
          next_seq = 0;
          if (session_live) new_session();
          session_live = 0;
        end else if (!handshake_seen) begin
          in_run = 0;
        end else if (header[0]) begin
          session_live = 1;
          data_flits++;
          check_data(flit_seq);
          if (flit_seq == next_seq) begin
            sent.push_back('{next_seq, cycle});
            next_seq = (next_seq + 1) % SeqSpace;
          end
        end else begin
          session_live = 1;
          in_run = 0;
          run_break();
          if (check_order && flit_seq != next_seq) begin
            order_error($sformatf("NULL flit announces %0d, next DATA is %0d", flit_seq, next_seq));
          end
        end

        // Choose this flit's errors
        if (header[2:1] == StateRun) begin
          apply_rules(header[0], flit_seq, header[0] && first_sent[flit_seq] != cycle);
        end

        // Hide the handshake's SYNC flits and the RUN NULL flits before DATA 0
        if (skip_sync && (header[2:1] == StateSync || (header[2:1] == StateRun && !header[0]))) begin
          flit_dropped = 1;
          dropped++;
          if (header[2:1] == StateSync) skipped_sync++;
          else skipped_null++;
        end else if (skip_sync && header[2:1] == StateRun) begin
          skip_sync = 0;
          $display("%0d %s: DATA %0d let through after %0d SYNC and %0d RUN NULL flits dropped",
                   cycle, Name, flit_seq, skipped_sync, skipped_null);
        end

        // Spoil the new flit before a resend, and remember this one if it is new
        if (spoil_before_resend > 0 && flit_data && first_sent[flit_seq] != cycle &&
            last_new_valid) begin
          spoil_last_new();
        end

        // Spoil the first flit that carries a chosen ack, and note the ack of the next one
        if (header[2:1] == StateRun && ack_spoiled >= 0 && ack_after_spoil < 0) begin
          ack_after_spoil = int'(header[22:13]);
        end
        if (header[2:1] == StateRun && !header[23] && int'(header[22:13]) == spoil_ack) begin
          flit_spoiled = 1;
          ack_spoiled = spoil_ack;
          ack_after_spoil = -1;
          spoil_ack = -1;
        end
        if (drop_next > 0) begin
          drop_next--;
          flit_dropped = 1;
          dropped++;
        end
        foreach (spoil_seq[i]) begin
          if (header[0] && header[2:1] == StateRun && spoil_seq[i] == int'(header[12:3])) begin
            flit_spoiled = 1;
            spoil_seq.delete(i);
            break;
          end
        end
        if (spoil_next > 0) begin
          spoil_next--;
          flit_spoiled = 1;
        end
        if (flit_err > 0 && $urandom_range(flit_err - 1) == 0) flit_spoiled = 1;
        if (flit_spoiled) begin
          add_spoil();
          spoiled++;
        end
        if (byte_err > 0 && $urandom_range(byte_err - 1) == 0) add_byte_error();
        classify_flit(flit_bad, flit_fixed);

        // Forge the armed header fields
        if (forge_armed && header[2:1] == StateRun && !flit_spoiled && !flit_dropped) begin
          forge_header(header);
        end

        // Record losses and the deliveries that repair them
        if (flit_data) begin
          if (flit_spoiled || flit_dropped) note_loss(flit_seq, cycle);
          else note_delivery(flit_seq);
        end
        last_new_valid = flit_data && first_sent[flit_seq] == cycle && !flit_spoiled &&
            !flit_dropped;
        if (last_new_valid) begin
          last_new_seq   = flit_seq;
          last_new_ptr   = write_ptr;
          last_new_cycle = cycle;
        end
        capturing = flit_data && flit_seq == capture_seq && first_sent[flit_seq] == cycle;
        if (capturing) capture_cycle = cycle;

        // Lose the tail once enough NULL flits follow it
        if (header[2:1] == StateRun && !header[0]) begin
          nulls_since_data++;
          if (tail_loss > 0 && tail_valid && !tail_lost && nulls_since_data == tail_nulls &&
              cycle - tail_cycle < delay - 2) begin
            lose_tail();
          end
        end else if (flit_data) begin
          nulls_since_data = 0;
          tail_valid = 1;
          tail_lost = flit_spoiled || flit_dropped;
          tail_seq = flit_seq;
          tail_cycle = cycle;
          tail_ptr[0] = write_ptr;
          tail_ptr[1] = (write_ptr + 1) % MaxDelay;
        end
      end
      if (aligned) begin
        for (int b = 0; b < 128; b++) flit_bytes[128*half+b] = tx_data[wire_bit(b)+:8];
        if (capturing && half) begin
          capture_flit();
          capturing   = 0;
          capture_seq = -1;
        end
        data = apply_flips(forge_half(tx_data, half), half);
        if (dump_fd != 0 && !flit_dropped) dump_half(forge_half(tx_data, half), data, half);
        if (half) forge_active = 0;
      end
    end

    // Delay line
    line_valid[write_ptr] = tx_valid && !(aligned && flit_dropped);
    line_sos[write_ptr] = tx_sos && !(aligned && flit_dropped);
    line_data[write_ptr] = data;
    line_header[write_ptr] = is_header && !flit_spoiled && !flit_dropped;
    line_hdr[write_ptr] = header;
    line_first[write_ptr] = is_header && !flit_dropped;
    line_bad[write_ptr] = is_header && flit_bad;
    line_fixed[write_ptr] = is_header ? flit_fixed : 0;
    read_ptr = (write_ptr + MaxDelay - (delay - 1)) % MaxDelay;
    rx_valid <= line_valid[read_ptr];
    rx_sos <= line_sos[read_ptr];
    rx_data <= line_data[read_ptr];
    hdr_valid <= line_header[read_ptr];
    hdr <= line_hdr[read_ptr];
    rx_first <= line_first[read_ptr];
    rx_bad <= line_bad[read_ptr];
    rx_fixed <= line_fixed[read_ptr];
    write_ptr = (write_ptr + 1) % MaxDelay;

    // Headers delivered to the transmitter
    if (rev_sos && train_done && !train_req) listening = 1;
    if (rev_hdr_valid) begin
      observe_ack(rev_hdr);
      if (rev_hdr[2:1] == StateRun && session_live && listening) observe_frees(rev_hdr);
    end
  end

  // Outcome of the chosen errors at the receiver. A codeword with two or more wrong bytes fails
  // the flit, as the CRC catches a miscorrection, and every other codeword with one wrong byte is
  // corrected. Flips of one byte are combined first, because two of them can cancel.
  function automatic void classify_flit(output bit bad, output int fixed);
    logic [7:0] net[FlitBytes];
    int wrong[Codewords];
    foreach (net[i]) net[i] = '0;
    foreach (wrong[c]) wrong[c] = 0;
    foreach (flips[i]) net[flips[i].byte_index] ^= flips[i].mask;
    foreach (net[i]) if (net[i] != '0) wrong[i%Codewords]++;
    bad   = 0;
    fixed = 0;
    foreach (wrong[c]) begin
      if (wrong[c] > 1) bad = 1;
      else fixed += wrong[c];
    end
    if (bad) fixed = 0;
  endfunction

  // Flits at the receiver
  //
  // The counters take a flit only while the receiver is aligned. Its state is followed from its
  // own pins: TRAIN while phy_train_req is high, ALIGN once it falls, and UP from the first half
  // marked with phy_rx_sos that it sees while it transmits, after the quiet time that follows a
  // reset. A receiver that stops transmitting in UP is DISABLED or FAILED. A fall of rx_valid
  // after a half 0 makes that flit bad.
  initial if ($test$plusargs("COUNT_TRACE")) count_trace = 1;

  function automatic string rx_state_name(int state);
    case (state)
      RxTrain: return "TRAIN";
      RxAlign: return "ALIGN";
      RxUp: return "UP";
      default: return "DISABLED";
    endcase
  endfunction

  // The receiver is aligning, so its transmitter runs, and its quiet time has not ended
  function automatic bit rx_quiet_align();
    return rx_state == RxAlign && cycle < quiet_end;
  endfunction

  // Count one flit whose half 0 reached the receiver in open_cycle
  function automatic void count_flit(bit cut);
    bit bad;
    string kind;
    string place;
    bad = open_bad || cut;
    if (cut) cut_flits++;
    if (bad) arrived_bad++;
    else arrived_fixed += longint'(open_fixed);
    if (open_aligned) begin
      if (bad) counted_bad++;
      else counted_fixed += longint'(open_fixed);
    end else if (bad || open_fixed != 0) begin
      if (bad) unaligned_bad++;
      else unaligned_fixed += longint'(open_fixed);
      if (unaligned_first < 0) unaligned_first = open_cycle;
      unaligned_last = open_cycle;
    end
    if (count_trace && (bad || open_fixed != 0)) begin
      kind  = "correctable flit";
      place = "aligned";
      if (bad) kind = "bad flit";
      if (cut) kind = "bad flit, valid fell after half 0,";
      if (!open_aligned) place = {"not aligned, in ", rx_state_name(open_state)};
      $display("%0d %s: %s at the receiver, %0d bytes to correct, receiver %s", open_cycle, Name,
               kind, bad ? 0 : open_fixed, place);
    end
  endfunction

  always @(posedge clk) begin
    // Follow the receiver's state
    if (!rx_rst_n) begin
      rx_state = RxOff;
      quiet_end = cycle + 1 + longint'(QuietCycles);
      counted_bad = 0;
      counted_fixed = 0;
      open_flit = 0;
    end else begin
      if (rx_train_req) rx_state = RxTrain;
      else if (rx_state == RxTrain) rx_state = RxAlign;
      else if (rx_state == RxUp && !rx_tx_valid) rx_state = RxOff;
      if (rx_state == RxAlign && rx_tx_valid && rx_valid && rx_sos && cycle >= quiet_end) begin
        rx_state = RxUp;
      end
    end

    // Close the flit of the last half 0, and open one on a new half 0
    if (open_flit) begin
      open_flit = 0;
      count_flit(!rx_valid);
    end
    if (rx_rst_n && rx_valid && rx_first) begin
      open_flit = 1;
      open_aligned = rx_state == RxUp;
      open_state = rx_state;
      open_bad = rx_bad;
      open_fixed = rx_fixed;
      open_cycle = cycle;
    end
  end

endmodule
