// Flips of the slot that commits next matched against the slot that decides next.
module msn_hd_conflict_pair
  import msn_pkg::*;
  import msn_hd_engine_pkg::*;
  import msn_hd_conflict_pkg::*;
#(
    parameter  int E         = 64,
    parameter  int PAIRS     = 10,
    localparam int PAIR_ID_W = $clog2(PAIRS),
    localparam int E_IDX_W   = $clog2(E)
) (
    input  logic                              i_clk,
    // older slot, commits in the next cycle
    input  logic                              i_older_valid,
    input  logic   [PAIR_ID_W-1:0]            i_older_pair,
    input  logic   [    ROW_W-1:0]            i_older_first,
    input  logic   [PAIR_ID_W-1:0]            i_older_next,
    input  logic                              i_older_next_valid,
    input  logic   [PAIR_ID_W-1:0]            i_older_prev,
    input  logic                              i_older_prev_valid,
    input  pos_t                              i_older_m,
    input  flip_t  [        E-1:0][T_MAX-1:0] i_older_flip,
    // newer slot, decides in the next cycle
    input  logic                              i_newer_valid,
    input  logic   [PAIR_ID_W-1:0]            i_newer_pair,
    input  logic   [    ROW_W-1:0]            i_newer_first,
    input  flip_t  [        E-1:0][T_MAX-1:0] i_newer_flip,
    // registered, indexed [newer lane][older lane]
    output logic   [        E-1:0][    E-1:0] o_cross_hit,
    output logic   [        E-1:0][    E-1:0] o_cross_match,
    output tally_t [        E-1:0]            o_own_count,
    output logic   [        E-1:0]            o_own_match
);

  // RELATION
  logic own;
  logic cross_row;
  logic cross_column;
  pos_t base;

  always_comb begin
    own = i_older_valid && i_newer_valid && i_older_pair == i_newer_pair
        && i_older_first == i_newer_first;
    cross_row = i_older_valid && i_newer_valid && i_older_next_valid
        && i_older_next == i_newer_pair;
    cross_column = i_older_valid && i_newer_valid && i_older_prev_valid
        && i_older_prev == i_newer_pair;
    base = cross_row ? POS_W'(i_older_first) : i_older_m + POS_W'(i_older_first);
  end

  // CROSSING HITS
  // Flips are decoded to one-hot lane vectors and transposed, as in the record update.
  logic [E-1:0][E-1:0] flip_lanes;  // indexed [older lane][newer lane]
  logic [E-1:0][E-1:0] cross_hit;

  always_comb begin
    for (int c = 0; c < E; c++) begin
      flip_lanes[c] = '0;
      for (int t = 0; t < T_MAX; t++) begin
        if (i_older_flip[c][t].commit
            && (i_older_flip[c][t].row_half ? cross_row : cross_column)
            && i_older_flip[c][t].index[ROW_W-1:E_IDX_W] == i_newer_first[ROW_W-1:E_IDX_W]) begin
          flip_lanes[c] = flip_lanes[c] | (E'(1) << i_older_flip[c][t].index[E_IDX_W-1:0]);
        end
      end
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_transpose
    always_comb begin
      for (int c = 0; c < E; c++) cross_hit[e][c] = flip_lanes[c][e];
    end
  end

  // OWN POSITIONS AMONG THE CROSSING FLIPS
  // Older lane c flips position base + c of the newer component.
  logic [E-1:0][E-1:0] found_at;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      found_at[e] = '0;
      for (int u = 0; u < T_MAX; u++) begin
        if (i_newer_flip[e][u].found
            && {i_newer_flip[e][u].pos[POS_W-1:E_IDX_W], E_IDX_W'(0)} == base) begin
          found_at[e] = found_at[e] | (E'(1) << i_newer_flip[e][u].pos[E_IDX_W-1:0]);
        end
      end
    end
  end

  // SAME COMPONENT
  tally_t [E-1:0] own_count;
  logic   [E-1:0] own_match;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      own_count[e] = '0;
      own_match[e] = 1'b0;
      for (int t = 0; t < T_MAX; t++) begin
        if (own && i_older_flip[e][t].commit) begin
          own_count[e] = tally_add(own_count[e], tally_t'(1));
          for (int u = 0; u < T_MAX; u++) begin
            if (i_newer_flip[e][u].found && i_newer_flip[e][u].pos == i_older_flip[e][t].pos) begin
              own_match[e] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_cross_hit   <= cross_hit;
    o_cross_match <= cross_hit & found_at;
    o_own_count   <= own_count;
    o_own_match   <= own_match;
  end

endmodule
