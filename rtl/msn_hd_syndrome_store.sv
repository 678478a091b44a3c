// Stored syndromes of every pair in the HD window with ingest, read, commit and check ports.
module msn_hd_syndrome_store
  import msn_hd_synd_pkg::*;
#(
    parameter int GF_M = msn_pkg::GF_M,
    parameter int GF_POLY = int'(msn_pkg::GF_POLY),
    parameter int M_MAX = msn_pkg::M_MAX,
    parameter int M_NUM = msn_pkg::NUM_M,
    parameter int M_STEP = 64,
    parameter int E = 64,
    parameter int T_MAX = msn_pkg::T_MAX,
    parameter int SLOTS = 9,
    parameter int BEAT_ROWS = msn_pkg::BEAT_ROWS_MAX,
    parameter int BEAT_W = msn_pkg::BEAT_W,
    localparam int NUM_S = T_MAX,  // S1, S3, ... S(2T_MAX-1)
    localparam int SLOT_IDX_W = $clog2(SLOTS),
    localparam int M_SEL_W = (M_NUM > 1) ? $clog2(M_NUM) : 1,
    localparam int ROW_W = $clog2(M_MAX),
    localparam int POS_W = ROW_W + 1,
    localparam int E_IDX_W = $clog2(E),
    localparam int GROUPS = M_MAX / E,
    localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int SYND_BITS = GF_M * NUM_S + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // INGEST
    input logic                  i_ingest_valid,
    input logic [SLOT_IDX_W-1:0] i_ingest_slot,
    input logic [SLOT_IDX_W-1:0] i_ingest_next_slot,
    input logic                  i_ingest_first,
    input logic                  i_ingest_chain_start,  // pair of this block has a zero predecessor
    input logic [   M_SEL_W-1:0] i_ingest_m_sel,
    input logic [     ROW_W-1:0] i_ingest_row,
    input logic [    BEAT_W-1:0] i_ingest_data,

    // READ
    input  logic                                 i_read_valid,
    input  logic [SLOT_IDX_W-1:0]                i_read_pair,
    input  logic [     ROW_W-1:0]                i_read_first,
    output logic                                 o_read_valid,
    output logic [         E-1:0][SYND_BITS-1:0] o_read_synd,

    // COMMIT
    input logic                                        i_commit_valid,
    input logic [SLOT_IDX_W-1:0]                       i_commit_pair,
    input logic [     ROW_W-1:0]                       i_commit_first,
    input logic [   M_SEL_W-1:0]                       i_commit_m_sel,
    input logic [SLOT_IDX_W-1:0]                       i_commit_prev,
    input logic                                        i_commit_prev_valid,
    input logic [SLOT_IDX_W-1:0]                       i_commit_next,
    input logic                                        i_commit_next_valid,
    input logic [         E-1:0][T_MAX-1:0]            i_commit_flip_valid,
    input logic [         E-1:0][T_MAX-1:0][POS_W-1:0] i_commit_pos,
    input logic [         E-1:0][T_MAX-1:0][ GF_M-1:0] i_commit_element,

    // CHECK
    input  logic                  i_check_valid,
    input  logic [SLOT_IDX_W-1:0] i_check_pair,
    input  logic [     NUM_S-1:0] i_check_synd_en,  // S_(2s+1) counts; the parity always does
    output logic                  o_check_valid,
    output logic                  o_check_nonzero
);

  // INGEST FRONT
  logic                                           ingest_valid;
  logic [SLOT_IDX_W-1:0]                          ingest_slot;
  logic [SLOT_IDX_W-1:0]                          ingest_next_slot;
  logic                                           ingest_first;
  logic                                           ingest_chain_start;
  logic [     M_MAX-1:0][BEAT_ROWS-1:0]           ingest_row_hit;
  logic [ BEAT_ROWS-1:0][SYND_BITS-1:0]           ingest_row_synd;
  logic [ BEAT_ROWS-1:0][    M_MAX-1:0]           ingest_column_bits;
  logic [ BEAT_ROWS-1:0][    NUM_S-1:0][GF_M-1:0] ingest_column_coef;

  msn_hd_synd_ingest #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .NUM_S    (NUM_S),
      .M_MAX    (M_MAX),
      .M_NUM    (M_NUM),
      .M_STEP   (M_STEP),
      .SLOTS    (SLOTS),
      .BEAT_ROWS(BEAT_ROWS),
      .BEAT_W   (BEAT_W)
  ) u_ingest (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_ingest_valid),
      .i_slot       (i_ingest_slot),
      .i_next_slot  (i_ingest_next_slot),
      .i_first      (i_ingest_first),
      .i_chain_start(i_ingest_chain_start),
      .i_m_sel      (i_ingest_m_sel),
      .i_row        (i_ingest_row),
      .i_data       (i_ingest_data),
      .o_valid      (ingest_valid),
      .o_slot       (ingest_slot),
      .o_next_slot  (ingest_next_slot),
      .o_first      (ingest_first),
      .o_chain_start(ingest_chain_start),
      .o_row_hit    (ingest_row_hit),
      .o_row_synd   (ingest_row_synd),
      .o_column_bits(ingest_column_bits),
      .o_column_coef(ingest_column_coef)
  );

  // COMMIT FRONT
  logic                                           commit_valid;
  logic [SLOT_IDX_W-1:0]                          commit_pair;
  logic [SLOT_IDX_W-1:0]                          commit_prev;
  logic                                           commit_prev_valid;
  logic [SLOT_IDX_W-1:0]                          commit_next;
  logic                                           commit_next_valid;
  logic [    GROUPS-1:0]                          commit_own_group;
  logic [         E-1:0][SYND_BITS-1:0]           commit_own_synd;
  logic [         E-1:0][    M_MAX-1:0]           commit_row_hits;
  logic [         E-1:0][    M_MAX-1:0]           commit_column_hits;
  logic [         E-1:0]                          commit_column_enable;
  logic [     NUM_S-1:0][     GF_M-1:0][GF_M-1:0] commit_row_scale;
  logic [     NUM_S-1:0][     GF_M-1:0][GF_M-1:0] commit_column_scale;

  msn_hd_synd_commit #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .NUM_S  (NUM_S),
      .M_MAX  (M_MAX),
      .M_NUM  (M_NUM),
      .M_STEP (M_STEP),
      .E      (E),
      .T_MAX  (T_MAX),
      .SLOTS  (SLOTS)
  ) u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_commit_valid),
      .i_pair         (i_commit_pair),
      .i_first        (i_commit_first),
      .i_m_sel        (i_commit_m_sel),
      .i_prev         (i_commit_prev),
      .i_prev_valid   (i_commit_prev_valid),
      .i_next         (i_commit_next),
      .i_next_valid   (i_commit_next_valid),
      .i_flip_valid   (i_commit_flip_valid),
      .i_pos          (i_commit_pos),
      .i_element      (i_commit_element),
      .o_valid        (commit_valid),
      .o_pair         (commit_pair),
      .o_prev         (commit_prev),
      .o_prev_valid   (commit_prev_valid),
      .o_next         (commit_next),
      .o_next_valid   (commit_next_valid),
      .o_own_group    (commit_own_group),
      .o_own_synd     (commit_own_synd),
      .o_row_hits     (commit_row_hits),
      .o_column_hits  (commit_column_hits),
      .o_column_enable(commit_column_enable),
      .o_row_scale    (commit_row_scale),
      .o_column_scale (commit_column_scale)
  );

  // SLOT SELECTS
  logic [SLOTS-1:0] clear;
  logic [SLOTS-1:0] row_sel;
  logic [SLOTS-1:0] column_sel;
  logic [SLOTS-1:0] own_sel;
  logic [SLOTS-1:0] cross_row_sel;
  logic [SLOTS-1:0] cross_column_sel;

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      row_sel[p] = ingest_valid && ingest_slot == SLOT_IDX_W'(p);
      column_sel[p] = ingest_valid && ingest_next_slot == SLOT_IDX_W'(p);
      clear[p] = ingest_first && (column_sel[p] || (ingest_chain_start && row_sel[p]));
      own_sel[p] = commit_valid && commit_pair == SLOT_IDX_W'(p);
      cross_row_sel[p] = commit_valid && commit_next_valid && commit_next == SLOT_IDX_W'(p);
      cross_column_sel[p] = commit_valid && commit_prev_valid && commit_prev == SLOT_IDX_W'(p);
    end
  end

  // INDEX UNITS
  logic [SLOTS-1:0][SYND_BITS-1:0] unit_synd[M_MAX];

  msn_hd_synd_array #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .NUM_S    (NUM_S),
      .M_MAX    (M_MAX),
      .E        (E),
      .SLOTS    (SLOTS),
      .BEAT_ROWS(BEAT_ROWS)
  ) u_array (
      .i_clk                (i_clk),
      .i_clear              (clear),
      .i_row_sel            (row_sel),
      .i_column_sel         (column_sel),
      .i_own_sel            (own_sel),
      .i_cross_row_sel      (cross_row_sel),
      .i_cross_column_sel   (cross_column_sel),
      .i_row_hit            (ingest_row_hit),
      .i_row_synd           (ingest_row_synd),
      .i_column_bits        (ingest_column_bits),
      .i_column_coef        (ingest_column_coef),
      .i_own_group          (commit_own_group),
      .i_own_synd           (commit_own_synd),
      .i_cross_row_hits     (commit_row_hits),
      .i_cross_column_hits  (commit_column_hits),
      .i_cross_column_enable(commit_column_enable),
      .i_cross_row_scale    (commit_row_scale),
      .i_cross_column_scale (commit_column_scale),
      .o_synd               (unit_synd)
  );

  // READ PORT
  logic                  read_valid_r;
  logic [SLOT_IDX_W-1:0] read_pair_r;
  logic [   GROUP_W-1:0] read_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_pair_r  <= '0;
      read_group_r <= '0;
      o_read_valid <= 1'b0;
    end else begin
      read_valid_r <= i_read_valid;
      o_read_valid <= read_valid_r;
      if (i_read_valid) begin
        read_pair_r  <= i_read_pair;
        read_group_r <= GROUP_W'(i_read_first >> E_IDX_W);
      end
    end
  end

  // Engine e only ever reads indices e, E + e, 2E + e and so on. The group is selected first, so
  // the simulator copies one index unit per engine instead of selecting a pair in every group.
  for (genvar e = 0; e < E; e++) begin : g_read
    logic [SLOTS-1:0][SYND_BITS-1:0] group_unit[GROUPS];
    logic [SLOTS-1:0][SYND_BITS-1:0] unit;

    always_comb begin
      for (int g = 0; g < GROUPS; g++) group_unit[g] = unit_synd[g*E+e];
    end

    assign unit = group_unit[read_group_r];

    always_ff @(posedge i_clk) begin
      if (read_valid_r) o_read_synd[e] <= unit[read_pair_r];
    end
  end

  // CHECK PORT
  logic                  check_valid_r;
  logic [SLOT_IDX_W-1:0] check_pair_r;
  logic [ SYND_BITS-1:0] check_mask_r;
  logic                  check_index_valid_r;
  logic [     M_MAX-1:0] check_index_nonzero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r       <= 1'b0;
      check_pair_r        <= '0;
      check_index_valid_r <= 1'b0;
      o_check_valid       <= 1'b0;
    end else begin
      check_valid_r       <= i_check_valid;
      check_index_valid_r <= check_valid_r;
      o_check_valid       <= check_index_valid_r;
      if (i_check_valid) check_pair_r <= i_check_pair;
    end
  end

  // Syndromes above S_(2t-1) are not zero in a codeword of a smaller t, so they are masked.
  always_ff @(posedge i_clk) begin
    if (i_check_valid) begin
      for (int s = 0; s < NUM_S; s++) check_mask_r[s*GF_M+:GF_M] <= {GF_M{i_check_synd_en[s]}};
      check_mask_r[SYND_BITS-1] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      for (int j = 0; j < M_MAX; j++) begin
        check_index_nonzero_r[j] <= |(unit_synd[j][check_pair_r] & check_mask_r);
      end
    end
    if (check_index_valid_r) o_check_nonzero <= |check_index_nonzero_r;
  end

  // PARAMETER CHECKS
  if (GF_M > SYND_GF_M_MAX) begin : g_gf_m_check
    $error("GF_M above %0d", SYND_GF_M_MAX);
  end
  if (2 * M_MAX - 1 > (1 << GF_M) - 1) begin : g_length_check
    $error("2 * M_MAX - 1 exceeds the field order");
  end
  if ((E & (E - 1)) != 0 || E < 2 || M_MAX % E != 0) begin : g_engine_check
    $error("E must be a power of two of at least 2 that divides M_MAX");
  end
  if ((M_MAX & (M_MAX - 1)) != 0) begin : g_m_max_check
    $error("M_MAX must be a power of two");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam synd_gf_table_t ALPHA_POWER = synd_pow_table(GF_M, GF_POLY, 1);

  logic [POS_W-1:0] ingest_m;
  logic [POS_W-1:0] commit_m;

  always_comb begin
    ingest_m = '0;
    commit_m = '0;
    for (int v = 0; v < M_NUM; v++) begin
      if (i_ingest_m_sel == M_SEL_W'(v)) ingest_m = POS_W'(synd_m_value(M_MAX, M_STEP, M_NUM, v));
      if (i_commit_m_sel == M_SEL_W'(v)) commit_m = POS_W'(synd_m_value(M_MAX, M_STEP, M_NUM, v));
    end
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_ingest_valid, i_read_valid, i_commit_valid, i_check_valid}
  ))
  else $error("control input unknown");

  a_ingest_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ingest_valid |-> int'(i_ingest_m_sel) < M_NUM && int'(i_ingest_slot) < SLOTS
                         && int'(i_ingest_next_slot) < SLOTS && i_ingest_slot != i_ingest_next_slot)
  else $error("ingest slot or mode out of range");

  a_ingest_row_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ingest_valid |-> POS_W'(i_ingest_row) < ingest_m)
  else $error("ingest row outside the block");

  a_commit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> int'(i_commit_m_sel) < M_NUM && int'(i_commit_pair) < SLOTS
                         && i_commit_first[E_IDX_W-1:0] == '0 && POS_W'(i_commit_first) < commit_m)
  else $error("commit pair, mode or first component out of range");

  a_commit_prev_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid && i_commit_prev_valid |-> int'(i_commit_prev) < SLOTS
                                               && i_commit_prev != i_commit_pair)
  else $error("commit predecessor invalid");

  a_commit_next_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid && i_commit_next_valid |-> int'(i_commit_next) < SLOTS
                                               && i_commit_next != i_commit_pair
                                               && !(i_commit_prev_valid
                                                    && i_commit_prev == i_commit_next))
  else $error("commit successor invalid");

  for (genvar e = 0; e < E; e++) begin : g_flip_check
    for (genvar t = 0; t < T_MAX; t++) begin : g_flip
      a_flip_in_component :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_commit_valid && i_commit_flip_valid[e][t] |-> i_commit_pos[e][t] < 2 * commit_m)
      else $error("flip position outside the component");

      // The extended parity bit has no located element.
      a_element_of_position :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_commit_valid && i_commit_flip_valid[e][t] |-> i_commit_element[e][t] == (
          (i_commit_pos[e][t] == 2 * commit_m - 1) ? '0
              : GF_M'(ALPHA_POWER[2*commit_m-2-i_commit_pos[e][t]])))
      else $error("located element differs from alpha^(2m-2-pos)");

      for (genvar u = t + 1; u < T_MAX; u++) begin : g_pair
        a_flips_distinct :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_commit_valid && i_commit_flip_valid[e][t] && i_commit_flip_valid[e][u]
            |-> i_commit_pos[e][t] != i_commit_pos[e][u])
        else $error("two flips of one engine on the same bit");
      end
    end
  end

  // A commit that lands in the cycle its slot is cleared would be lost.
  a_no_commit_into_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(|(clear & (own_sel | cross_row_sel | cross_column_sel))))
  else $error("commit to a slot being cleared");
`endif

endmodule
