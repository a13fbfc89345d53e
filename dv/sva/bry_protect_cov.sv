// Protection cover points

module bry_protect_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       fec_flit,
    input logic       fec_bad,
    input logic [1:0] fec_corrected
);

  // Corrected and uncorrectable flits
  c_corrected_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      fec_flit && !fec_bad && fec_corrected == 2'd1);
  c_corrected_three :
  cover property (@(posedge clk) disable iff (!rst_n)
      fec_flit && !fec_bad && fec_corrected == 2'd3);
  c_bad_flit :
  cover property (@(posedge clk) disable iff (!rst_n) fec_flit && fec_bad);

endmodule

bind bry_protect bry_protect_cov u_protect_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .fec_flit     (evt.fec_flit),
    .fec_bad      (evt.fec_bad),
    .fec_corrected(evt.fec_corrected)
);
