// One netlist instance with its AXI, APB and X checks

`timescale 1ns / 1ps

module bry_gls_side
  import bry_regs_pkg::*;
#(
    parameter string Name = "a"
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic [1023:0] phy_tx_data,
    output logic          phy_tx_valid,
    output logic          phy_tx_sos,
    input  logic [1023:0] phy_rx_data,
    input  logic          phy_rx_valid,
    input  logic          phy_rx_sos
);

  localparam int DataW = 1024;
  localparam int AddrW = 48;
  localparam int IdW = 8;
  localparam int BeatBytes = DataW / 8;
  localparam int TrainDelay = 24;

  // Subordinate port, driven by the read issuer
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_bvalid, s_bready;
  logic [IdW-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid, s_arready;
  logic [IdW-1:0] s_arid;
  logic [AddrW-1:0] s_araddr;
  logic [7:0] s_arlen;
  logic s_rvalid, s_rready, s_rlast;
  logic [IdW-1:0] s_rid;
  logic [DataW-1:0] s_rdata;
  logic [1:0] s_rresp;

  // Manager port, answered by the memory model
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic [IdW-1:0] m_awid;
  logic [AddrW-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize, m_awprot;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache, m_awqos, m_awregion;
  logic [  DataW-1:0] m_wdata;
  logic [DataW/8-1:0] m_wstrb;
  logic m_arvalid, m_arready;
  logic [IdW-1:0] m_arid;
  logic [AddrW-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize, m_arprot;
  logic [1:0] m_arburst;
  logic m_arlock;
  logic [3:0] m_arcache, m_arqos, m_arregion;
  logic m_rvalid, m_rready, m_rlast;
  logic [IdW-1:0] m_rid;
  logic [DataW-1:0] m_rdata;

  // APB and PHY training
  logic [11:0] paddr;
  logic psel, penable, pwrite;
  logic [31:0] pwdata, prdata;
  logic pready, pslverr;
  logic train_req, train_done;

  bry_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (s_awvalid),
      .s_axi_awready (s_awready),
      .s_axi_awid    ('0),
      .s_axi_awaddr  ('0),
      .s_axi_awlen   ('0),
      .s_axi_awsize  (3'd7),
      .s_axi_awburst (2'd1),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache ('0),
      .s_axi_awprot  ('0),
      .s_axi_awqos   ('0),
      .s_axi_awregion('0),
      .s_axi_wvalid  (s_wvalid),
      .s_axi_wready  (s_wready),
      .s_axi_wdata   ('0),
      .s_axi_wstrb   ('1),
      .s_axi_wlast   (1'b1),
      .s_axi_bvalid  (s_bvalid),
      .s_axi_bready  (s_bready),
      .s_axi_bid     (s_bid),
      .s_axi_bresp   (s_bresp),
      .s_axi_arvalid (s_arvalid),
      .s_axi_arready (s_arready),
      .s_axi_arid    (s_arid),
      .s_axi_araddr  (s_araddr),
      .s_axi_arlen   (s_arlen),
      .s_axi_arsize  (3'd7),
      .s_axi_arburst (2'd1),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache ('0),
      .s_axi_arprot  ('0),
      .s_axi_arqos   ('0),
      .s_axi_arregion('0),
      .s_axi_rvalid  (s_rvalid),
      .s_axi_rready  (s_rready),
      .s_axi_rid     (s_rid),
      .s_axi_rdata   (s_rdata),
      .s_axi_rresp   (s_rresp),
      .s_axi_rlast   (s_rlast),
      .m_axi_awvalid (m_awvalid),
      .m_axi_awready (m_awready),
      .m_axi_awid    (m_awid),
      .m_axi_awaddr  (m_awaddr),
      .m_axi_awlen   (m_awlen),
      .m_axi_awsize  (m_awsize),
      .m_axi_awburst (m_awburst),
      .m_axi_awlock  (m_awlock),
      .m_axi_awcache (m_awcache),
      .m_axi_awprot  (m_awprot),
      .m_axi_awqos   (m_awqos),
      .m_axi_awregion(m_awregion),
      .m_axi_wvalid  (m_wvalid),
      .m_axi_wready  (m_wready),
      .m_axi_wdata   (m_wdata),
      .m_axi_wstrb   (m_wstrb),
      .m_axi_wlast   (m_wlast),
      .m_axi_bvalid  (m_bvalid),
      .m_axi_bready  (m_bready),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_arvalid (m_arvalid),
      .m_axi_arready (m_arready),
      .m_axi_arid    (m_arid),
      .m_axi_araddr  (m_araddr),
      .m_axi_arlen   (m_arlen),
      .m_axi_arsize  (m_arsize),
      .m_axi_arburst (m_arburst),
      .m_axi_arlock  (m_arlock),
      .m_axi_arcache (m_arcache),
      .m_axi_arprot  (m_arprot),
      .m_axi_arqos   (m_arqos),
      .m_axi_arregion(m_arregion),
      .m_axi_rvalid  (m_rvalid),
      .m_axi_rready  (m_rready),
      .m_axi_rid     (m_rid),
      .m_axi_rdata   (m_rdata),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (m_rlast),
      .apb_paddr     (paddr),
      .apb_psel      (psel),
      .apb_penable   (penable),
      .apb_pwrite    (pwrite),
      .apb_pwdata    (pwdata),
      .apb_pstrb     (4'hF),
      .apb_pprot     (3'b000),
      .apb_prdata    (prdata),
      .apb_pready    (pready),
      .apb_pslverr   (pslverr),
      .phy_train_req (train_req),
      .phy_train_done(train_done),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_sos    (phy_tx_sos),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_sos    (phy_rx_sos)
  );

  int errors = 0;
  int beats = 0;

  // Fill a beat from its address. The memory model and the read checker both
  // call this, so read data is checked against the bench, not the design.
  function automatic logic [DataW-1:0] pattern(input logic [AddrW-1:0] addr);
    logic [31:0] word;
    for (int i = 0; i < DataW / 32; i++) begin
      word = addr[31:0] * 32'h9E3779B1 + addr[47:32] + i * 32'h85EBCA6B;
      pattern[i*32+:32] = word ^ (word >> 15);
    end
  endfunction

  task automatic error(input string text);
    errors++;
    $display("gls %s: FAIL %s", Name, text);
  endtask

  // Capture the outputs before each rising edge
  logic m_ar_fire, m_r_fire, s_ar_fire;
  logic [IdW-1:0] m_arid_q;
  logic [AddrW-1:0] m_araddr_q;
  logic [7:0] m_arlen_q;
  logic [2:0] m_arsize_q;
  logic [1:0] m_arburst_q;
  logic s_r_seen;
  logic [IdW-1:0] s_rid_q;
  logic [DataW-1:0] s_rdata_q;
  logic [1:0] s_rresp_q;
  logic s_rlast_q;
  always @(negedge clk) begin
    m_ar_fire <= m_arvalid === 1'b1 && m_arready;
    m_arid_q <= m_arid;
    m_araddr_q <= m_araddr;
    m_arlen_q <= m_arlen;
    m_arsize_q <= m_arsize;
    m_arburst_q <= m_arburst;
    m_r_fire <= m_rvalid && m_rready === 1'b1;
    s_ar_fire <= s_arvalid && s_arready === 1'b1;
    s_r_seen <= s_rvalid === 1'b1 && s_rready;
    s_rid_q <= s_rid;
    s_rdata_q <= s_rdata;
    s_rresp_q <= s_rresp;
    s_rlast_q <= s_rlast;
    if (rst_n && (m_awvalid !== 1'b0 || m_wvalid !== 1'b0 || s_bvalid !== 1'b0)) begin
      error("write channel active in a read-only test");
    end
  end

  // Check every control output in the first cycles after reset
  int since_reset = 0;
  int checked = 0;
  string checked_list = "";
  always @(negedge clk) begin
    since_reset <= rst_n ? since_reset + 1 : 0;
    if (rst_n && since_reset < 8) begin
      check_known("s_axi_awready", s_awready);
      check_known("s_axi_wready", s_wready);
      check_known("s_axi_bvalid", s_bvalid);
      check_known("s_axi_bresp", ^s_bresp);
      check_known("s_axi_arready", s_arready);
      check_known("s_axi_rvalid", s_rvalid);
      check_known("s_axi_rresp", ^s_rresp);
      check_known("s_axi_rlast", s_rlast);
      check_known("m_axi_awvalid", m_awvalid);
      check_known("m_axi_awlen", ^m_awlen);
      check_known("m_axi_awsize", ^m_awsize);
      check_known("m_axi_awburst", ^m_awburst);
      check_known("m_axi_awlock", m_awlock);
      check_known("m_axi_awcache", ^m_awcache);
      check_known("m_axi_awprot", ^m_awprot);
      check_known("m_axi_awqos", ^m_awqos);
      check_known("m_axi_awregion", ^m_awregion);
      check_known("m_axi_wvalid", m_wvalid);
      check_known("m_axi_wstrb", ^m_wstrb);
      check_known("m_axi_wlast", m_wlast);
      check_known("m_axi_bready", m_bready);
      check_known("m_axi_arvalid", m_arvalid);
      check_known("m_axi_arlen", ^m_arlen);
      check_known("m_axi_arsize", ^m_arsize);
      check_known("m_axi_arburst", ^m_arburst);
      check_known("m_axi_arlock", m_arlock);
      check_known("m_axi_arcache", ^m_arcache);
      check_known("m_axi_arprot", ^m_arprot);
      check_known("m_axi_arqos", ^m_arqos);
      check_known("m_axi_arregion", ^m_arregion);
      check_known("m_axi_rready", m_rready);
      check_known("apb_pready", pready);
      check_known("apb_pslverr", pslverr);
      check_known("phy_train_req", train_req);
      check_known("phy_tx_valid", phy_tx_valid);
      check_known("phy_tx_sos", phy_tx_sos);
    end
    if (rst_n && since_reset == 8) begin
      $display("gls %s: %0d control outputs checked for X in the 8 cycles after reset: %s", Name,
               checked, checked_list);
    end
  end

  // Count every miss and name each port once
  int unknown = 0;
  task automatic check_known(input string port, input logic value);
    if (since_reset == 0) begin
      if (checked == 0) checked_list = port;
      else checked_list = {checked_list, " ", port};
      checked++;
    end
    if (value === 1'bx || value === 1'bz) begin
      unknown++;
      if (since_reset == 0) $display("gls %s: FAIL %s unknown after reset", Name, port);
    end
  endtask

  // Drop train done on each new train request and raise it a while later
  int   train_count = 0;
  logic train_req_q = 1'b0;
  always @(posedge clk) begin
    #1;
    train_req_q <= train_req === 1'b1;
    if (!rst_n) begin
      train_done <= 1'b0;
      train_count = 0;
    end else if (train_req === 1'b1 && !train_req_q) begin
      train_done <= 1'b0;
      train_count = TrainDelay;
    end else if (train_count > 0) begin
      train_count--;
      if (train_count == 0) train_done <= 1'b1;
    end
  end

  // Memory model on the manager port, one burst at a time in AR order
  logic [AddrW-1:0] ar_addr[64];
  logic [IdW-1:0] ar_id[64];
  logic [7:0] ar_len[64];
  int ar_head = 0;
  int ar_tail = 0;
  int r_beat = 0;
  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      m_rvalid <= 1'b0;
      ar_head = 0;
      ar_tail = 0;
      r_beat  = 0;
    end else begin
      if (m_ar_fire) begin
        if (m_arsize_q !== 3'd7 || m_arburst_q !== 2'd1) begin
          error("AR at the manager port is not full-width INCR");
        end
        ar_addr[ar_tail%64] = m_araddr_q;
        ar_id[ar_tail%64]   = m_arid_q;
        ar_len[ar_tail%64]  = m_arlen_q;
        ar_tail++;
      end
      if (m_r_fire) begin
        r_beat++;
        if (r_beat > ar_len[ar_head%64]) begin
          r_beat = 0;
          ar_head++;
        end
      end
      m_rvalid <= ar_head != ar_tail;
      m_rid <= ar_id[ar_head%64];
      m_rdata <= pattern(ar_addr[ar_head%64] + r_beat * BeatBytes);
      m_rlast <= r_beat == ar_len[ar_head%64];
    end
  end

  assign m_arready = 1'b1;
  assign m_awready = 1'b1;
  assign m_wready  = 1'b1;
  assign m_bvalid  = 1'b0;
  assign s_rready  = 1'b1;
  assign s_bready  = 1'b1;
  assign s_awvalid = 1'b0;
  assign s_wvalid  = 1'b0;

  // Expected reads at the subordinate port, one slot per ID
  logic [AddrW-1:0] exp_addr[256];
  logic [7:0] exp_len[256];
  int exp_beat[256];
  logic exp_open[256];
  initial begin
    for (int i = 0; i < 256; i++) exp_open[i] = 1'b0;
  end

  always @(posedge clk) begin
    #1;
    if (rst_n && s_r_seen) begin
      if (!exp_open[s_rid_q]) begin
        error($sformatf("R beat for ID %0d with no read open", s_rid_q));
      end else begin
        if (s_rdata_q !== pattern(exp_addr[s_rid_q] + exp_beat[s_rid_q] * BeatBytes)) begin
          error($sformatf("ID %0d beat %0d data mismatch", s_rid_q, exp_beat[s_rid_q]));
        end
        if (s_rresp_q !== 2'b00)
          error($sformatf("ID %0d beat %0d RRESP %b", s_rid_q, exp_beat[s_rid_q], s_rresp_q));
        if (s_rlast_q !== (exp_beat[s_rid_q] == exp_len[s_rid_q])) begin
          error($sformatf("ID %0d beat %0d RLAST %b", s_rid_q, exp_beat[s_rid_q], s_rlast_q));
        end
        beats++;
        exp_beat[s_rid_q]++;
        if (exp_beat[s_rid_q] > exp_len[s_rid_q]) exp_open[s_rid_q] = 1'b0;
      end
    end
  end

  // Issue one read and open its expected slot
  task automatic read(input logic [IdW-1:0] id, input logic [AddrW-1:0] addr,
                      input logic [7:0] len);
    @(posedge clk);
    #1;
    exp_addr[id] = addr;
    exp_len[id]  = len;
    exp_beat[id] = 0;
    exp_open[id] = 1'b1;
    s_arvalid <= 1'b1;
    s_arid <= id;
    s_araddr <= addr;
    s_arlen <= len;
    do @(posedge clk); while (!s_ar_fire);
    #1;
    s_arvalid <= 1'b0;
  endtask

  // APB access, one at a time
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    @(posedge clk);
    #1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    #1;
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    rdata = prdata;
    if (pslverr !== 1'b0) error($sformatf("PSLVERR on address 0x%03h", addr));
    @(posedge clk);
    #1;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Enable training and poll for LINK_UP
  task automatic bring_up(input int limit, output int cycles);
    logic [31:0] data;
    int start;
    start = $time;
    apb(1'b1, CTRL, TRAIN_EN, data);
    data = 0;
    for (int i = 0; i < limit && (data & LINK_UP) == 0; i++) begin
      apb(1'b0, STATUS, 0, data);
    end
    cycles = ($time - start) / 10;
    if ((data & LINK_UP) == 0) begin
      error($sformatf("no LINK_UP after %0d polls, STATUS 0x%08h", limit, data));
    end else begin
      $display("gls %s: LINK_UP after about %0d cycles, STATUS 0x%08h", Name, cycles, data);
    end
    apb(1'b0, ERR_CNT, 0, data);
    if (data !== 0) error($sformatf("ERR_CNT 0x%08h after bring-up", data));
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_arvalid = 1'b0;
    s_arid = '0;
    s_araddr = '0;
    s_arlen = '0;
  end

endmodule
