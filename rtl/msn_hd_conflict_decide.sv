// Commit mask of the slot that commits next, from its record and the commit in this cycle.
module msn_hd_conflict_decide
  import msn_pkg::*;
  import msn_hd_engine_pkg::*;
  import msn_hd_conflict_pkg::*;
#(
    parameter  int E       = 64,
    localparam int E_IDX_W = $clog2(E),
    localparam int T_IDX_W = $clog2(T_MAX),
    localparam int BLOCK_W = POS_W - E_IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input record_t [E-1:0] i_record,  // up to the previous cycle
    input flip_t [E-1:0][T_MAX-1:0] i_flip,
    input flip_t [E-1:0][T_MAX-1:0] i_commit_flip,  // commit in this cycle
    input logic [E-1:0][E-1:0] i_cross_hit,
    input logic [E-1:0][E-1:0][T_IDX_W-1:0] i_cross_select,
    input logic [E-1:0][T_MAX-1:0] i_found_valid,
    input logic [E-1:0][T_MAX-1:0][E_IDX_W-1:0] i_found_lane,
    input logic [E-1:0][T_MAX-1:0][T_MAX-1:0] i_own_hit,
    input logic i_own,
    input logic [BLOCK_W-1:0] i_base_block,
    output logic [E-1:0][T_MAX-1:0] o_commit,  // positions that commit
    output logic [E-1:0] o_drop  // dropped with a position
);

  // COMMITTED IN THIS CYCLE
  logic [E-1:0][T_MAX-1:0] committed;

  always_comb begin
    for (int c = 0; c < E; c++) begin
      for (int t = 0; t < T_MAX; t++) committed[c][t] = i_commit_flip[c][t].commit;
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_lane
    logic [E-1:0] hits;  // older lanes whose committed flip lands in this component
    tally_t tree[2*E];
    logic [T_MAX-1:0] own_flips;
    tally_t own_count;
    tally_t new_count;
    tally_t total;
    logic [T_MAX-1:0] new_hit;  // own positions flipped in this cycle
    tally_t new_in;
    logic first_new;  // first kept position flipped again in this cycle
    pos_t first_pos;
    logic [T_MAX-1:0] old_hit[RECORD_KEEP];
    logic [RECORD_KEEP-1:0] old_in;
    logic old_agree;
    logic doubled;
    logic keep;
    logic found;

    // Recordings of this cycle
    always_comb begin
      for (int c = 0; c < E; c++) hits[c] = i_cross_hit[e][c] && committed[c][i_cross_select[e][c]];
      tree[0] = '0;
      for (int c = 0; c < E; c++) tree[E+c] = tally_t'(hits[c]);
      for (int k = E - 1; k >= 1; k--) tree[k] = tally_add(tree[2*k], tree[2*k+1]);
      own_count = '0;
      for (int t = 0; t < T_MAX; t++) begin
        own_flips[t] = i_own && committed[e][t];
        own_count = tally_add(own_count, tally_t'(own_flips[t]));
      end
      new_count = tally_add(tree[1], own_count);
      total = tally_add(i_record[e].count, new_count);
    end

    // Own positions among them
    always_comb begin
      new_in = '0;
      for (int u = 0; u < T_MAX; u++) begin
        new_hit[u] = (i_found_valid[e][u] && hits[i_found_lane[e][u]])
            || (i_own_hit[e][u] & own_flips) != '0;
        new_in = tally_add(new_in, tally_t'(new_hit[u]));
      end
      first_pos = i_record[e].pos[0];
      first_new = first_pos[POS_W-1:E_IDX_W] == i_base_block && hits[first_pos[E_IDX_W-1:0]];
      for (int t = 0; t < T_MAX; t++) begin
        if (own_flips[t] && i_commit_flip[e][t].pos == first_pos) first_new = 1'b1;
      end
    end

    // Own positions in the record
    always_comb begin
      for (int k = 0; k < RECORD_KEEP; k++) begin
        for (int u = 0; u < T_MAX; u++) begin
          old_hit[k][u] = i_record[e].count > tally_t'(k) && i_flip[e][u].found
              && i_flip[e][u].pos == i_record[e].pos[k];
        end
        old_in[k] = i_record[e].count <= tally_t'(k) || old_hit[k] != '0;
      end
      old_agree = &old_in;
    end

    // Decision
    // Two recordings at one position leave the bit as the engine read it, and the only way
    // to get them is two commits in different cycles, either both in the record or the kept
    // one with the commit of this cycle.
    always_comb begin
      doubled = (i_record[e].count == tally_t'(2) && new_count == '0
                 && i_record[e].pos[0] == i_record[e].pos[1])
          || (i_record[e].count == tally_t'(1) && new_count == tally_t'(1) && first_new);
      keep = total != tally_t'(TALLY_OVER) && (doubled || (old_agree && new_in == new_count));
      found = 1'b0;
      for (int u = 0; u < T_MAX; u++) begin
        found = found || i_flip[e][u].found;
        o_commit[e][u] = i_valid && keep && i_flip[e][u].commit
            && (doubled || !(old_hit[0][u] || old_hit[1][u] || new_hit[u]));
      end
      o_drop[e] = i_valid && !keep && found;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic commit_unfound;
  logic commit_and_drop;

  always_comb begin
    commit_unfound  = 1'b0;
    commit_and_drop = 1'b0;
    for (int e = 0; e < E; e++) begin
      for (int u = 0; u < T_MAX; u++) begin
        if (o_commit[e][u] && !i_flip[e][u].commit) commit_unfound = 1'b1;
      end
      if (o_drop[e] && o_commit[e] != '0) commit_and_drop = 1'b1;
    end
  end

  a_commit_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_unfound)
  else $error("commit of a position the engine did not find or that was discarded");

  a_drop_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_and_drop)
  else $error("dropped decode commits a position");

  a_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid |-> o_commit == '0 && o_drop == '0)
  else $error("commit mask without a deciding slot");
`endif

endmodule
