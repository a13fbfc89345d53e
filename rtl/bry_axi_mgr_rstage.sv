// R staging with a four-entry lookahead

module bry_axi_mgr_rstage #(
    parameter  int unsigned Depth  = bry_pkg::StageBeats,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  push,
    input  bry_pkg::r_side_t                      push_side,
    input  logic             [bry_pkg::DataW-1:0] push_data,
    output logic                                  full,
    output logic             [        CountW-1:0] count,
           bry_rstage_if.src                      stage
);

  import bry_pkg::*;

  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] rd_addr;
  logic [CountW-1:0] count_q;
  r_side_t [Depth-1:0] side_q;
  logic [DataW-1:0] ram_data;
  logic [DataW-1:0] bypass_data_q;
  logic bypass_q;
  logic pop;

  assign pop = stage.pop && (count_q != '0);
  assign count = count_q;
  assign full = (count_q == CountW'(Depth));

  // Read the next head every cycle
  //
  // The RAM read for the next cycle's head is issued with the pop, so that
  // entry 1 is the head right after a pop. A head written in the same cycle
  // comes from the bypass register instead of the RAM.
  assign rd_addr = pop ? rd_ptr + 1'b1 : rd_ptr;

  bry_ram_1r1w #(
      .Depth(Depth),
      .Width(DataW)
  ) u_data (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(push_data),
      .rd_en  (1'b1),
      .rd_addr(rd_addr),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= push && (wr_ptr == rd_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      bypass_data_q <= push_data;
    end
  end

  // Advance pointers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      side_q[wr_ptr] <= push_side;
    end
  end

  // Present the lookahead
  always_comb begin
    for (int k = 0; k < MaxMsgBeats; k++) begin
      stage.valid[k] = (count_q > CountW'(k));
      stage.side[k]  = side_q[rd_ptr+PtrW'(k)];
    end
  end

  assign stage.data = bypass_q ? bypass_data_q : ram_data;

endmodule
