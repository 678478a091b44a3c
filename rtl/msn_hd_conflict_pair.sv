// Flips of the slot that commits next matched against the slot that decides next.
module msn_hd_conflict_pair
  import msn_pkg::*;
  import msn_hd_engine_pkg::*;
  import msn_hd_conflict_pkg::*;
#(
    parameter  int E         = 64,
    parameter  int PAIRS     = 10,
    localparam int PAIR_ID_W = $clog2(PAIRS),
    localparam int E_IDX_W   = $clog2(E),
    localparam int T_IDX_W   = $clog2(T_MAX),
    localparam int BLOCK_W   = POS_W - E_IDX_W
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // older slot, commits in the next cycle
    input  logic                                          i_older_valid,
    input  logic  [PAIR_ID_W-1:0]                         i_older_pair,
    input  logic  [    ROW_W-1:0]                         i_older_first,
    input  logic  [PAIR_ID_W-1:0]                         i_older_next,
    input  logic                                          i_older_next_valid,
    input  logic  [PAIR_ID_W-1:0]                         i_older_prev,
    input  logic                                          i_older_prev_valid,
    input  pos_t                                          i_older_m,
    input  flip_t [        E-1:0][T_MAX-1:0]              i_older_flip,
    // newer slot, decides in the next cycle
    input  logic                                          i_newer_valid,
    input  logic  [PAIR_ID_W-1:0]                         i_newer_pair,
    input  logic  [    ROW_W-1:0]                         i_newer_first,
    input  flip_t [        E-1:0][T_MAX-1:0]              i_newer_flip,
    // registered, lanes indexed [newer lane][older lane], positions [newer][older]
    output logic  [        E-1:0][    E-1:0]              o_cross_hit,
    output logic  [        E-1:0][    E-1:0][T_IDX_W-1:0] o_cross_select,
    output logic  [        E-1:0][T_MAX-1:0]              o_found_valid,
    output logic  [        E-1:0][T_MAX-1:0][E_IDX_W-1:0] o_found_lane,
    output logic  [        E-1:0][T_MAX-1:0][  T_MAX-1:0] o_own_hit,
    output logic                                          o_own,
    output logic  [  BLOCK_W-1:0]                         o_base_block
);

  // RELATION
  logic own;
  logic cross_row;
  logic cross_column;
  pos_t base;  // where older lane 0 lands in the newer components, a multiple of E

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
  // Every flip is decoded to a one-hot lane vector and the vectors are transposed, as in the
  // record update. One older lane crosses into a newer lane with at most one flip, because its
  // flips in one half lie in distinct crossing components, so the flip index is kept beside
  // the hit for the per-position commit mask.
  logic [E-1:0][T_MAX-1:0][E-1:0] flip_lanes;  // indexed [older lane][flip][newer lane]
  logic [E-1:0][E-1:0] cross_hit;
  logic [E-1:0][E-1:0][T_IDX_W-1:0] cross_select;

  always_comb begin
    for (int c = 0; c < E; c++) begin
      for (int t = 0; t < T_MAX; t++) begin
        flip_lanes[c][t] = '0;
        if (i_older_flip[c][t].commit
            && (i_older_flip[c][t].row_half ? cross_row : cross_column)
            && i_older_flip[c][t].index[ROW_W-1:E_IDX_W] == i_newer_first[ROW_W-1:E_IDX_W]) begin
          flip_lanes[c][t] = E'(1) << i_older_flip[c][t].index[E_IDX_W-1:0];
        end
      end
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_transpose
    always_comb begin
      for (int c = 0; c < E; c++) begin
        cross_hit[e][c] = 1'b0;
        cross_select[e][c] = '0;
        for (int t = 0; t < T_MAX; t++) begin
          cross_hit[e][c] = cross_hit[e][c] | flip_lanes[c][t][e];
          cross_select[e][c] = cross_select[e][c] | (flip_lanes[c][t][e] ? T_IDX_W'(t) : '0);
        end
      end
    end
  end

  // OWN POSITIONS AMONG THE CROSSING FLIPS
  // A newer position in the E positions from base can only be flipped by the older lane that
  // its low bits name.
  logic [E-1:0][T_MAX-1:0] found_valid;
  logic [E-1:0][T_MAX-1:0][E_IDX_W-1:0] found_lane;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int u = 0; u < T_MAX; u++) begin
        found_valid[e][u] = i_newer_flip[e][u].found && (cross_row || cross_column)
            && i_newer_flip[e][u].pos[POS_W-1:E_IDX_W] == base[POS_W-1:E_IDX_W];
        found_lane[e][u] = i_newer_flip[e][u].pos[E_IDX_W-1:0];
      end
    end
  end

  // SAME COMPONENT
  logic [E-1:0][T_MAX-1:0][T_MAX-1:0] own_hit;  // indexed [lane][newer position][older flip]

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int u = 0; u < T_MAX; u++) begin
        for (int t = 0; t < T_MAX; t++) begin
          own_hit[e][u][t] = own && i_older_flip[e][t].commit && i_newer_flip[e][u].found
              && i_newer_flip[e][u].pos == i_older_flip[e][t].pos;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_cross_hit    <= cross_hit;
    o_cross_select <= cross_select;
    o_found_valid  <= found_valid;
    o_found_lane   <= found_lane;
    o_own_hit      <= own_hit;
    o_own          <= own;
    o_base_block   <= base[POS_W-1:E_IDX_W];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic lanes_shared;
  logic relation_mixed;

  always_comb begin
    lanes_shared = 1'b0;
    for (int c = 0; c < E; c++) begin
      for (int t = 0; t < T_MAX; t++) begin
        for (int u = t + 1; u < T_MAX; u++) begin
          if ((flip_lanes[c][t] & flip_lanes[c][u]) != '0) lanes_shared = 1'b1;
        end
      end
    end
    relation_mixed = int'(own) + int'(cross_row) + int'(cross_column) > 1;
  end

  a_one_flip_per_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lanes_shared)
  else $error("two flips of one older lane cross into one newer lane");

  a_one_relation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !relation_mixed)
  else $error("older slot is both the same and a crossing pair of the newer slot");

  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cross_row || cross_column |-> base[E_IDX_W-1:0] == '0)
  else $error("crossing base not a multiple of the engine count");
`endif

endmodule
