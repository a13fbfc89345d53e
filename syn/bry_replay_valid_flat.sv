// bry_replay map valid bits and resend scan for layout on their own

module bry_replay_valid_flat
  import bry_pkg::*;
#(
    localparam int unsigned MapW = $clog2(SendWindow)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clear,
    input  logic            set,
    input  logic [MapW-1:0] set_index,
    input  logic            free,
    input  logic [MapW-1:0] free_index,
    output logic            free_valid,
    input  logic [MapW-1:0] nak_index,
    output logic            nak_valid,
    input  logic [MapW-1:0] recent_index,
    output logic            recent_valid,
    input  logic [MapW-1:0] scan_start,
    output logic            found_first,
    output logic [MapW-1:0] first,
    output logic            found_second,
    output logic [MapW-1:0] second
);

  // Leave open the valid bits that only the checkers read
  bry_replay_valid #(
      .Window(SendWindow)
  ) u_valid (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .set         (set),
      .set_index   (set_index),
      .free        (free),
      .free_index  (free_index),
      .free_valid  (free_valid),
      .nak_index   (nak_index),
      .nak_valid   (nak_valid),
      .recent_index(recent_index),
      .recent_valid(recent_valid),
      .scan_start  (scan_start),
      .found_first (found_first),
      .first       (first),
      .found_second(found_second),
      .second      (second),
      .valid       ()
  );

endmodule
