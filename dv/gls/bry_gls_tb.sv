// Gate-level bench of two netlists joined through their PHY ports

`timescale 1ns / 1ps

module bry_gls_tb;

  localparam int ResetCycles = 16;
  localparam int PollLimit = 2000;
  localparam int Reads = 4;
  localparam int ReadLen = 15;
  localparam int ReadTimeout = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [1023:0] a_tx_data, b_tx_data, a_rx_data, b_rx_data;
  logic a_tx_valid, b_tx_valid, a_rx_valid, b_rx_valid;
  logic a_tx_sos, b_tx_sos, a_rx_sos, b_rx_sos;

  bry_gls_side #(
      .Name("a")
  ) u_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .phy_tx_data (a_tx_data),
      .phy_tx_valid(a_tx_valid),
      .phy_tx_sos  (a_tx_sos),
      .phy_rx_data (a_rx_data),
      .phy_rx_valid(a_rx_valid),
      .phy_rx_sos  (a_rx_sos)
  );

  bry_gls_side #(
      .Name("b")
  ) u_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .phy_tx_data (b_tx_data),
      .phy_tx_valid(b_tx_valid),
      .phy_tx_sos  (b_tx_sos),
      .phy_rx_data (b_rx_data),
      .phy_rx_valid(b_rx_valid),
      .phy_rx_sos  (b_rx_sos)
  );

  // Join the lanes with one register stage each way
  always @(posedge clk) begin
    #1;
    a_rx_data  <= b_tx_data;
    a_rx_valid <= b_tx_valid === 1'b1;
    a_rx_sos   <= b_tx_sos === 1'b1;
    b_rx_data  <= a_tx_data;
    b_rx_valid <= a_tx_valid === 1'b1;
    b_rx_sos   <= a_tx_sos === 1'b1;
  end

  int a_cycles, b_cycles, start, errors;
  logic [47:0] base;

  initial begin
    $display("gls: reset for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Bring up both sides together
    $display("gls: training both links");
    fork
      u_a.bring_up(PollLimit, a_cycles);
      u_b.bring_up(PollLimit, b_cycles);
    join

    // Read from A's subordinate port, served by B's manager port
    $display("gls: %0d reads of %0d beats from a to b", Reads, ReadLen + 1);
    start = cycle;
    for (int i = 0; i < Reads; i++) begin
      base = 48'h1234_5600_0000 + i * 48'h1_0000;
      u_a.read(8'(i + 1), base, 8'(ReadLen));
    end
    while (u_a.beats < Reads * (ReadLen + 1) && cycle - start < ReadTimeout) @(posedge clk);
    $display("gls: %0d of %0d R beats checked after %0d cycles", u_a.beats, Reads * (ReadLen + 1),
             cycle - start);
    if (u_a.beats != Reads * (ReadLen + 1)) u_a.error("R beats missing");

    // Report the two checks apart
    if (u_a.unknown + u_b.unknown == 0) begin
      $display("gls: control outputs known after reset: PASS");
    end else begin
      $display("gls: control outputs known after reset: FAIL, %0d port-cycles unknown",
               u_a.unknown + u_b.unknown);
    end
    if (u_a.errors + u_b.errors == 0) begin
      $display("gls: bring-up and reads: PASS");
    end else begin
      $display("gls: bring-up and reads: FAIL with %0d errors", u_a.errors + u_b.errors);
    end

    errors = u_a.errors + u_b.errors + u_a.unknown + u_b.unknown;
    if (errors == 0) begin
      $display("gls: PASS at cycle %0d", cycle);
    end else begin
      $display("gls: FAIL with %0d errors at cycle %0d", errors, cycle);
    end
    $finish;
  end

endmodule
