// APB manager BFM

module bry_apb_bfm #(
    parameter string Name = "apb"
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int ReadyLimit = 16;

  // Result of the last access
  logic last_err;
  int   last_wait;
  bit   timed_out;
  bit   poll_ok;
  int   errors = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic access (input logic [11:0] addr, input logic write, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata);
    // Setup phase
    @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= data;
    pstrb <= strb;
    pprot <= 3'b000;
    psel <= 1'b1;
    penable <= 1'b0;

    // Access phase until PREADY
    @(posedge clk);
    penable <= 1'b1;
    last_wait = 0;
    timed_out = 0;
    do begin
      @(posedge clk);
      if (!pready) last_wait++;
    end while (!pready && last_wait < ReadyLimit);
    if (!pready) begin
      timed_out = 1;
      errors++;
      $display("ERROR %t %s: no PREADY for %0h", $time, Name, addr);
    end
    rdata = prdata;
    last_err = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (addr, 1'b1, data, strb, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    access (addr, 1'b0, '0, 4'h0, data);
  endtask

  // Wait until every bit of mask reads as one
  task automatic apb_poll(input logic [11:0] addr, input logic [31:0] mask,
                          input int limit = 100000);
    logic [31:0] data;
    int polls;
    poll_ok = 0;
    polls   = 0;
    while (!poll_ok && polls < limit) begin
      apb_read(addr, data);
      poll_ok = (data & mask) == mask;
      polls++;
    end
  endtask

endmodule
