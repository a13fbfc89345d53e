// One-read one-write RAM wrapper

module bry_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  localparam int unsigned Bits = Depth * Width;

`ifdef BRY_ASAP7_MACROS
  localparam bit UseTiles = (Bits > 4096) && (Depth % 64 == 0);
`else
  localparam bit UseTiles = 1'b0;
`endif

`ifdef SYNTHESIS
  localparam bit UseFlops = !UseTiles;
`else
  localparam bit UseFlops = (Bits <= 4096);
`endif

`ifdef BRY_ASAP7_MACROS
  // Refuse an array over 4,096 bits that no macro tiling fits, rather than
  // building it from flops
  if ((Bits > 4096) && !UseTiles) begin : g_no_tiling
    $error("bry RAM wrapper: %0d x %0d bits has no macro tiling", Depth, Width);
  end
`endif

  if (UseTiles) begin : g_tiles
    // Map onto 64-bit fakeregfile tiles, 128 rows deep where the depth allows
    localparam int unsigned TileDepth = (Depth % 128 == 0) ? 128 : 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned TileW = 64;
    localparam int unsigned Cols = (Width + TileW - 1) / TileW;
    localparam int unsigned Banks = Depth / TileDepth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Width-1:0] bank_data[Banks];
    logic [BankW-1:0] rd_bank_q;
    logic [Cols*TileW-1:0] wr_data_pad;

    assign wr_data_pad = {{(Cols * TileW - Width) {1'b0}}, wr_data};

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic                  bank_wr;
      logic                  bank_rd;
      logic [Cols*TileW-1:0] bank_rd_data;

      if (Banks > 1) begin : g_sel
        assign bank_wr = wr_en && (wr_addr[AddrW-1:TileAddrW] == BankW'(b));
        assign bank_rd = rd_en && (rd_addr[AddrW-1:TileAddrW] == BankW'(b));
      end else begin : g_one
        assign bank_wr = wr_en;
        assign bank_rd = rd_en;
      end

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (TileDepth == 128) begin : g_128
          fakeregfile_128x64 u_tile (
              .wclk     (clk),
              .wen_in   (bank_wr),
              .waddr_in (wr_addr[TileAddrW-1:0]),
              .wdata_in (wr_data_pad[c*TileW+:TileW]),
              .wmask_in ({TileW{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_rd),
              .raddr_in (rd_addr[TileAddrW-1:0]),
              .rdata_out(bank_rd_data[c*TileW+:TileW])
          );
        end else begin : g_64
          fakeregfile_64x64 u_tile (
              .wclk     (clk),
              .wen_in   (bank_wr),
              .waddr_in (wr_addr[TileAddrW-1:0]),
              .wdata_in (wr_data_pad[c*TileW+:TileW]),
              .wmask_in ({TileW{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_rd),
              .raddr_in (rd_addr[TileAddrW-1:0]),
              .rdata_out(bank_rd_data[c*TileW+:TileW])
          );
        end
      end

      assign bank_data[b] = bank_rd_data[Width-1:0];
    end

    // Steer the read bank registered with the address
    if (Banks > 1) begin : g_rd_bank
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_bank_q <= rd_addr[AddrW-1:TileAddrW];
        end
      end
    end else begin : g_rd_bank_one
      assign rd_bank_q = '0;
    end

    assign rd_data = bank_data[rd_bank_q];

  end else if (UseFlops) begin : g_flops
    // Keep small or shallow arrays in flops
    logic [Depth-1:0][Width-1:0] mem;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_model
    // Behavioral model for simulation
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
