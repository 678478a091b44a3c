// HD engine array with its conflict records and slot commit.
module msn_hd_engine_array
  import msn_pkg::*;
  import msn_gf_pkg::gf_t;
  import msn_hd_engine_pkg::*;
  import msn_hd_conflict_pkg::*;
#(
    parameter  int E         = 64,
    parameter  int PAIRS     = 10,
    parameter  int SLOTS     = 9,
    localparam int PAIR_ID_W = $clog2(PAIRS),
    localparam int SLOT_ID_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // ISSUE
    input logic                   i_issue_valid,
    input logic   [PAIR_ID_W-1:0] i_issue_pair,
    input logic   [PAIR_ID_W-1:0] i_issue_prev,
    input logic                   i_issue_prev_valid,
    input logic   [PAIR_ID_W-1:0] i_issue_next,
    input logic                   i_issue_next_valid,
    input logic   [SLOT_ID_W-1:0] i_issue_slot,
    input logic   [SLOT_ID_W-1:0] i_issue_prev_slot,
    input logic   [    ROW_W-1:0] i_issue_first,
    input m_sel_e                 i_issue_m_sel,
    input t_sel_e                 i_issue_t_sel,
    input logic                   i_issue_zero_column,
    input logic                   i_issue_final_column,

    // SYNDROMES
    input logic                     i_synd_valid,
    input logic [E-1:0][SYND_W-1:0] i_synd,

    // COMMIT
    output logic                              o_commit_valid,
    output logic   [PAIR_ID_W-1:0]            o_commit_pair,
    output logic   [PAIR_ID_W-1:0]            o_commit_prev,
    output logic                              o_commit_prev_valid,
    output logic   [PAIR_ID_W-1:0]            o_commit_next,
    output logic                              o_commit_next_valid,
    output logic   [SLOT_ID_W-1:0]            o_commit_slot,
    output logic   [SLOT_ID_W-1:0]            o_commit_prev_slot,
    output logic   [    ROW_W-1:0]            o_commit_first,
    output m_sel_e                            o_commit_m_sel,
    output logic   [        E-1:0][T_MAX-1:0] o_commit_flip_valid,
    output pos_t   [        E-1:0][T_MAX-1:0] o_commit_pos,
    output gf_t    [        E-1:0][T_MAX-1:0] o_commit_element,
    output logic   [CNT_ADD_W-1:0]            o_drop_count
);

  // STAGES
  // age 0      issue and store read
  // age 2      syndromes into the engines
  // ages 2-11  engine
  // age 12     half compare and pair 1 discard
  // age 14     match against the older slot
  // age 15     decision
  // age 16     commit
  // A record takes one commit per cycle, starting with the commit in its issue cycle.

  // SIDEBAND PIPELINE
  // Index a holds the slot issued a cycles ago.
  // Pair 1 commits no column-half flip, so its predecessor entry is never selected.
  logic                                     issue_valid;
  logic                                     issue_prev_valid;
  logic   [DECODE_LATENCY:1]                valid_r;
  logic   [DECODE_LATENCY:1][PAIR_ID_W-1:0] pair_r;
  logic   [DECODE_LATENCY:1][PAIR_ID_W-1:0] prev_r;
  logic   [DECODE_LATENCY:1]                prev_valid_r;
  logic   [DECODE_LATENCY:1][PAIR_ID_W-1:0] next_r;
  logic   [DECODE_LATENCY:1]                next_valid_r;
  logic   [DECODE_LATENCY:1][SLOT_ID_W-1:0] slot_r;
  logic   [DECODE_LATENCY:1][SLOT_ID_W-1:0] prev_slot_r;
  logic   [DECODE_LATENCY:1][    ROW_W-1:0] first_r;
  m_sel_e [DECODE_LATENCY:1]                m_sel_r;
  logic   [    RESULT_AGE:1]                final_column_r;
  t_sel_e [  READ_LATENCY:1]                t_sel_r;
  logic   [  READ_LATENCY:1]                zero_column_r;

  assign issue_valid = i_issue_valid && !i_flush;
  assign issue_prev_valid = i_issue_prev_valid && !i_issue_final_column;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int a = 1; a <= DECODE_LATENCY; a++) valid_r[a] <= 1'b0;
    end else begin
      valid_r[1] <= issue_valid;
      for (int a = 2; a <= DECODE_LATENCY; a++) valid_r[a] <= valid_r[a-1] && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r[1]         <= i_issue_pair;
    prev_r[1]         <= i_issue_prev;
    prev_valid_r[1]   <= issue_prev_valid;
    next_r[1]         <= i_issue_next;
    next_valid_r[1]   <= i_issue_next_valid;
    slot_r[1]         <= i_issue_slot;
    prev_slot_r[1]    <= i_issue_prev_slot;
    first_r[1]        <= i_issue_first;
    m_sel_r[1]        <= i_issue_m_sel;
    final_column_r[1] <= i_issue_final_column;
    t_sel_r[1]        <= i_issue_t_sel;
    zero_column_r[1]  <= i_issue_zero_column;
    for (int a = 2; a <= DECODE_LATENCY; a++) begin
      pair_r[a]       <= pair_r[a-1];
      prev_r[a]       <= prev_r[a-1];
      prev_valid_r[a] <= prev_valid_r[a-1];
      next_r[a]       <= next_r[a-1];
      next_valid_r[a] <= next_valid_r[a-1];
      slot_r[a]       <= slot_r[a-1];
      prev_slot_r[a]  <= prev_slot_r[a-1];
      first_r[a]      <= first_r[a-1];
      m_sel_r[a]      <= m_sel_r[a-1];
    end
    for (int a = 2; a <= RESULT_AGE; a++) final_column_r[a] <= final_column_r[a-1];
    for (int a = 2; a <= READ_LATENCY; a++) begin
      t_sel_r[a]       <= t_sel_r[a-1];
      zero_column_r[a] <= zero_column_r[a-1];
    end
  end

  // ENGINES
  // The ok and count outputs are not needed, as the position valid bits carry both.
  logic                           engine_valid;
  logic    [E-1:0]                result_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [E-1:0]                result_ok;
  degree_t [E-1:0]                result_count;
  /* verilator lint_on UNUSEDSIGNAL */
  pos_t    [E-1:0][    T_MAX-1:0] result_pos;
  logic    [E-1:0][    T_MAX-1:0] result_pos_valid;
  gf_t     [E-1:0][    T_MAX-1:0] result_element;
  logic    [E-1:0][PAIR_ID_W-1:0] result_tag;

  assign engine_valid = valid_r[READ_LATENCY] && i_synd_valid;

  for (genvar e = 0; e < E; e++) begin : g_engine
    msn_hd_engine u_engine (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_valid      (engine_valid),
        .i_synd       (i_synd[e]),
        .i_m_sel      (m_sel_r[READ_LATENCY]),
        .i_t_sel      (t_sel_r[READ_LATENCY]),
        .i_zero_column(zero_column_r[READ_LATENCY]),
        .i_tag        (pair_r[READ_LATENCY]),
        .o_valid      (result_valid[e]),
        .o_ok         (result_ok[e]),
        .o_count      (result_count[e]),
        .o_pos        (result_pos[e]),
        .o_pos_valid  (result_pos_valid[e]),
        .o_element    (result_element[e]),
        .o_tag        (result_tag[e])
    );
  end

  // FLIPS
  // Which half each position is in, where it crosses to and whether pair 1 discards it.
  pos_t                                              result_m;
  flip_t [              E-1:0][T_MAX-1:0]            result_flip;
  flip_t [DECIDE_AGE:FLIP_AGE][    E-1:0][T_MAX-1:0] flip_r;

  assign result_m = POS_W'(mode_m(m_sel_r[RESULT_AGE]));

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        result_flip[e][t].found = valid_r[RESULT_AGE] && result_valid[e] && result_pos_valid[e][t];
        result_flip[e][t].row_half = result_pos[e][t] >= result_m;
        result_flip[e][t].index = result_flip[e][t].row_half ?
            ROW_W'(result_pos[e][t] - result_m) : ROW_W'(result_pos[e][t]);
        result_flip[e][t].commit = result_flip[e][t].found
            && (result_flip[e][t].row_half || !final_column_r[RESULT_AGE]);
        result_flip[e][t].pos = result_pos[e][t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    flip_r[FLIP_AGE] <= result_flip;
    for (int a = FLIP_AGE + 1; a <= DECIDE_AGE; a++) flip_r[a] <= flip_r[a-1];
  end

  // LOCATED ELEMENTS
  // The store forms the own syndrome terms from these, so they follow the flips to the commit.
  gf_t [DECODE_LATENCY:FLIP_AGE][E-1:0][T_MAX-1:0] element_r;

  always_ff @(posedge i_clk) begin
    element_r[FLIP_AGE] <= result_element;
    for (int a = FLIP_AGE + 1; a <= DECODE_LATENCY; a++) element_r[a] <= element_r[a-1];
  end

  // COMMIT REGISTERS
  logic                     decide_valid;
  logic  [E-1:0][T_MAX-1:0] decide_commit;
  logic  [E-1:0]            decide_drop;
  flip_t [E-1:0][T_MAX-1:0] decide_flip;
  logic                     commit_valid;
  pos_t                     commit_m;
  flip_t [E-1:0][T_MAX-1:0] commit_flip_r;
  logic  [E-1:0]            commit_drop_r;

  assign decide_valid = valid_r[DECIDE_AGE] && !i_flush;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        decide_flip[e][t] = flip_r[DECIDE_AGE][e][t];
        decide_flip[e][t].commit = decide_commit[e][t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_flip_r <= '0;
      commit_drop_r <= '0;
    end else begin
      commit_flip_r <= decide_flip;
      commit_drop_r <= decide_drop;
    end
  end

  assign commit_valid = valid_r[DECODE_LATENCY];
  assign commit_m     = POS_W'(mode_m(m_sel_r[DECODE_LATENCY]));

  // RECORDS
  // The record at age a holds the commits of the a cycles since issue, the issue cycle included.
  record_t [DECIDE_AGE:1][E-1:0] record_r;
  record_t [DECIDE_AGE:1][E-1:0] record_nxt;

  for (genvar a = 0; a < DECIDE_AGE; a++) begin : g_record
    logic                    slot_valid;
    logic    [PAIR_ID_W-1:0] slot_pair;
    logic    [    ROW_W-1:0] slot_first;
    record_t [        E-1:0] slot_record;

    if (a == 0) begin : g_open
      assign slot_valid  = issue_valid;
      assign slot_pair   = i_issue_pair;
      assign slot_first  = i_issue_first;
      assign slot_record = '0;
    end else begin : g_carry
      assign slot_valid  = valid_r[a];
      assign slot_pair   = pair_r[a];
      assign slot_first  = first_r[a];
      assign slot_record = record_r[a];
    end

    msn_hd_conflict_record #(
        .E    (E),
        .PAIRS(PAIRS)
    ) u_record (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_valid            (slot_valid),
        .i_pair             (slot_pair),
        .i_first            (slot_first),
        .i_record           (slot_record),
        .i_commit_valid     (commit_valid),
        .i_commit_pair      (pair_r[DECODE_LATENCY]),
        .i_commit_first     (first_r[DECODE_LATENCY]),
        .i_commit_next      (next_r[DECODE_LATENCY]),
        .i_commit_next_valid(next_valid_r[DECODE_LATENCY]),
        .i_commit_prev      (prev_r[DECODE_LATENCY]),
        .i_commit_prev_valid(prev_valid_r[DECODE_LATENCY]),
        .i_commit_m         (commit_m),
        .i_commit_flip      (commit_flip_r),
        .o_record           (record_nxt[a+1])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int a = 1; a <= DECIDE_AGE; a++) record_r[a] <= record_nxt[a];
  end

  // NEIGHBOURING SLOTS
  localparam int E_IDX_W = $clog2(E);
  localparam int T_IDX_W = $clog2(T_MAX);
  localparam int BLOCK_W = POS_W - E_IDX_W;

  logic [      E-1:0][    E-1:0]              cross_hit;
  logic [      E-1:0][    E-1:0][T_IDX_W-1:0] cross_select;
  logic [      E-1:0][T_MAX-1:0]              found_valid;
  logic [      E-1:0][T_MAX-1:0][E_IDX_W-1:0] found_lane;
  logic [      E-1:0][T_MAX-1:0][  T_MAX-1:0] own_hit;
  logic                                       own;
  logic [BLOCK_W-1:0]                         base_block;

  msn_hd_conflict_pair #(
      .E    (E),
      .PAIRS(PAIRS)
  ) u_pair (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_older_valid     (valid_r[DECIDE_AGE]),
      .i_older_pair      (pair_r[DECIDE_AGE]),
      .i_older_first     (first_r[DECIDE_AGE]),
      .i_older_next      (next_r[DECIDE_AGE]),
      .i_older_next_valid(next_valid_r[DECIDE_AGE]),
      .i_older_prev      (prev_r[DECIDE_AGE]),
      .i_older_prev_valid(prev_valid_r[DECIDE_AGE]),
      .i_older_m         (POS_W'(mode_m(m_sel_r[DECIDE_AGE]))),
      .i_older_flip      (flip_r[DECIDE_AGE]),
      .i_newer_valid     (valid_r[DECIDE_AGE-1]),
      .i_newer_pair      (pair_r[DECIDE_AGE-1]),
      .i_newer_first     (first_r[DECIDE_AGE-1]),
      .i_newer_flip      (flip_r[DECIDE_AGE-1]),
      .o_cross_hit       (cross_hit),
      .o_cross_select    (cross_select),
      .o_found_valid     (found_valid),
      .o_found_lane      (found_lane),
      .o_own_hit         (own_hit),
      .o_own             (own),
      .o_base_block      (base_block)
  );

  // DECISION
  msn_hd_conflict_decide #(
      .E(E)
  ) u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (decide_valid),
      .i_record      (record_r[DECIDE_AGE]),
      .i_flip        (flip_r[DECIDE_AGE]),
      .i_commit_flip (commit_flip_r),
      .i_cross_hit   (cross_hit),
      .i_cross_select(cross_select),
      .i_found_valid (found_valid),
      .i_found_lane  (found_lane),
      .i_own_hit     (own_hit),
      .i_own         (own),
      .i_base_block  (base_block),
      .o_commit      (decide_commit),
      .o_drop        (decide_drop)
  );

  // DROP COUNT
  localparam int DROP_W = $clog2(E + 1);

  logic [DROP_W-1:0] drop_tree[2*E];

  always_comb begin
    drop_tree[0] = '0;
    for (int e = 0; e < E; e++) drop_tree[E+e] = DROP_W'(commit_drop_r[e]);
    for (int k = E - 1; k >= 1; k--) drop_tree[k] = drop_tree[2*k] + drop_tree[2*k+1];
  end

  // OUTPUTS
  always_comb begin
    o_commit_valid      = commit_valid;
    o_commit_pair       = pair_r[DECODE_LATENCY];
    o_commit_prev       = prev_r[DECODE_LATENCY];
    o_commit_prev_valid = prev_valid_r[DECODE_LATENCY];
    o_commit_next       = next_r[DECODE_LATENCY];
    o_commit_next_valid = next_valid_r[DECODE_LATENCY];
    o_commit_slot       = slot_r[DECODE_LATENCY];
    o_commit_prev_slot  = prev_slot_r[DECODE_LATENCY];
    o_commit_first      = first_r[DECODE_LATENCY];
    o_commit_m_sel      = m_sel_r[DECODE_LATENCY];
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        o_commit_flip_valid[e][t] = commit_flip_r[e][t].commit;
        o_commit_pos[e][t]        = commit_flip_r[e][t].pos;
        o_commit_element[e][t]    = element_r[DECODE_LATENCY][e][t];
      end
    end
    o_drop_count = CNT_ADD_W'(drop_tree[1]);
  end

  // PARAMETER CHECKS
  if (E < 2 || E > 64 || (E & (E - 1)) != 0) begin : g_engine_check
    $error("E must be a power of two from 2 to 64");
  end
  if (FLIP_AGE > DECIDE_AGE - 1) begin : g_latency_check
    $error("DECODE_LATENCY leaves no cycle between the engine result and the decision");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  pos_t issue_m;
  logic [$clog2(DECODE_LATENCY+1)-1:0] quiet_r;  // cycles since the last reset or flush, saturating
  logic [DECODE_LATENCY-1:0] issued_r;
  logic engine_skew;
  logic flips_repeat;
  logic flips_outside;
  logic dropped_flips;
  logic record_outside;
  logic record_shrinks;
  tally_t [DECIDE_AGE:1][E-1:0] record_count_past;

  assign issue_m = POS_W'(mode_m(i_issue_m_sel));

  // Full record at commit
  // One more record stage takes the commit of the decision cycle, so the record of a
  // committing slot covers every cycle from its read to its commit.
  record_t [E-1:0] record_full_nxt;
  record_t [E-1:0] record_full_r;
  logic commit_changed;
  logic commit_over;

  msn_hd_conflict_record #(
      .E    (E),
      .PAIRS(PAIRS)
  ) u_record_full (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_valid            (valid_r[DECIDE_AGE]),
      .i_pair             (pair_r[DECIDE_AGE]),
      .i_first            (first_r[DECIDE_AGE]),
      .i_record           (record_r[DECIDE_AGE]),
      .i_commit_valid     (commit_valid),
      .i_commit_pair      (pair_r[DECODE_LATENCY]),
      .i_commit_first     (first_r[DECODE_LATENCY]),
      .i_commit_next      (next_r[DECODE_LATENCY]),
      .i_commit_next_valid(next_valid_r[DECODE_LATENCY]),
      .i_commit_prev      (prev_r[DECODE_LATENCY]),
      .i_commit_prev_valid(prev_valid_r[DECODE_LATENCY]),
      .i_commit_m         (commit_m),
      .i_commit_flip      (commit_flip_r),
      .o_record           (record_full_nxt)
  );

  always_ff @(posedge i_clk) begin
    record_full_r <= record_full_nxt;
  end

  always_comb begin
    commit_changed = 1'b0;
    commit_over = 1'b0;
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        if (o_commit_flip_valid[e][t] && record_changed(record_full_r[e], o_commit_pos[e][t])) begin
          commit_changed = 1'b1;
        end
      end
      if (record_full_r[e].count == tally_t'(TALLY_OVER) && o_commit_flip_valid[e] != '0) begin
        commit_over = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    issued_r <= {issued_r[DECODE_LATENCY-2:0], i_issue_valid};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      quiet_r <= '0;
    end else if (int'(quiet_r) < DECODE_LATENCY) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 1; a <= DECIDE_AGE; a++) begin
      for (int e = 0; e < E; e++) record_count_past[a][e] <= record_r[a][e].count;
    end
  end

  always_comb begin
    int span;  // bits in a component
    engine_skew = 1'b0;
    flips_repeat = 1'b0;
    flips_outside = 1'b0;
    dropped_flips = 1'b0;
    record_outside = 1'b0;
    record_shrinks = 1'b0;
    for (int e = 0; e < E; e++) begin
      if (valid_r[RESULT_AGE] && (!result_valid[e] || result_tag[e] != pair_r[RESULT_AGE])) begin
        engine_skew = 1'b1;
      end
      if (commit_drop_r[e] && o_commit_flip_valid[e] != '0) dropped_flips = 1'b1;
      for (int t = 0; t < T_MAX; t++) begin
        if (o_commit_flip_valid[e][t] && int'(o_commit_pos[e][t]) >= 2 * int'(commit_m)) begin
          flips_outside = 1'b1;
        end
        for (int u = t + 1; u < T_MAX; u++) begin
          if (o_commit_flip_valid[e][t] && o_commit_flip_valid[e][u]
              && o_commit_pos[e][t] == o_commit_pos[e][u]) begin
            flips_repeat = 1'b1;
          end
        end
      end
      for (int a = 1; a <= DECIDE_AGE; a++) begin
        span = 2 * int'(mode_m(m_sel_r[a]));
        for (int k = 0; k < RECORD_KEEP; k++) begin
          if (valid_r[a] && record_r[a][e].count > tally_t'(k)
              && int'(record_r[a][e].pos[k]) >= span) begin
            record_outside = 1'b1;
          end
        end
        if (a > 1 && valid_r[a] && record_r[a][e].count < record_count_past[a-1][e]) begin
          record_shrinks = 1'b1;
        end
      end
    end
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_flush, i_issue_valid, i_synd_valid}
  ))
  else $error("control input unknown");

  a_issue_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_issue_m_sel <= M_512 && i_issue_t_sel <= T_4
                        && i_issue_first[E_IDX_W-1:0] == '0 && POS_W'(i_issue_first) < issue_m
                        && int'(i_issue_pair) < PAIRS && int'(i_issue_slot) < SLOTS)
  else $error("issue mode, pair or first component out of range");

  a_issue_neighbours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> (!i_issue_prev_valid || (int'(i_issue_prev) < PAIRS
                                                 && i_issue_prev != i_issue_pair))
                        && (!i_issue_next_valid || (int'(i_issue_next) < PAIRS
                                                    && i_issue_next != i_issue_pair))
                        && !(i_issue_prev_valid && i_issue_next_valid
                             && i_issue_prev == i_issue_next))
  else $error("issue neighbour pairs invalid");

  a_zero_column_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && i_issue_zero_column |-> !i_issue_prev_valid)
  else $error("pair with a zero predecessor names a predecessor entry");

  a_synd_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[READ_LATENCY] |-> i_synd_valid)
  else $error("syndromes missing two cycles after issue");

  a_engine_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !engine_skew)
  else $error("engine result out of step with the slot pipeline");

  a_commit_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(quiet_r) >= DECODE_LATENCY |-> o_commit_valid == issued_r[DECODE_LATENCY-1])
  else $error("commit not exactly L_D cycles after issue");

  a_commit_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid |-> issued_r[DECODE_LATENCY-1])
  else $error("commit without an issue");

  a_flips_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_commit_valid |-> o_commit_flip_valid == '0 && o_drop_count == '0)
  else $error("flips outside a commit");

  a_flips_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flips_repeat)
  else $error("two flips of one commit on one bit");

  a_flips_in_component :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flips_outside)
  else $error("flip position outside the component");

  a_dropped_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dropped_flips)
  else $error("dropped decode commits a flip");

  a_drop_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_drop_count) <= E)
  else $error("drop count above the engine count");

  a_record_in_component :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_outside)
  else $error("recorded position outside the component");

  a_commit_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_valid |-> !commit_changed)
  else $error("commit of a position that the record holds as changed in flight");

  a_commit_within_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_valid |-> !commit_over)
  else $error("commit of a decode with more than two recordings");

  a_record_keeps_growing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_shrinks)
  else $error("record count fell while the decode was in flight");
`endif

endmodule
