// In-order AXI subordinate for formal harnesses

module bry_fv_axi_mem
  import bry_pkg::*;
#(
    parameter int unsigned Depth = 2,
    parameter int unsigned DataCutW = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   awvalid,
    output logic                   awready,
    input  axi_ax_t                aw,
    input  logic                   wvalid,
    output logic                   wready,
    input  logic                   wlast,
    output logic                   bvalid,
    input  logic                   bready,
    output axi_b_t                 b,
    input  logic                   arvalid,
    output logic                   arready,
    input  axi_ax_t                ar,
    output logic                   rvalid,
    input  logic                   rready,
    output logic    [     IdW-1:0] rid,
    output logic    [DataCutW-1:0] rdata,
    output logic    [         1:0] rresp,
    output logic                   rlast,
    input  logic                   aw_accept,
    input  logic                   w_accept,
    input  logic                   ar_accept,
    input  logic                   b_offer,
    input  logic    [         1:0] b_resp_choice,
    input  logic                   r_offer,
    input  logic    [DataCutW-1:0] r_data_choice,
    input  logic    [         1:0] r_resp_choice
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ReadW = IdW + LenW;

  // Reads in arrival order
  logic [ReadW-1:0] read_front;
  logic [CountW-1:0] read_count;
  logic [IdW-1:0] read_id;
  logic [LenW-1:0] read_len;
  logic [LenW-1:0] beat_q;
  logic r_fire;

  assign arready = rst_n && ar_accept && (read_count != CountW'(Depth));
  assign r_fire = rvalid && rready;
  assign {read_id, read_len} = read_front;

  bry_fv_queue #(
      .Width(ReadW),
      .Depth(Depth)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (arvalid && arready),
      .push_data({ar.id, ar.len}),
      .pop      (r_fire && rlast),
      .front    (read_front),
      .count    (read_count)
  );

  // Present R beats of the oldest read, held until taken
  logic r_held_q;
  logic [DataCutW-1:0] r_data_q;
  logic [1:0] r_resp_q;

  assign rvalid = rst_n && (read_count != '0) && (r_offer || r_held_q);
  assign rid = read_id;
  assign rdata = r_held_q ? r_data_q : r_data_choice;
  assign rresp = r_held_q ? r_resp_q : r_resp_choice;
  assign rlast = (beat_q == read_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q   <= '0;
      r_held_q <= 1'b0;
    end else begin
      if (r_fire) begin
        beat_q <= rlast ? '0 : beat_q + 1'b1;
      end
      r_held_q <= rvalid && !rready;
    end
  end

  always_ff @(posedge clk) begin
    r_data_q <= rdata;
    r_resp_q <= rresp;
  end

  // Writes in arrival order, answered once their WLAST is in
  logic [IdW-1:0] write_id;
  logic [CountW-1:0] write_count;
  logic [CountW:0] wlast_count_q;
  logic b_held_q;
  logic [1:0] b_resp_q;
  logic b_fire;

  assign awready = rst_n && aw_accept && (write_count != CountW'(Depth));
  assign wready  = rst_n && w_accept;
  assign b_fire  = bvalid && bready;

  bry_fv_queue #(
      .Width(IdW),
      .Depth(Depth)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (awvalid && awready),
      .push_data(aw.id),
      .pop      (b_fire),
      .front    (write_id),
      .count    (write_count)
  );

  assign bvalid = rst_n && (write_count != '0) && (wlast_count_q != '0) && (b_offer || b_held_q);
  assign b = '{resp: b_held_q ? b_resp_q : b_resp_choice, id: write_id};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wlast_count_q <= '0;
      b_held_q <= 1'b0;
    end else begin
      wlast_count_q <= wlast_count_q + (CountW + 1)'(wvalid && wready && wlast) - (CountW + 1)'(b_fire);
      b_held_q <= bvalid && !bready;
    end
  end

  always_ff @(posedge clk) begin
    b_resp_q <= b.resp;
  end

endmodule
