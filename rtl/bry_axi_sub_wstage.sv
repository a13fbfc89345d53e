// W staging towards the packer

module bry_axi_sub_wstage
  import bry_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         push,
    output logic                         push_ready,
    input  logic             [DataW-1:0] push_data,
    input  logic             [StrbW-1:0] push_strb,
    input  logic                         push_last,
           bry_wstage_if.src             w_stage
);

  localparam int unsigned Depth = StageBeats;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BeatW = DataW + StrbW;

  typedef struct packed {
    logic last;
    logic full;
  } beat_flags_t;

  logic                     data_valid;
  logic        [ BeatW-1:0] data_head;
  logic        [CountW-1:0] count;
  beat_flags_t              flags_q    [Depth];
  logic        [  PtrW-1:0] wr_ptr_q;
  logic        [  PtrW-1:0] rd_ptr_q;
  logic                     accept;

  assign accept = push && push_ready;

  // Keep beat data and strobes behind the RAM wrapper
  bry_fifo #(
      .Width(BeatW),
      .Depth(Depth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  ({push_strb, push_data}),
      .out_valid(data_valid),
      .out_ready(w_stage.pop),
      .out_data (data_head),
      .count    (count)
  );

  assign w_stage.data = data_head[DataW-1:0];
  assign w_stage.strb = data_head[BeatW-1:DataW];

  // Mirror last and full flags in flops for the lookahead
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (accept) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (w_stage.pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      flags_q[wr_ptr_q] <= '{last: push_last, full: &push_strb};
    end
  end

  // Present entries 0 to 3, contiguous from the head
  always_comb begin
    for (int k = 0; k < MaxMsgBeats; k++) begin
      beat_flags_t entry;
      entry = flags_q[rd_ptr_q+PtrW'(k)];
      w_stage.valid[k] = data_valid && (count > CountW'(k));
      w_stage.last[k] = entry.last;
      w_stage.full[k] = entry.full;
    end
  end

endmodule
