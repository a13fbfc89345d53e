// Bound checker for the AXI subordinate port

module bry_axi_sub_sva #(
    parameter int unsigned MaxOutstanding = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axi_awvalid,
    input logic                      s_axi_awready,
    input logic [  bry_pkg::IdW-1:0] s_axi_awid,
    input logic                      s_axi_wvalid,
    input logic                      s_axi_wready,
    input logic                      s_axi_wlast,
    input logic                      s_axi_bvalid,
    input logic                      s_axi_bready,
    input logic [  bry_pkg::IdW-1:0] s_axi_bid,
    input logic [               1:0] s_axi_bresp,
    input logic                      s_axi_arvalid,
    input logic                      s_axi_arready,
    input logic [  bry_pkg::IdW-1:0] s_axi_arid,
    input logic [ bry_pkg::LenW-1:0] s_axi_arlen,
    input logic                      s_axi_rvalid,
    input logic                      s_axi_rready,
    input logic [  bry_pkg::IdW-1:0] s_axi_rid,
    input logic [bry_pkg::DataW-1:0] s_axi_rdata,
    input logic [               1:0] s_axi_rresp,
    input logic                      s_axi_rlast
);

  import bry_pkg::*;

  localparam int unsigned Ids = 2 ** IdW;

  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic        ar_fire;
  logic        r_fire;

  // Reference state rebuilt from the port handshakes
  int unsigned read_len_q       [Ids] [$];
  int unsigned read_beat        [Ids];
  int unsigned reads_total;
  int unsigned write_ids_q      [  $];
  int unsigned writes_open      [Ids];
  int unsigned writes_wlast     [Ids];
  int unsigned writes_total;
  int unsigned aw_count;
  int unsigned w_burst_count;

  logic        burst_done;
  int unsigned burst_id;
  logic        read_known;
  logic        rlast_expected;
  logic        write_answerable;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  // Follow reads per ID in AR order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < Ids; id++) begin
        read_len_q[id].delete();
        read_beat[id] <= 0;
      end
      reads_total <= 0;
    end else begin
      if (r_fire && read_len_q[s_axi_rid].size() != 0) begin
        if (s_axi_rlast) begin
          void'(read_len_q[s_axi_rid].pop_front());
          read_beat[s_axi_rid] <= 0;
        end else begin
          read_beat[s_axi_rid] <= read_beat[s_axi_rid] + 1;
        end
      end
      if (ar_fire) begin
        read_len_q[s_axi_arid].push_back(int'(s_axi_arlen));
      end
      reads_total <= reads_total + (ar_fire ? 1 : 0) - ((r_fire && s_axi_rlast) ? 1 : 0);
    end
  end

  // Follow writes, W bursts complete in AW order and B per ID after WLAST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ids_q.delete();
      for (int id = 0; id < Ids; id++) begin
        writes_open[id]  <= 0;
        writes_wlast[id] <= 0;
      end
      writes_total <= 0;
      aw_count <= 0;
      w_burst_count <= 0;
    end else begin
      if (aw_fire) begin
        write_ids_q.push_back(int'(s_axi_awid));
        aw_count <= aw_count + 1;
      end
      if (burst_done) begin
        void'(write_ids_q.pop_front());
        w_burst_count <= w_burst_count + 1;
      end
      for (int id = 0; id < Ids; id++) begin
        writes_open[id] <= writes_open[id] + ((aw_fire && s_axi_awid == IdW'(id)) ? 1 : 0)
            - ((b_fire && s_axi_bid == IdW'(id)) ? 1 : 0);
        writes_wlast[id] <= writes_wlast[id] + ((burst_done && burst_id == id) ? 1 : 0)
            - ((b_fire && s_axi_bid == IdW'(id) && writes_wlast[id] != 0) ? 1 : 0);
      end
      writes_total <= writes_total + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
    end
  end

  // Expected RLAST and answerable IDs
  always_comb begin
    burst_done = w_fire && s_axi_wlast && write_ids_q.size() != 0;
    burst_id = (write_ids_q.size() != 0) ? write_ids_q[0] : 0;
    read_known = read_len_q[s_axi_rid].size() != 0;
    rlast_expected = read_known && (read_beat[s_axi_rid] == read_len_q[s_axi_rid][0]);
    write_answerable = writes_open[s_axi_bid] != 0 && writes_wlast[s_axi_bid] != 0;
  end

  // R and B hold VALID and payload until READY
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  // R only for an outstanding read, RLAST exactly on its last beat
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> read_known);
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rlast == rlast_expected);

  // B only for an outstanding write whose WLAST was accepted
  a_b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> write_answerable);

  // W only after the AW of its burst
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> aw_count > w_burst_count);

  // Outstanding counts within the tables
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_total <= MaxOutstanding);
  a_writes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) writes_total <= MaxOutstanding);

  // Keep the response fields of the last cycle in flops
  logic             rst_n_q;
  logic [IdW+2-1:0] b_fields_q;
  logic [IdW+3-1:0] r_fields_q;
  logic [IdW+2-1:0] b_fields;
  logic [IdW+3-1:0] r_fields;

  assign b_fields = {s_axi_bresp, s_axi_bid};
  assign r_fields = {s_axi_rlast, s_axi_rresp, s_axi_rid};

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    b_fields_q <= b_fields;
    r_fields_q <= r_fields;
  end

  // Leave reset with zero response fields, and change them only with VALID.
  // A two-state simulator has no X, so these stand in for the gate-level
  // check that the fields are known: a field that is not reset, or that
  // follows a RAM read while VALID is low, shows up here from random state.
  a_b_reset_value :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> b_fields == '0);
  a_r_reset_value :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> r_fields == '0);
  a_b_idle_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !s_axi_bvalid |-> b_fields == b_fields_q);
  a_r_idle_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !s_axi_rvalid |-> r_fields == r_fields_q);

  // Nothing moves in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

endmodule

bind bry_axi_sub bry_axi_sub_sva #(.MaxOutstanding(MaxOutstanding)) u_sva (.*);
