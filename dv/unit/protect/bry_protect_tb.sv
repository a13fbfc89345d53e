// bry_protect unit testbench

module bry_protect_tb;
  import bry_pkg::*;

  localparam int unsigned MaxFlits = 4096;
  localparam int unsigned FlitW = FlitBytes * 8;
  localparam int unsigned Row0W = HdrW + RowW;
  localparam int unsigned MsgW = CrcOffset * 8;
  localparam int unsigned TxLatency = 3;
  localparam int unsigned RxLatency = 7;
  localparam int unsigned ResetCycles = 3;

  // Case flags from the flit model
  localparam int unsigned MetaBad = 0;
  localparam int unsigned MetaCount = 1;
  localparam int unsigned MetaDropHalf1 = 3;
  localparam int unsigned MetaIdleBefore = 4;
  localparam int unsigned MetaHalf1Invalid = 5;

  typedef struct {
    int     index;
    longint cycle;
  } sent_t;

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  bry_flit_if tx_in ();
  bry_wire_if tx_out ();
  bry_wire_if rx_in ();
  bry_flit_if rx_out ();
  bry_event_if evt ();

  bry_protect u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_in (tx_in),
      .tx_out(tx_out),
      .rx_in (rx_in),
      .rx_out(rx_out),
      .evt   (evt)
  );

  // Flit files
  logic  [FlitW-1:0] tx_flits       [MaxFlits];
  logic  [FlitW-1:0] rx_flits       [MaxFlits];
  logic  [FlitW-1:0] rx_expect      [MaxFlits];
  logic  [      7:0] rx_meta        [MaxFlits];
  logic  [     15:0] counts         [       2];
  int                tx_count;
  int                rx_count;

  // Scoreboard
  sent_t             tx_sent        [       $];
  sent_t             rx_sent        [       $];
  int                passed;
  int                failed;
  int                tx_checked;
  int                rx_checked;
  int                tx_pushed;
  int                rx_pushed;
  int                tx_cut;
  int                rx_cut;
  logic              tx_half1_due;
  logic  [HalfW-1:0] tx_half1_bytes;
  logic              tx_half1_ok;
  logic              rx_row1_due;
  logic  [ RowW-1:0] rx_row1_slots;
  logic              rx_row1_ok;
  logic              reset_seen;

  // Drivers
  bit                tx_run;
  bit                tx_stop;
  int                tx_next;
  logic              tx_phase;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void score(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void rx_count_checked();
    rx_checked++;
    if (rx_checked % 500 == 0) $display("rx: %0d flits checked", rx_checked);
  endfunction

  // Wire halves and rows of a flit
  function automatic logic [HalfW-1:0] half_of(logic [FlitW-1:0] flit, bit upper);
    return upper ? flit[FlitW-1-:HalfW] : flit[HalfW-1:0];
  endfunction

  function automatic logic [RowW-1:0] row0_of(logic [FlitW-1:0] flit);
    return flit[Row0W-1:HdrW];
  endfunction

  function automatic logic [RowW-1:0] row1_of(logic [FlitW-1:0] flit);
    return {SlotW'(0), flit[MsgW-1:Row0W]};
  endfunction

  function automatic logic [RowW-1:0] junk_row();
    logic [RowW-1:0] value;
    for (int w = 0; w < RowW / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // Drive one transmit row a cycle while running
  always @(posedge clk) begin
    if (tx_run && !(tx_stop && !tx_phase)) begin
      logic [FlitW-1:0] flit;
      flit = tx_flits[tx_next];
      tx_in.valid <= 1'b1;
      tx_in.row   <= tx_phase;
      if (!tx_phase) begin
        tx_in.hdr   <= flit_hdr_t'(flit[HdrW-1:0]);
        tx_in.slots <= row0_of(flit);
        tx_sent.push_back('{index: tx_next, cycle: cycle + 1});
        tx_pushed++;
      end else begin
        // Fill the unused header and slot 7 with noise, which must not reach the wire
        tx_in.hdr   <= flit_hdr_t'(HdrW'(junk_row()));
        tx_in.slots <= {SlotW'(junk_row()), flit[MsgW-1:Row0W]};
        tx_next     <= (tx_next + 1) % tx_count;
      end
      tx_phase <= !tx_phase;
    end else begin
      tx_in.valid <= 1'b0;
      tx_phase    <= 1'b0;
    end
  end

  // Check transmit halves against the encoded flits
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (reset_seen) begin
      // A flit whose second half falls inside reset is cut short
      if (tx_half1_due) tx_cut++;
      tx_half1_due <= 1'b0;
      score(!tx_out.valid, "tx_out valid in reset");
    end else begin
      if (tx_half1_due) begin
        tx_half1_due <= 1'b0;
        score(tx_half1_ok && tx_out.valid && tx_out.half && tx_out.bytes == tx_half1_bytes,
              $sformatf("tx flit %0d wrong", tx_checked));
        tx_checked++;
        if (tx_checked % 500 == 0) $display("tx: %0d flits checked", tx_checked);
      end else if (tx_out.valid) begin
        if (tx_out.half || tx_sent.size() == 0) begin
          score(1'b0, "tx_out half without a flit");
        end else begin
          sent_t sent;
          bit half0_ok;
          sent = tx_sent.pop_front();
          half0_ok = tx_out.bytes == half_of(tx_flits[sent.index], 1'b0);
          tx_half1_due <= 1'b1;
          tx_half1_bytes <= half_of(tx_flits[sent.index], 1'b1);
          tx_half1_ok <= half0_ok && cycle == sent.cycle + TxLatency;
        end
      end
    end
  end

  // Check received flits against the model's verdict
  always @(posedge clk) begin
    if (reset_seen) begin
      if (rx_row1_due) rx_cut++;
      rx_row1_due <= 1'b0;
      score(!rx_out.valid && !evt.fec_flit, "rx_out or event in reset");
    end else begin
      if (rx_row1_due) begin
        rx_row1_due <= 1'b0;
        score(rx_row1_ok && rx_out.valid && rx_out.row && rx_out.slots == rx_row1_slots, $sformatf(
              "rx flit %0d wrong", rx_checked));
        rx_count_checked();
      end else if (rx_out.valid && !evt.fec_flit) begin
        score(1'b0, "rx_out row without a flit event");
      end
      if (evt.fec_flit) begin
        if (rx_sent.size() == 0) begin
          score(1'b0, "flit event without a flit");
        end else begin
          sent_t sent;
          logic [7:0] meta;
          logic [FlitW-1:0] expect_flit;
          bit ok;
          bit row0_ok;
          sent = rx_sent.pop_front();
          meta = rx_meta[sent.index];
          expect_flit = rx_expect[sent.index];
          ok = evt.fec_bad == meta[MetaBad] && evt.fec_corrected == meta[MetaCount+:2]
              && cycle == sent.cycle + RxLatency;
          if (meta[MetaBad]) begin
            score(ok && !rx_out.valid, $sformatf(
                  "rx flit %0d (case %0d) wrong", rx_checked, sent.index));
            rx_count_checked();
          end else begin
            row0_ok = rx_out.valid && !rx_out.row && rx_out.slots == row0_of(expect_flit);
            row0_ok &= rx_out.hdr == flit_hdr_t'(expect_flit[HdrW-1:0]);
            rx_row1_due <= 1'b1;
            rx_row1_slots <= row1_of(expect_flit);
            rx_row1_ok <= ok && row0_ok;
          end
          if (!ok) begin
            $display("  case %0d: bad %0b/%0b corrected %0d/%0d cycle %0d/%0d", sent.index,
                     evt.fec_bad, meta[MetaBad], evt.fec_corrected, meta[MetaCount+:2], cycle,
                     sent.cycle + RxLatency);
          end
        end
      end
    end
  end

  // Send received flits from first to last
  task automatic send_rx(int first, int last);
    for (int n = first; n <= last; n++) begin
      logic [7:0] meta;
      meta = rx_meta[n];
      if (meta[MetaIdleBefore]) begin
        rx_in.valid <= 1'b0;
        @(posedge clk);
      end
      rx_in.valid <= 1'b1;
      rx_in.half  <= 1'b0;
      rx_in.bytes <= half_of(rx_flits[n], 1'b0);
      rx_sent.push_back('{index: n, cycle: cycle + 1});
      rx_pushed++;
      @(posedge clk);
      if (!meta[MetaDropHalf1] || meta[MetaHalf1Invalid]) begin
        rx_in.valid <= !meta[MetaDropHalf1];
        rx_in.half  <= 1'b1;
        rx_in.bytes <= half_of(rx_flits[n], 1'b1);
        @(posedge clk);
      end
    end
    rx_in.valid <= 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("cases=%s", dir)) dir = ".";
    $readmemh({dir, "/counts.hex"}, counts);
    tx_count = int'(counts[0]);
    rx_count = int'(counts[1]);
    $readmemh({dir, "/tx_flits.hex"}, tx_flits, 0, tx_count - 1);
    $readmemh({dir, "/rx_flits.hex"}, rx_flits, 0, rx_count - 1);
    $readmemh({dir, "/rx_expect.hex"}, rx_expect, 0, rx_count - 1);
    $readmemh({dir, "/rx_meta.hex"}, rx_meta, 0, rx_count - 1);
    $display("loaded %0d transmit and %0d received flits from %s", tx_count, rx_count, dir);

    tx_next = 0;
    rx_in.valid <= 1'b0;
    rst_n <= 1'b0;
    idle(3);

    // Start both directions in the first cycle after reset
    $display("phase: all cases at full rate");
    tx_run <= 1'b1;
    idle(1);
    rst_n <= 1'b1;
    send_rx(0, rx_count - 1);
    idle(RxLatency + 4);

    // Reset after a first half in mid-traffic, then send again from the first cycle after it
    $display("phase: reset in mid-traffic");
    send_rx(0, 40);
    rx_in.valid <= 1'b1;
    rx_in.half  <= 1'b0;
    rx_in.bytes <= half_of(rx_flits[41], 1'b0);
    idle(1);
    rst_n <= 1'b0;
    tx_run <= 1'b0;
    rx_in.valid <= 1'b0;
    idle(ResetCycles - 1);
    tx_pushed -= tx_sent.size();
    rx_pushed -= rx_sent.size();
    tx_sent.delete();
    rx_sent.delete();
    tx_run  <= 1'b1;
    tx_next <= 0;
    idle(1);
    rst_n <= 1'b1;
    send_rx(0, rx_count - 1);
    idle(RxLatency + 4);

    // Stop transmit after a whole flit and drain
    tx_stop <= 1'b1;
    idle(TxLatency + 4);

    score(tx_sent.size() == 0, $sformatf("%0d transmit flits never came out", tx_sent.size()));
    score(rx_sent.size() == 0, $sformatf("%0d received flits never reported", rx_sent.size()));
    score(tx_checked + tx_cut == tx_pushed, $sformatf(
          "%0d + %0d cut of %0d transmit flits checked", tx_checked, tx_cut, tx_pushed));
    score(rx_checked + rx_cut == rx_pushed, $sformatf(
          "%0d + %0d cut of %0d received flits checked", rx_checked, rx_cut, rx_pushed));
    $display("tx: %0d flits checked, %0d cut by reset", tx_checked, tx_cut);
    $display("rx: %0d flits checked, %0d cut by reset", rx_checked, rx_cut);
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
