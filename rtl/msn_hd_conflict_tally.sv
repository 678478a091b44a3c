// Saturating count of a hit vector with the indices of its two lowest hits.
module msn_hd_conflict_tally
  import msn_hd_conflict_pkg::*;
#(
    parameter  int WIDTH = 64,
    localparam int IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic   [WIDTH-1:0] i_hits,
    output tally_t             o_count,
    output logic   [IDX_W-1:0] o_first,
    output logic   [IDX_W-1:0] o_second
);

  // REDUCTION TREE
  // Node k combines nodes 2k (lower indices) and 2k + 1, leaves are WIDTH to 2 WIDTH - 1.
  tally_t             count [2*WIDTH];
  logic   [IDX_W-1:0] first [2*WIDTH];
  logic   [IDX_W-1:0] second[2*WIDTH];

  always_comb begin
    count[0]  = '0;
    first[0]  = '0;
    second[0] = '0;
    for (int i = 0; i < WIDTH; i++) begin
      count[WIDTH+i]  = tally_t'(i_hits[i]);
      first[WIDTH+i]  = IDX_W'(i);
      second[WIDTH+i] = IDX_W'(i);
    end
    for (int k = WIDTH - 1; k >= 1; k--) begin
      count[k] = tally_add(count[2*k], count[2*k+1]);
      first[k] = (count[2*k] != '0) ? first[2*k] : first[2*k+1];
      if (count[2*k] == '0) second[k] = second[2*k+1];
      else if (count[2*k] == tally_t'(1)) second[k] = first[2*k+1];
      else second[k] = second[2*k];
    end
  end

  assign o_count  = count[1];
  assign o_first  = first[1];
  assign o_second = second[1];

  // PARAMETER CHECKS
  if (WIDTH < 2 || (WIDTH & (WIDTH - 1)) != 0) begin : g_width_check
    $error("WIDTH must be a power of two of at least 2");
  end

endmodule
