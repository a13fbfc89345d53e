// AXI subordinate memory BFM

module bry_axi_mem_bfm
  import bry_tb_pkg::*;
#(
    parameter string Name = "mem",
    parameter int Salt = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          awvalid,
    output logic          awready,
    input  logic [   7:0] awid,
    input  logic [  47:0] awaddr,
    input  logic [   7:0] awlen,
    input  logic [   2:0] awsize,
    input  logic [   1:0] awburst,
    input  logic          awlock,
    input  logic [   3:0] awcache,
    input  logic [   2:0] awprot,
    input  logic [   3:0] awqos,
    input  logic [   3:0] awregion,
    input  logic          wvalid,
    output logic          wready,
    input  logic [1023:0] wdata,
    input  logic [ 127:0] wstrb,
    input  logic          wlast,
    output logic          bvalid,
    input  logic          bready,
    output logic [   7:0] bid,
    output logic [   1:0] bresp,
    input  logic          arvalid,
    output logic          arready,
    input  logic [   7:0] arid,
    input  logic [  47:0] araddr,
    input  logic [   7:0] arlen,
    input  logic [   2:0] arsize,
    input  logic [   1:0] arburst,
    input  logic          arlock,
    input  logic [   3:0] arcache,
    input  logic [   2:0] arprot,
    input  logic [   3:0] arqos,
    input  logic [   3:0] arregion,
    output logic          rvalid,
    input  logic          rready,
    output logic [   7:0] rid,
    output logic [1023:0] rdata,
    output logic [   1:0] rresp,
    output logic          rlast,
    input  logic          link_clear
);

  typedef struct {
    req_t   req;
    int     beat;
    longint ready_at;
    int     serial;
  } burst_t;

  typedef struct {
    logic [7:0] id;
    logic [1:0] resp;
    longint     ready_at;
  } bresp_t;

  typedef struct {
    beat_t data;
    strb_t strb;
    logic  last;
  } wbeat_t;

  typedef struct {
    longint first;
    longint last;
  } span_t;

  // Settings
  int seed = 1;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int ar_ready_pct = 100;
  int r_gap_pct = 0;
  int b_gap_pct = 0;
  int latency_min = 4;
  int latency_max = 4;
  bit interleave = 0;
  bit b_reorder = 0;
  bit aw_wait_w = 0;

  // State
  beat_t lines[logic [40:0]];
  req_t ar_expect[$];
  req_t aw_expect[$];
  bit expect_loaded = 0;
  wbeat_t w_expect[$];
  int w_expect_beats[$];
  wbeat_t w_due[$];
  bit w_expect_loaded = 0;
  longint w_checked = 0;
  burst_t reads[$];
  burst_t writes[$];
  wbeat_t w_fifo[$];
  bresp_t b_list[$];
  int r_serial = -1;
  int serial = 0;
  longint cycle = 0;
  longint aw_count = 0;
  longint ar_count = 0;
  longint w_count = 0;
  longint w_taken = 0;
  longint aw_beats = 0;
  longint w_count_q = 0;
  longint aw_beats_q = 0;
  int errors = 0;
  bit aw_rand;

  // W beats, by their count since reset, that a clear of this instance's link layer cut off.
  // They belong to bursts issued before the clear and were not yet presented, so the manager
  // port must end them with zero strobes.
  span_t cut_beats[$];
  longint clears = 0;
  longint cut_total = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d %s: %s", cycle, Name, message);
  endfunction

  function automatic beat_t read_line(logic [40:0] line);
    if (lines.exists(line)) return lines[line];
    return init_line(Salt, seed, line);
  endfunction

  function automatic void write_line(logic [40:0] line, beat_t data, strb_t strb);
    beat_t value;
    value = read_line(line);
    for (int lane = 0; lane < LineBytes; lane++) begin
      if (strb[lane]) value[8*lane+:8] = data[8*lane+:8];
    end
    lines[line] = value;
  endfunction

  // Load the requests expected from the far s_axi
  task automatic load_expect(string file);
    int fd;
    string kind;
    req_t req;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail({"cannot open ", file});
      return;
    end
    while ($fscanf(
        fd,
        "%s %h %h %d %d %d %h %h %h %h %h",
        kind,
        req.id,
        req.addr,
        req.len,
        req.size,
        req.burst,
        req.lock,
        req.cache,
        req.prot,
        req.qos,
        req.region
    ) == 11) begin
      if (kind == "AR") ar_expect.push_back(req);
      else aw_expect.push_back(req);
    end
    if (!$feof(fd)) fail({"unparsed line in ", file});
    $fclose(fd);
    expect_loaded = 1;
  endtask

  // Load the W beats of the far s_axi, in AW order
  task automatic load_w_expect(string file);
    int fd;
    string kind;
    int beats;
    strb_t strb;
    beat_t data;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail({"cannot open ", file});
      return;
    end
    while ($fscanf(
        fd, "%s %d", kind, beats
    ) == 2) begin
      if (kind != "AW") break;
      w_expect_beats.push_back(beats);
      for (int i = 0; i < beats; i++) begin
        if ($fscanf(fd, "%s %h %h", kind, strb, data) != 3 || kind != "D") begin
          fail({"bad W beat in ", file});
          break;
        end
        w_expect.push_back('{data, strb, i == beats - 1});
      end
    end
    if (!$feof(fd)) fail({"unparsed line in ", file});
    $fclose(fd);
    w_expect_loaded = 1;
  endtask

  // Forget the requests and W beats not yet seen, before a new session
  function automatic void clear_expect();
    ar_expect.delete();
    aw_expect.delete();
    w_expect.delete();
    w_expect_beats.delete();
  endfunction

  function automatic bit beat_cut(longint index);
    foreach (cut_beats[i]) begin
      if (index >= cut_beats[i].first && index <= cut_beats[i].last) return 1;
    end
    return 0;
  endfunction

  // Note the beats that a clear cuts off. A W beat or an AW already presented in the clear cycle
  // completes unchanged, and the AW counts as issued.
  function automatic void note_clear();
    span_t span;
    span.first = w_count + longint'(wvalid && !wready);
    span.last  = aw_beats + (awvalid && !awready ? longint'(awlen) + 1 : 0) - 1;
    clears++;
    if (span.last < span.first) return;
    cut_beats.push_back(span);
    cut_total += span.last - span.first + 1;
    $display("%0d %s: clear cuts off W beats %0d to %0d of issued bursts", cycle, Name,
             span.first, span.last);
  endfunction

  // Each W beat carries the strobes of the far s_axi and its data under them. A beat that a
  // clear cut off must have no strobes, and its data is not checked.
  function automatic void check_w_beat(wbeat_t beat, longint index);
    wbeat_t want;
    beat_t mask;
    if (beat_cut(index)) begin
      if (w_due.size() != 0) void'(w_due.pop_front());
      w_checked++;
      if (beat.strb !== '0) begin
        fail($sformatf("W beat %0d, cut off by a clear, carries strobes %0h", index, beat.strb));
      end
      return;
    end
    if (!w_expect_loaded) return;
    if (w_due.size() == 0) begin
      fail($sformatf("W beat with strobes %0h and no expected beat", beat.strb));
      return;
    end
    want = w_due.pop_front();
    w_checked++;
    for (int lane = 0; lane < LineBytes; lane++) mask[8*lane+:8] = {8{want.strb[lane]}};
    if (beat.strb !== want.strb || (beat.data & mask) !== (want.data & mask)) begin
      fail($sformatf(
           "W beat %0d: expected strobes %0h data %s, seen strobes %0h data %s",
           w_checked - 1,
           want.strb,
           hex_head(
               want.data & mask
           ),
           beat.strb,
           hex_head(
               beat.data & mask
           )
           ));
    end
  endfunction

  // Compare the final image with the model's
  task automatic check_image(string file, output int checked);
    int fd;
    string kind;
    logic [40:0] line;
    beat_t data;
    beat_t seen;
    checked = 0;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail({"cannot open ", file});
      return;
    end
    while ($fscanf(
        fd, "%s %h %h", kind, line, data
    ) == 3) begin
      seen = read_line(line);
      checked++;
      if (seen !== data) begin
        fail($sformatf(
             "memory line %0h: expected %s, seen %s", {line, 7'd0}, hex_head(data), hex_head(seen)
             ));
      end
    end
    if (!$feof(fd)) fail({"unparsed line in ", file});
    $fclose(fd);
  endtask

  function automatic void check_request(string channel, req_t seen, ref req_t expect_queue[$]);
    req_t want;
    if (!expect_loaded) return;
    if (expect_queue.size() == 0) begin
      fail($sformatf("unexpected %s ID %0h addr %0h len %0d", channel, seen.id, seen.addr, seen.len
           ));
      return;
    end
    want = expect_queue.pop_front();
    if ({seen.id, seen.addr, seen.len, seen.size, seen.burst, seen.lock, seen.cache, seen.prot,
         seen.qos, seen.region} !== {want.id, want.addr, want.len, want.size, want.burst,
                                     want.lock, want.cache, want.prot, want.qos, want.region}) begin
      fail($sformatf(
           "%s: expected ID %0h addr %0h len %0d size %0d burst %0d attr %h, seen ID %0h addr %0h len %0d size %0d burst %0d attr %h",
           channel,
           want.id,
           want.addr,
           want.len,
           want.size,
           want.burst,
           {
             want.lock, want.cache, want.prot, want.qos, want.region
           },
           seen.id,
           seen.addr,
           seen.len,
           seen.size,
           seen.burst,
           {
             seen.lock, seen.cache, seen.prot, seen.qos, seen.region
           }
           ));
    end
  endfunction

  function automatic void check_done();
    if (clears != 0) begin
      $display("%0d %s: %0d clears cut off %0d W beats, each checked for zero strobes", cycle, Name,
               clears, cut_total);
    end
    if (ar_expect.size() != 0) fail($sformatf("%0d expected AR never arrived", ar_expect.size()));
    if (aw_expect.size() != 0) fail($sformatf("%0d expected AW never arrived", aw_expect.size()));
    if (reads.size() != 0 || writes.size() != 0 || b_list.size() != 0 || w_fifo.size() != 0) begin
      fail($sformatf(
           "left over: %0d reads, %0d writes, %0d B, %0d W beats",
           reads.size(),
           writes.size(),
           b_list.size(),
           w_fifo.size()
           ));
    end
  endfunction

  // AWREADY may wait for the first W beat of its own burst. It looks at registered counts,
  // so it never changes while the edge that updates them is being evaluated.
  assign awready = aw_rand && (!aw_wait_w || w_count_q > aw_beats_q ||
                               (wvalid && w_count_q == aw_beats_q));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      aw_rand <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      reads.delete();
      writes.delete();
      w_fifo.delete();
      b_list.delete();
      w_due.delete();
      cut_beats.delete();
      r_serial = -1;
      w_count  = 0;
      w_taken  = 0;
      aw_beats = 0;
      w_count_q  <= 0;
      aw_beats_q <= 0;
    end else begin
      // Accept requests
      if (arvalid && arready) begin
        req_t req;
        req = '{
            0,
            0,
            arid,
            araddr,
            arlen,
            arsize,
            arburst,
            arlock,
            arcache,
            arprot,
            arqos,
            arregion
        };
        check_request("AR", req, ar_expect);
        reads.push_back('{req, 0, cycle + longint'($urandom_range(latency_max, latency_min)), serial
                        });
        serial++;
        ar_count++;
      end
      if (awvalid && awready) begin
        req_t req;
        req = '{
            0,
            0,
            awid,
            awaddr,
            awlen,
            awsize,
            awburst,
            awlock,
            awcache,
            awprot,
            awqos,
            awregion
        };
        check_request("AW", req, aw_expect);
        if (w_expect_loaded && w_expect_beats.size() != 0) begin
          int beats;
          beats = w_expect_beats.pop_front();
          for (int i = 0; i < beats && w_expect.size() != 0; i++) begin
            w_due.push_back(w_expect.pop_front());
          end
        end
        writes.push_back('{req, 0, 0, serial});
        serial++;
        aw_count++;
        aw_beats += longint'(awlen) + 1;
      end
      if (wvalid && wready) begin
        w_fifo.push_back('{wdata, wstrb, wlast});
        w_count++;
      end
      if (link_clear) note_clear();
      aw_rand <= $urandom_range(99) < aw_ready_pct;
      wready <= $urandom_range(99) < w_ready_pct;
      arready <= $urandom_range(99) < ar_ready_pct;
      w_count_q <= w_count;
      aw_beats_q <= aw_beats;

      // Write beats into memory in AW order
      while (writes.size() != 0 && w_fifo.size() != 0) begin
        wbeat_t beat;
        logic [47:0] address;
        beat = w_fifo.pop_front();
        address = beat_addr(
          writes[0].req.addr,
          writes[0].req.len,
          writes[0].req.size,
          writes[0].req.burst,
          writes[0].beat
        );
        write_line(address[47:7], beat.data, beat.strb);
        check_w_beat(beat, w_taken);
        w_taken++;
        if (beat.last !== (writes[0].beat == int'(writes[0].req.len))) begin
          fail($sformatf(
               "write ID %0h addr %0h beat %0d of %0d: WLAST %0b",
               writes[0].req.id,
               writes[0].req.addr,
               writes[0].beat,
               writes[0].req.len + 1,
               beat.last
               ));
        end
        writes[0].beat++;
        if (writes[0].beat > int'(writes[0].req.len)) begin
          b_list.push_back('{writes[0].req.id, region_resp(writes[0].req.addr),
                           cycle + longint'($urandom_range(latency_max, latency_min))});
          void'(writes.pop_front());
        end
      end

      // Read data
      if (rvalid && rready) begin
        foreach (reads[i]) begin
          if (reads[i].serial == r_serial) begin
            reads[i].beat++;
            if (reads[i].beat > int'(reads[i].req.len)) reads.delete(i);
            break;
          end
        end
      end
      if (!rvalid || rready) begin
        automatic int pick;
        automatic int candidates[$];
        automatic bit [255:0] seen_id;
        pick = -1;
        seen_id = '0;
        foreach (reads[i]) begin
          if (!seen_id[reads[i].req.id] && reads[i].ready_at <= cycle) candidates.push_back(i);
          seen_id[reads[i].req.id] = 1'b1;
          if (!interleave) break;
        end
        // Without interleaving a started burst finishes first
        if (candidates.size() != 0 && $urandom_range(99) >= r_gap_pct) begin
          pick = candidates[$urandom_range(candidates.size()-1)];
        end
        if (pick >= 0) begin
          logic [47:0] address;
          address = beat_addr(
            reads[pick].req.addr,
            reads[pick].req.len,
            reads[pick].req.size,
            reads[pick].req.burst,
            reads[pick].beat
          );
          rvalid <= 1'b1;
          rid <= reads[pick].req.id;
          rdata <= read_line(address[47:7]);
          rresp <= region_resp(reads[pick].req.addr);
          rlast <= reads[pick].beat == int'(reads[pick].req.len);
          r_serial = reads[pick].serial;
        end else begin
          rvalid <= 1'b0;
          r_serial = -1;
        end
      end

      // Write response
      if (bvalid && bready) void'(b_list.pop_front());
      if (!bvalid || bready) begin
        automatic int pick;
        automatic int candidates[$];
        automatic bit [255:0] seen_id;
        pick = -1;
        seen_id = '0;
        foreach (b_list[i]) begin
          if (!seen_id[b_list[i].id] && b_list[i].ready_at <= cycle) candidates.push_back(i);
          seen_id[b_list[i].id] = 1'b1;
          if (!b_reorder) break;
        end
        if (candidates.size() != 0 && $urandom_range(99) >= b_gap_pct) begin
          pick = candidates[$urandom_range(candidates.size()-1)];
        end
        if (pick >= 0) begin
          bresp_t chosen;
          chosen = b_list[pick];
          b_list.delete(pick);
          b_list.push_front(chosen);
          bvalid <= 1'b1;
          bid <= chosen.id;
          bresp <= chosen.resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
