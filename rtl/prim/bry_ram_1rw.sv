// One-port RAM wrapper

module bry_ram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 1024,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wr_data,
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
    // Map onto 256-bit fakeram7 tiles, 256 rows deep where the depth allows
    localparam int unsigned TileDepth = (Depth % 256 == 0) ? 256 : 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned TileW = 256;
    localparam int unsigned Cols = (Width + TileW - 1) / TileW;
    localparam int unsigned Banks = Depth / TileDepth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Width-1:0] bank_data[Banks];
    logic [BankW-1:0] bank_q;
    logic [Cols*TileW-1:0] wr_data_pad;

    assign wr_data_pad = {{(Cols * TileW - Width) {1'b0}}, wr_data};

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic                  bank_en;
      logic [Cols*TileW-1:0] bank_rd_data;

      if (Banks > 1) begin : g_sel
        assign bank_en = en && (addr[AddrW-1:TileAddrW] == BankW'(b));
      end else begin : g_one
        assign bank_en = en;
      end

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (TileDepth == 256) begin : g_256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (wr),
              .addr_in(addr[TileAddrW-1:0]),
              .wd_in  (wr_data_pad[c*TileW+:TileW]),
              .rd_out (bank_rd_data[c*TileW+:TileW])
          );
        end else begin : g_64
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (wr),
              .addr_in(addr[TileAddrW-1:0]),
              .wd_in  (wr_data_pad[c*TileW+:TileW]),
              .rd_out (bank_rd_data[c*TileW+:TileW])
          );
        end
      end

      assign bank_data[b] = bank_rd_data[Width-1:0];
    end

    // Steer the read bank registered with the address
    if (Banks > 1) begin : g_bank_q
      always_ff @(posedge clk) begin
        if (en && !wr) begin
          bank_q <= addr[AddrW-1:TileAddrW];
        end
      end
    end else begin : g_bank_q_one
      assign bank_q = '0;
    end

    assign rd_data = bank_data[bank_q];

  end else if (UseFlops) begin : g_flops
    // Keep small or shallow arrays in flops
    logic [Depth-1:0][Width-1:0] mem;

    always_ff @(posedge clk) begin
      if (en && wr) begin
        mem[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !wr) begin
        rd_data <= mem[addr];
      end
    end

  end else begin : g_model
    // Behavioral model, a write leaves the read data unchanged
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en && wr) begin
        mem[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !wr) begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
