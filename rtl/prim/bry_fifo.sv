// First-word fall-through FIFO on a 1R1W RAM

module bry_fifo #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ Width-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [CountW-1:0] ram_count;
  logic rd_inflight;
  logic [1:0] pf_count;
  logic [Width-1:0] pf_data[2];
  logic [Width-1:0] ram_rd_data;

  logic push;
  logic pop;
  logic bypass;
  logic ram_wr;
  logic ram_rd;
  logic [1:0] pf_after_pop;
  logic pf_room;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign pf_after_pop = pf_count - {1'b0, pop};

  // Count the prefetch slots left after this cycle's pop and arrival
  assign pf_room = ({1'b0, pf_after_pop} + {2'b0, rd_inflight} < 3'd2);

  // Write straight into the prefetch stage when nothing older is in the RAM.
  // The bypass may land together with a RAM read in flight, behind it, so an
  // entry never waits in the RAM while the prefetch stage has room.
  assign bypass = push && (ram_count == '0) && pf_room;
  assign ram_wr = push && !bypass;
  assign ram_rd = (ram_count != '0) && pf_room;

  assign count = ram_count + CountW'(pf_count) + CountW'(rd_inflight);
  assign in_ready = rst_n && (count < CountW'(Depth));
  assign out_valid = (pf_count != 2'd0);
  assign out_data = pf_data[0];

  bry_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (ram_rd),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data)
  );

  // Advance pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      ram_count <= '0;
      rd_inflight <= 1'b0;
      pf_count <= 2'd0;
    end else begin
      if (ram_wr) begin
        wr_ptr <= (wr_ptr == PtrW'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_rd) begin
        rd_ptr <= (rd_ptr == PtrW'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      end
      ram_count <= ram_count + CountW'(ram_wr) - CountW'(ram_rd);
      rd_inflight <= ram_rd;
      pf_count <= pf_after_pop + {1'b0, rd_inflight} + {1'b0, bypass};
    end
  end

  // Shift the prefetch stage and land arrivals behind what remains
  always_ff @(posedge clk) begin
    logic [Width-1:0] next0;
    logic [Width-1:0] next1;
    next0 = pop ? pf_data[1] : pf_data[0];
    next1 = pf_data[1];
    if (pf_after_pop == 2'd0) begin
      if (rd_inflight) begin
        next0 = ram_rd_data;
        if (bypass) begin
          next1 = in_data;
        end
      end else if (bypass) begin
        next0 = in_data;
      end
    end else if (pf_after_pop == 2'd1) begin
      if (rd_inflight) begin
        next1 = ram_rd_data;
      end else if (bypass) begin
        next1 = in_data;
      end
    end
    pf_data[0] <= next0;
    pf_data[1] <= next1;
  end

endmodule
