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
    output logic          hdr_valid,
    output logic [  47:0] hdr,
    input  logic          rev_hdr_valid,
    input  logic [  47:0] rev_hdr
);

  localparam int SeqSpace = 1024;
  localparam logic [1:0] StateRun = 2'd2;

  typedef struct {
    int byte_index;
    logic [7:0] mask;
  } flip_t;

  typedef struct {
    int seq;
    longint sent;
  } sent_t;

  // Settings
  // With 87 cycles each way rd_stream measures an ack loop of 191 cycles (the far instance
  // turns a flit into an ack in 17). The flit period makes 191 the nearest to the modeled 192.
  int delay = 87;
  int train_delay_min = 20;
  int train_delay_max = 60;
  int flit_err = 0;
  int byte_err = 0;
  bit quiet = 0;

  // Hooks for directed tests
  int spoil_seq[$];
  int spoil_next = 0;
  int drop_next = 0;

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
    text = $sformatf("F %0d ", flit_spoiled ? 2 : flips.size() != 0 ? 1 : 0);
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
  int write_ptr = 0;

  // Ingress alignment and the errors of the current flit
  bit aligned = 0;
  bit half = 0;
  bit flit_spoiled = 0;
  bit flit_dropped = 0;
  flip_t flips[$];
  sent_t sent[$];
  int next_seq = 0;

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
    for (int i = 0; i < MaxDelay; i++) begin
      line_valid[i] = 1'b0;
      line_sos[i] = 1'b0;
      line_data[i] = '0;
      line_header[i] = 1'b0;
      line_hdr[i] = '0;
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

  // Ack loop: a sequenced flit is covered by ack, or by everything below nak_seq
  function automatic void observe_ack(logic [47:0] header);
    int covered;
    longint loop;
    if (header[2:1] != StateRun) return;
    covered = header[23] ? (int'(header[34:25]) + SeqSpace - 1) % SeqSpace : int'(header[22:13]);
    while (sent.size() != 0 && ((covered - sent[0].seq + SeqSpace) % SeqSpace) < SeqSpace / 2) begin
      loop = cycle - sent[0].sent;
      if (loop_count == 0 || loop < loop_min) loop_min = loop;
      if (loop > loop_max) loop_max = loop;
      loop_sum += loop;
      loop_count++;
      void'(sent.pop_front());
    end
  endfunction

  task automatic report();
    $display("%s: flits %0d, DATA %0d, spoiled %0d, dropped %0d, byte errors %0d (%0d lane bursts)",
             Name, flits, data_flits, spoiled, dropped, byte_errors, burst_errors);
    if (loop_count != 0) begin
      $display(
          "MEASURE %s: ack loop over %0d flits: min %0d, mean %0.1f, max %0d cycles (one-way delay %0d)",
          Name, loop_count, loop_min, real'(loop_sum) / real'(loop_count), loop_max, delay);
    end
  endtask

  function automatic void clear_loop();
    loop_count = 0;
    loop_sum   = 0;
    loop_min   = 0;
    loop_max   = 0;
  endfunction

  always @(posedge clk) begin
    logic [1023:0] data;
    logic [47:0] header;
    bit is_header;
    int read_ptr;

    cycle <= cycle + 1;

    // Train done follows a new train request after a while
    train_req_q <= train_req;
    if (train_req && !train_req_q) begin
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

        // Track first transmissions for the ack loop
        if (header[2:1] != StateRun) begin
          sent.delete();
          next_seq = 0;
        end else if (header[0]) begin
          data_flits++;
          if (int'(header[12:3]) == next_seq) begin
            sent.push_back('{next_seq, cycle});
            next_seq = (next_seq + 1) % SeqSpace;
          end
        end

        // Choose this flit's errors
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
      end
      if (aligned) begin
        data = apply_flips(tx_data, half);
        if (dump_fd != 0 && !flit_dropped) dump_half(tx_data, data, half);
      end
    end

    // Delay line
    line_valid[write_ptr] = tx_valid && !(aligned && flit_dropped);
    line_sos[write_ptr] = tx_sos;
    line_data[write_ptr] = data;
    line_header[write_ptr] = is_header && !flit_spoiled && !flit_dropped;
    line_hdr[write_ptr] = header;
    read_ptr = (write_ptr + MaxDelay - (delay - 1)) % MaxDelay;
    rx_valid <= line_valid[read_ptr];
    rx_sos <= line_sos[read_ptr];
    rx_data <= line_data[read_ptr];
    hdr_valid <= line_header[read_ptr];
    hdr <= line_hdr[read_ptr];
    write_ptr = (write_ptr + 1) % MaxDelay;

    // Headers delivered to the transmitter
    if (rev_hdr_valid) observe_ack(rev_hdr);
  end

endmodule
