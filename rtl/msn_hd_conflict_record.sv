// Conflict record update of one slot in flight with the flips of the commit in this cycle.
module msn_hd_conflict_record
  import msn_pkg::*;
  import msn_hd_engine_pkg::*;
  import msn_hd_conflict_pkg::*;
#(
    parameter  int E         = 64,
    parameter  int PAIRS     = 10,
    localparam int PAIR_ID_W = $clog2(PAIRS),
    localparam int E_IDX_W   = $clog2(E),
    localparam int T_IDX_W   = $clog2(T_MAX)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // slot in flight
    input  logic                               i_valid,
    input  logic    [PAIR_ID_W-1:0]            i_pair,
    input  logic    [    ROW_W-1:0]            i_first,
    input  record_t [        E-1:0]            i_record,
    // commit
    input  logic                               i_commit_valid,
    input  logic    [PAIR_ID_W-1:0]            i_commit_pair,
    input  logic    [    ROW_W-1:0]            i_commit_first,
    input  logic    [PAIR_ID_W-1:0]            i_commit_next,
    input  logic                               i_commit_next_valid,
    input  logic    [PAIR_ID_W-1:0]            i_commit_prev,
    input  logic                               i_commit_prev_valid,
    input  pos_t                               i_commit_m,
    input  flip_t   [        E-1:0][T_MAX-1:0] i_commit_flip,
    output record_t [        E-1:0]            o_record
);

  // RELATION TO THE COMMIT
  logic own;
  logic cross_row;
  logic cross_column;
  pos_t base;  // where commit lane 0 lands in this slot's components, a multiple of E

  always_comb begin
    own = i_valid && i_commit_valid && i_commit_pair == i_pair && i_commit_first == i_first;
    cross_row = i_valid && i_commit_valid && i_commit_next_valid && i_commit_next == i_pair;
    cross_column = i_valid && i_commit_valid && i_commit_prev_valid && i_commit_prev == i_pair;
    base = cross_row ? POS_W'(i_commit_first) : i_commit_m + POS_W'(i_commit_first);
  end

  // CROSSING HITS
  // Hit [e][c]: commit lane c flips a bit of the component on lane e.
  // Each flip is decoded to a one-hot lane vector and the vectors are transposed, because a
  // dynamic index written inside the loop elaborates to a demultiplexer per flip.
  logic [E-1:0][E-1:0] flip_lanes;  // indexed [commit lane][lane]
  logic [E-1:0][E-1:0] cross_hits;

  always_comb begin
    for (int c = 0; c < E; c++) begin
      flip_lanes[c] = '0;
      for (int t = 0; t < T_MAX; t++) begin
        if (i_commit_flip[c][t].commit
            && (i_commit_flip[c][t].row_half ? cross_row : cross_column)
            && i_commit_flip[c][t].index[ROW_W-1:E_IDX_W] == i_first[ROW_W-1:E_IDX_W]) begin
          flip_lanes[c] = flip_lanes[c] | (E'(1) << i_commit_flip[c][t].index[E_IDX_W-1:0]);
        end
      end
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_transpose
    always_comb begin
      for (int c = 0; c < E; c++) cross_hits[e][c] = flip_lanes[c][e];
    end
  end

  // LANES
  for (genvar e = 0; e < E; e++) begin : g_lane
    tally_t                   cross_count;
    logic   [    E_IDX_W-1:0] cross_first;
    logic   [    E_IDX_W-1:0] cross_second;
    logic   [      T_MAX-1:0] own_hits;
    tally_t                   own_count;
    logic   [    T_IDX_W-1:0] own_first;
    logic   [    T_IDX_W-1:0] own_second;
    tally_t                   count;
    pos_t   [RECORD_KEEP-1:0] pos;

    msn_hd_conflict_tally #(
        .WIDTH(E)
    ) u_cross_tally (
        .i_hits  (cross_hits[e]),
        .o_count (cross_count),
        .o_first (cross_first),
        .o_second(cross_second)
    );

    always_comb begin
      for (int t = 0; t < T_MAX; t++) own_hits[t] = own && i_commit_flip[e][t].commit;
    end

    msn_hd_conflict_tally #(
        .WIDTH(T_MAX)
    ) u_own_tally (
        .i_hits  (own_hits),
        .o_count (own_count),
        .o_first (own_first),
        .o_second(own_second)
    );

    always_comb begin
      if (own) begin
        count  = own_count;
        pos[0] = i_commit_flip[e][own_first].pos;
        pos[1] = i_commit_flip[e][own_second].pos;
      end else begin
        count  = cross_count;
        pos[0] = base | POS_W'(cross_first);
        pos[1] = base | POS_W'(cross_second);
      end
      o_record[e] = record_merge(i_record[e], count, pos);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic record_shrinks;
  logic kept_moves;
  logic [E-1:0] lane_repeats;

  for (genvar e = 0; e < E; e++) begin : g_lane_check
    assign lane_repeats[e] = g_lane[e].count == tally_t'(2) && g_lane[e].pos[0] == g_lane[e].pos[1];
  end

  always_comb begin
    record_shrinks = 1'b0;
    kept_moves = 1'b0;
    for (int e = 0; e < E; e++) begin
      if (o_record[e].count < i_record[e].count) record_shrinks = 1'b1;
      for (int k = 0; k < RECORD_KEEP; k++) begin
        if (i_record[e].count > tally_t'(k) && o_record[e].pos[k] != i_record[e].pos[k]) begin
          kept_moves = 1'b1;
        end
      end
    end
  end

  a_one_relation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(own) + int'(cross_row) + int'(cross_column) <= 1)
  else $error("commit is both the same and a crossing pair of the slot");

  a_count_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_shrinks)
  else $error("record count fell");

  a_kept_positions_stay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !kept_moves)
  else $error("a kept position of the record changed");

  a_distinct_in_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_repeats == '0)
  else $error("one commit recorded one position twice");
`endif

endmodule
