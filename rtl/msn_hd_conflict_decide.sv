// Drop decision of the slot that commits next, from its record and the commit in this cycle.
module msn_hd_conflict_decide
  import msn_pkg::*;
  import msn_hd_engine_pkg::*;
  import msn_hd_conflict_pkg::*;
#(
    parameter int E = 64
) (
    input  logic                       i_valid,
    input  record_t [E-1:0]            i_record,        // commits up to the previous cycle
    input  flip_t   [E-1:0][T_MAX-1:0] i_flip,
    input  logic    [E-1:0]            i_commit_lanes,  // lanes of the commit in this cycle
    input  logic    [E-1:0][    E-1:0] i_cross_hit,
    input  logic    [E-1:0][    E-1:0] i_cross_match,
    input  tally_t  [E-1:0]            i_own_count,
    input  logic    [E-1:0]            i_own_match,
    output logic    [E-1:0]            o_lanes,         // decodes that commit
    output logic    [E-1:0]            o_drop           // dropped decodes that found a position
);

  // RECORDED SO FAR
  logic [E-1:0] recorded_match;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      recorded_match[e] = 1'b0;
      for (int k = 0; k < RECORD_KEEP; k++) begin
        for (int u = 0; u < T_MAX; u++) begin
          if (i_record[e].count > tally_t'(k) && i_flip[e][u].found
              && i_flip[e][u].pos == i_record[e].pos[k]) begin
            recorded_match[e] = 1'b1;
          end
        end
      end
    end
  end

  // COMMIT IN THIS CYCLE
  // Only masking and the tally tree sit between the commit lanes and the decision.
  tally_t [E-1:0] new_count;
  logic   [E-1:0] new_match;

  for (genvar e = 0; e < E; e++) begin : g_lane
    logic   [E-1:0] hits;
    tally_t         tree [2*E];

    always_comb begin
      hits = i_cross_hit[e] & i_commit_lanes;
      tree[0] = '0;
      for (int c = 0; c < E; c++) tree[E+c] = tally_t'(hits[c]);
      for (int k = E - 1; k >= 1; k--) tree[k] = tally_add(tree[2*k], tree[2*k+1]);
      new_count[e] = tally_add(tree[1], i_commit_lanes[e] ? i_own_count[e] : '0);
      new_match[e] = |(i_cross_match[e] & i_commit_lanes) || (i_commit_lanes[e] && i_own_match[e]);
    end
  end

  // DECISION
  always_comb begin
    for (int e = 0; e < E; e++) begin
      logic rule;
      logic found;
      rule = recorded_match[e] || new_match[e] ||
          tally_add(i_record[e].count, new_count[e]) == tally_t'(TALLY_OVER);
      found = 1'b0;
      for (int t = 0; t < T_MAX; t++) found = found || i_flip[e][t].found;
      o_lanes[e] = i_valid && !rule;
      o_drop[e]  = i_valid && rule && found;
    end
  end

endmodule
