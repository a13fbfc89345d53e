// AXI manager BFM

module bry_axi_mgr_bfm
  import bry_tb_pkg::*;
#(
    parameter string Name = "mgr"
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic          awvalid,
    input  logic          awready,
    output logic [   7:0] awid,
    output logic [  47:0] awaddr,
    output logic [   7:0] awlen,
    output logic [   2:0] awsize,
    output logic [   1:0] awburst,
    output logic          awlock,
    output logic [   3:0] awcache,
    output logic [   2:0] awprot,
    output logic [   3:0] awqos,
    output logic [   3:0] awregion,
    output logic          wvalid,
    input  logic          wready,
    output logic [1023:0] wdata,
    output logic [ 127:0] wstrb,
    output logic          wlast,
    input  logic          bvalid,
    output logic          bready,
    input  logic [   7:0] bid,
    input  logic [   1:0] bresp,
    output logic          arvalid,
    input  logic          arready,
    output logic [   7:0] arid,
    output logic [  47:0] araddr,
    output logic [   7:0] arlen,
    output logic [   2:0] arsize,
    output logic [   1:0] arburst,
    output logic          arlock,
    output logic [   3:0] arcache,
    output logic [   2:0] arprot,
    output logic [   3:0] arqos,
    output logic [   3:0] arregion,
    input  logic          rvalid,
    output logic          rready,
    input  logic [   7:0] rid,
    input  logic [1023:0] rdata,
    input  logic [   1:0] rresp,
    input  logic          rlast
);

  typedef struct {
    beat_t data;
    strb_t strb;
    logic  last;
    int    write_index;
    int    phase;
  } wbeat_t;

  // Settings
  int ar_gap_pct = 0;
  int aw_gap_pct = 0;
  int w_gap_pct = 0;
  int rready_pct = 100;
  int bready_pct = 100;
  int max_reads = 1000;
  int max_writes = 1000;
  bit w_may_lead = 0;
  bit enable = 0;
  bit accept_slverr = 0;
  int balance = -1;
  int ar_presented = 0;
  int phase_limit = 32'h7FFF_FFFF;

  // Stimulus
  req_t ar_queue[$];
  req_t aw_queue[$];
  wbeat_t w_queue[$];
  int phase_open[int];
  int last_phase = 0;

  // Expected responses
  beat_t exp_data[$];
  logic [1:0] exp_rresp[$];
  int exp_base[int];
  int exp_beats[int];
  logic [1:0] exp_bresp[int];
  int tag_phase[int];

  // Progress
  int pending_reads[256][$];
  int pending_writes[256][$];
  int beat_count[int];
  int tag_write_index[int];
  int write_done_beats[int];
  int reads_issued = 0;
  int writes_issued = 0;
  int aw_presented = 0;
  int reads_done = 0;
  int writes_done = 0;
  int reads_total = 0;
  int writes_total = 0;
  int reads_loaded = 0;
  int writes_loaded = 0;
  int errors = 0;
  int unexpected = 0;
  int mismatched = 0;
  int slverr_reads = 0;
  int slverr_writes = 0;
  bit failed_tag[int];
  longint cycle = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  longint last_progress = 0;
  int w_index = 0;
  logic failed_read = 1'b0;
  logic failed_write = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d %s: %s", cycle, Name, message);
  endfunction

  // Load stimulus and expectations
  task automatic load(string stim_file, string exp_file);
    int fd;
    string kind;
    req_t req;
    int count;
    int tag;
    int resp;
    int beats;
    logic [127:0] strb;
    beat_t data;
    int write_index = 0;

    reads_loaded  = 0;
    writes_loaded = 0;
    fd = $fopen(stim_file, "r");
    if (fd == 0) begin
      fail({"cannot open ", stim_file});
      return;
    end
    while ($fscanf(
        fd,
        "%s %d %h %h %d %d %d %d %d %h %h %h %h",
        kind,
        req.tag,
        req.id,
        req.addr,
        req.len,
        req.size,
        req.burst,
        req.phase,
        req.lock,
        req.cache,
        req.prot,
        req.qos,
        req.region
    ) == 13) begin
      tag_phase[req.tag] = req.phase;
      if (!phase_open.exists(req.phase)) phase_open[req.phase] = 0;
      phase_open[req.phase]++;
      if (req.phase > last_phase) last_phase = req.phase;
      if (kind == "R") begin
        ar_queue.push_back(req);
        reads_total++;
        reads_loaded++;
      end else begin
        aw_queue.push_back(req);
        tag_write_index[req.tag] = write_index;
        writes_total++;
        writes_loaded++;
        for (int beat = 0; beat <= int'(req.len); beat++) begin
          count = $fscanf(fd, "%s %h %h", kind, strb, data);
          if (count != 3 || kind != "D") fail("bad W beat in stimulus");
          w_queue.push_back('{data, strb, beat == int'(req.len), write_index, req.phase});
        end
        write_index++;
      end
    end
    if (!$feof(fd)) fail({"unparsed line in ", stim_file});
    $fclose(fd);

    fd = $fopen(exp_file, "r");
    if (fd == 0) begin
      fail({"cannot open ", exp_file});
      return;
    end
    while ($fscanf(
        fd, "%s %d %d", kind, tag, beats
    ) == 3) begin
      if (kind == "RX") begin
        exp_base[tag]  = exp_data.size();
        exp_beats[tag] = beats;
        for (int beat = 0; beat < beats; beat++) begin
          count = $fscanf(fd, "%s %d %h", kind, resp, data);
          if (count != 3 || kind != "E") fail("bad expected beat");
          exp_data.push_back(data);
          exp_rresp.push_back(2'(resp));
        end
      end else begin
        exp_bresp[tag] = 2'(beats);
      end
    end
    if (!$feof(fd)) fail({"unparsed line in ", exp_file});
    $fclose(fd);
    $display("%s: loaded %0d reads, %0d writes, %0d W beats, %0d expected R beats", Name,
             reads_total, writes_total, w_queue.size(), exp_data.size());
  endtask

  function automatic bit phase_ready(int phase);
    if (phase > phase_limit) return 0;
    for (int earlier = 0; earlier < phase; earlier++) begin
      if (phase_open.exists(earlier) && phase_open[earlier] != 0) return 0;
    end
    return 1;
  endfunction

  // Reads and writes issued one for one, within the balance
  function automatic bit read_turn();
    return balance < 0 || aw_queue.size() == 0 || ar_presented <= aw_presented + balance;
  endfunction

  function automatic bit write_turn();
    return balance < 0 || ar_queue.size() == 0 || aw_presented <= ar_presented + balance;
  endfunction

  function automatic void complete(int tag);
    phase_open[tag_phase[tag]]--;
    last_progress = cycle;
  endfunction

  function automatic bit all_done();
    return reads_done == reads_total && writes_done == writes_total;
  endfunction

  // Final check: nothing missing, nothing left over
  function automatic void check_done();
    if (!all_done()) begin
      fail($sformatf(
           "missing responses: reads %0d of %0d, writes %0d of %0d",
           reads_done,
           reads_total,
           writes_done,
           writes_total
           ));
    end
    if (w_queue.size() != 0) fail($sformatf("%0d W beats never accepted", w_queue.size()));
  endfunction

  function automatic int count_below(int values[$], int limit);
    int count;
    count = 0;
    foreach (values[i]) if (values[i] < limit) count++;
    return count;
  endfunction

  // Drop the requests of one phase that were never presented
  function automatic int drop_unpresented(int phase);
    req_t ar_kept[$];
    req_t aw_kept[$];
    wbeat_t w_kept[$];
    int dropped;
    int gone[$];
    dropped = 0;
    foreach (ar_queue[i]) begin
      if (ar_queue[i].phase == phase && !(i == 0 && arvalid)) begin
        phase_open[phase]--;
        reads_total--;
        dropped++;
      end else begin
        ar_kept.push_back(ar_queue[i]);
      end
    end
    foreach (aw_queue[i]) begin
      if (aw_queue[i].phase == phase && !(i == 0 && awvalid)) begin
        phase_open[phase]--;
        writes_total--;
        dropped++;
        gone.push_back(tag_write_index[aw_queue[i].tag]);
      end else begin
        aw_kept.push_back(aw_queue[i]);
      end
    end
    foreach (w_queue[i]) begin
      if (w_queue[i].phase != phase || w_queue[i].write_index < aw_presented) begin
        w_kept.push_back(w_queue[i]);
      end
    end
    // Renumber later writes so that their W beats still follow their own AW
    foreach (w_kept[i]) w_kept[i].write_index -= count_below(gone, w_kept[i].write_index);
    foreach (tag_write_index[tag]) begin
      tag_write_index[tag] -= count_below(gone, tag_write_index[tag]);
    end
    ar_queue = ar_kept;
    aw_queue = aw_kept;
    w_queue  = w_kept;
    return dropped;
  endfunction

  // Drive requests
  always @(posedge clk) begin
    cycle <= cycle + 1;
    failed_read <= 1'b0;
    failed_write <= 1'b0;
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      // Address read
      if (arvalid && arready) begin
        pending_reads[arid].push_back(ar_queue[0].tag);
        beat_count[ar_queue[0].tag] = 0;
        void'(ar_queue.pop_front());
        reads_issued++;
      end
      if (!arvalid || arready) begin
        if (enable && read_turn() && ar_queue.size() != 0 && phase_ready(
                ar_queue[0].phase
            ) && reads_issued - reads_done < max_reads && $urandom_range(
                99
            ) >= ar_gap_pct) begin
          arvalid <= 1'b1;
          ar_presented++;
          arid <= ar_queue[0].id;
          araddr <= ar_queue[0].addr;
          arlen <= ar_queue[0].len;
          arsize <= ar_queue[0].size;
          arburst <= ar_queue[0].burst;
          arlock <= ar_queue[0].lock;
          arcache <= ar_queue[0].cache;
          arprot <= ar_queue[0].prot;
          arqos <= ar_queue[0].qos;
          arregion <= ar_queue[0].region;
        end else begin
          arvalid <= 1'b0;
        end
      end

      // Address write
      if (awvalid && awready) begin
        pending_writes[awid].push_back(aw_queue[0].tag);
        void'(aw_queue.pop_front());
        writes_issued++;
      end
      if (!awvalid || awready) begin
        if (enable && write_turn() && aw_queue.size() != 0 && phase_ready(
                aw_queue[0].phase
            ) && writes_issued - writes_done < max_writes && $urandom_range(
                99
            ) >= aw_gap_pct) begin
          awvalid <= 1'b1;
          awid <= aw_queue[0].id;
          awaddr <= aw_queue[0].addr;
          awlen <= aw_queue[0].len;
          awsize <= aw_queue[0].size;
          awburst <= aw_queue[0].burst;
          awlock <= aw_queue[0].lock;
          awcache <= aw_queue[0].cache;
          awprot <= aw_queue[0].prot;
          awqos <= aw_queue[0].qos;
          awregion <= aw_queue[0].region;
          aw_presented++;
        end else begin
          awvalid <= 1'b0;
        end
      end

      // Write data, in AW order, never ahead of its AW unless allowed
      if (wvalid && wready) begin
        w_beats++;
        if (w_queue[0].last) write_done_beats[w_queue[0].write_index] = 1;
        void'(w_queue.pop_front());
      end
      if (!wvalid || wready) begin
        if (enable && w_queue.size() != 0 && phase_ready(
                w_queue[0].phase
            ) && (w_queue[0].write_index < aw_presented ||
                  (w_may_lead && w_queue[0].write_index == aw_presented)) && $urandom_range(
                99
            ) >= w_gap_pct) begin
          wvalid <= 1'b1;
          wdata  <= w_queue[0].data;
          wstrb  <= w_queue[0].strb;
          wlast  <= w_queue[0].last;
        end else begin
          wvalid <= 1'b0;
        end
      end

      // Read data
      if (rvalid && rready) begin
        r_beats++;
        if (pending_reads[rid].size() == 0) begin
          unexpected++;
          fail($sformatf("unexpected R beat with ID %0h", rid));
        end else begin
          int tag;
          int beat;
          int index;
          tag   = pending_reads[rid][0];
          beat  = beat_count[tag];
          index = exp_base[tag] + beat;
          // After a link failure the rest of a read may complete as SLVERR
          if (accept_slverr && rresp === SLVERR && exp_rresp[index] !== SLVERR) begin
            if (!failed_tag.exists(tag)) slverr_reads++;
            failed_tag[tag] = 1;
            failed_read <= 1'b1;
            if (rdata !== '0) begin
              fail($sformatf(
                   "read tag %0d ID %0h beat %0d: local SLVERR with data %s",
                   tag,
                   rid,
                   beat,
                   hex_head(
                       rdata
                   )
                   ));
            end
          end else if (failed_tag.exists(tag)) begin
            fail(
                $sformatf(
                "read tag %0d ID %0h beat %0d: resp %0d after an SLVERR beat", tag, rid, beat, rresp
                ));
          end else if (rdata !== exp_data[index] || rresp !== exp_rresp[index]) begin
            mismatched++;
            fail($sformatf(
                 "read tag %0d ID %0h beat %0d: expected resp %0d data %s, seen resp %0d data %s",
                 tag,
                 rid,
                 beat,
                 exp_rresp[index],
                 hex_head(
                     exp_data[index]
                 ),
                 rresp,
                 hex_head(
                     rdata
                 )
                 ));
          end
          if (rlast !== (beat == exp_beats[tag] - 1)) begin
            fail($sformatf(
                 "read tag %0d ID %0h beat %0d of %0d: RLAST %0b",
                 tag,
                 rid,
                 beat,
                 exp_beats[tag],
                 rlast
                 ));
          end
          beat_count[tag] = beat + 1;
          if (rlast || beat + 1 == exp_beats[tag]) begin
            void'(pending_reads[rid].pop_front());
            reads_done++;
            complete(tag);
          end
        end
      end
      rready <= $urandom_range(99) < rready_pct;

      // Write response
      if (bvalid && bready) begin
        if (pending_writes[bid].size() == 0) begin
          unexpected++;
          fail($sformatf("unexpected B with ID %0h", bid));
        end else begin
          int tag;
          tag = pending_writes[bid].pop_front();
          if (accept_slverr && bresp === SLVERR && exp_bresp[tag] !== SLVERR) begin
            slverr_writes++;
            failed_write <= 1'b1;
          end else if (bresp !== exp_bresp[tag]) begin
            fail($sformatf(
                 "write tag %0d ID %0h: expected BRESP %0d, seen %0d",
                 tag,
                 bid,
                 exp_bresp[tag],
                 bresp
                 ));
          end
          if (!write_done_beats.exists(tag_write_index[tag])) begin
            fail($sformatf("write tag %0d ID %0h: B before its WLAST", tag, bid));
          end
          writes_done++;
          complete(tag);
        end
      end
      bready <= $urandom_range(99) < bready_pct;
    end
  end

  // Link failure completions of requests that the model expects to succeed
  c_failed_read :
  cover property (@(posedge clk) failed_read);
  c_failed_write :
  cover property (@(posedge clk) failed_write);

endmodule
