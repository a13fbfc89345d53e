// Replay resend scan

module bry_replay_scan #(
    parameter  int unsigned Depth = bry_pkg::SendWindow,
    localparam int unsigned IdxW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic [Depth-1:0] valid,
    input  logic [ IdxW-1:0] start,
    output logic             found_first,
    output logic [ IdxW-1:0] first,
    output logic             found_second,
    output logic [ IdxW-1:0] second
);

  localparam int unsigned Levels = IdxW;

  logic [Depth-1:0] rotated;
  logic [Depth-1:0] seen_one[Levels+1];
  logic [Depth-1:0] seen_two[Levels+1];
  logic [Depth-1:0] first_hot;
  logic [Depth-1:0] second_hot;

  // Rotate so that offset 0 is the start index
  assign rotated = Depth'({valid, valid} >> start);

  // Count set bits up to each offset, saturating at two
  assign seen_one[0] = rotated;
  assign seen_two[0] = '0;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    assign seen_one[l+1] = seen_one[l] | (seen_one[l] << (1 << l));
    assign seen_two[l+1] = seen_two[l] | (seen_two[l] << (1 << l)) |
        (seen_one[l] & (seen_one[l] << (1 << l)));
  end

  // Mark the first and second set offsets
  assign first_hot  = rotated & ~(seen_one[Levels] << 1);
  assign second_hot = rotated & (seen_one[Levels] << 1) & ~(seen_two[Levels] << 1);

  // Encode the offsets
  always_comb begin
    first  = '0;
    second = '0;
    for (int k = 0; k < Depth; k++) begin
      first  = first | ({IdxW{first_hot[k]}} & IdxW'(k));
      second = second | ({IdxW{second_hot[k]}} & IdxW'(k));
    end
  end

  assign found_first  = seen_one[Levels][Depth-1];
  assign found_second = seen_two[Levels][Depth-1];

endmodule
