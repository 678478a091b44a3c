// Rotation of 16 segments by a band index, in four fixed steps.
module msn_sd_dec_rotate
  import msn_sd_pkg::*;
#(
    parameter int WIDTH = 48  // bits per segment
) (
    input logic [SD_TILES*WIDTH-1:0] i_data,
    input sd_band_t i_amount,  // segment s of the output is (s + amount) mod 16
    output logic [SD_TILES*WIDTH-1:0] o_data
);

  logic [SD_TILES-1:0][WIDTH-1:0] value;
  logic [SD_TILES-1:0][WIDTH-1:0] shifted;

  always_comb begin
    value = i_data;
    for (int k = 0; k < SD_BAND_W; k++) begin
      for (int s = 0; s < SD_TILES; s++) shifted[s] = value[(s+(1<<k))%SD_TILES];
      if (i_amount[k]) value = shifted;
    end
    o_data = value;
  end

endmodule
