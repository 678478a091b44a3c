// Commit front end of the syndrome store.
module msn_hd_synd_commit
  import msn_hd_synd_pkg::*;
#(
    parameter int GF_M = 10,
    parameter int GF_POLY = 'h409,
    parameter int NUM_S = 4,
    parameter int M_MAX = 512,
    parameter int M_NUM = 5,
    parameter int M_STEP = 64,
    parameter int E = 64,
    parameter int T_MAX = 4,
    parameter int SLOTS = 9,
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

    input logic                                        i_valid,
    input logic [SLOT_IDX_W-1:0]                       i_pair,
    input logic [     ROW_W-1:0]                       i_first,
    input logic [   M_SEL_W-1:0]                       i_m_sel,
    input logic [SLOT_IDX_W-1:0]                       i_prev,
    input logic                                        i_prev_valid,
    input logic [SLOT_IDX_W-1:0]                       i_next,
    input logic                                        i_next_valid,
    input logic [         E-1:0][T_MAX-1:0]            i_flip_valid,
    input logic [         E-1:0][T_MAX-1:0][POS_W-1:0] i_pos,
    input logic [         E-1:0][T_MAX-1:0][ GF_M-1:0] i_element,

    output logic                                           o_valid,
    output logic [SLOT_IDX_W-1:0]                          o_pair,
    output logic [SLOT_IDX_W-1:0]                          o_prev,
    output logic                                           o_prev_valid,
    output logic [SLOT_IDX_W-1:0]                          o_next,
    output logic                                           o_next_valid,
    output logic [    GROUPS-1:0]                          o_own_group,
    output logic [         E-1:0][SYND_BITS-1:0]           o_own_synd,
    output logic [         E-1:0][    M_MAX-1:0]           o_row_hits,
    output logic [         E-1:0][    M_MAX-1:0]           o_column_hits,
    output logic [         E-1:0]                          o_column_enable,
    output logic [     NUM_S-1:0][     GF_M-1:0][GF_M-1:0] o_row_scale,
    output logic [     NUM_S-1:0][     GF_M-1:0][GF_M-1:0] o_column_scale
);

  // TABLES
  localparam int FIELD_SIZE = 1 << GF_M;

  typedef logic [M_NUM-1:0][15:0] mode_table_t;
  typedef logic [NUM_S-1:0][FIELD_SIZE*GF_M-1:0] pow_tables_t;
  typedef logic [NUM_S-1:0][GF_M-1:0][GF_M-1:0] scale_t;

  // The scale tables are packed flat too, indexed by the mode select and the group. Entries of
  // no mode stay zero.
  localparam int SCALE_W = $bits(scale_t);
  localparam int ENTRY_W = M_SEL_W + GROUP_W;
  localparam int ENTRIES = 1 << ENTRY_W;

  typedef logic [ENTRIES*SCALE_W-1:0] scale_table_t;
  typedef logic [ENTRIES-1:0] group_table_t;

  function automatic mode_table_t m_values();
    mode_table_t values;
    for (int v = 0; v < M_NUM; v++) values[v] = 16'(synd_m_value(M_MAX, M_STEP, M_NUM, v));
    return values;
  endfunction

  // Entry x of table s is alpha^((2s+1)x). The entries are packed flat, so that a lookup is a
  // part-select, which Yosys checks far faster than an array index.
  function automatic pow_tables_t pow_tables();
    pow_tables_t tables;
    int value;
    for (int s = 0; s < NUM_S; s++) begin
      value = 1;
      for (int x = 0; x < FIELD_SIZE; x++) begin
        tables[s][x*GF_M+:GF_M] = GF_M'(value);
        for (int step = 0; step <= 2 * s; step++) begin
          value = value << 1;
          if (value[GF_M]) value = value ^ GF_POLY;
        end
      end
    end
    return tables;
  endfunction

  localparam mode_table_t M_VALUE = m_values();
  localparam pow_tables_t POW = pow_tables();

  // Column i of a scale matrix is the slot constant alpha^((2s+1)x) times alpha^i. The product is
  // linear in the constant, so each column is a sum of powers alpha^(b+i) picked by its bits.
  function automatic scale_t scale_matrix(logic [GF_M-1:0] exponent);
    scale_t scale;
    logic [GF_M-1:0] power;
    scale = '0;
    for (int s = 0; s < NUM_S; s++) begin
      power = POW[s][exponent*GF_M+:GF_M];
      for (int i = 0; i < GF_M; i++) begin
        for (int b = 0; b < GF_M; b++) begin
          if (power[b]) scale[s][i] ^= POW[0][(b+i)*GF_M+:GF_M];
        end
      end
    end
    return scale;
  endfunction

  // The first component of a commit is a multiple of E, so the scales of every mode and group
  // are constants. The row scale exponent is 2m - 2 - first, the column one m - 2 - first.
  function automatic scale_table_t scale_table(bit column);
    scale_table_t table_out;
    logic [GF_M-1:0] exponent;
    for (int k = 0; k < ENTRIES; k++) table_out[k*SCALE_W+:SCALE_W] = '0;
    for (int v = 0; v < M_NUM; v++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (column) exponent = GF_M'(M_VALUE[v]) - GF_M'(2) - GF_M'(g * E);
        else exponent = GF_M'(2 * M_VALUE[v] - 2) - GF_M'(g * E);
        table_out[(v*(1<<GROUP_W)+g)*SCALE_W+:SCALE_W] = scale_matrix(exponent);
      end
    end
    return table_out;
  endfunction

  function automatic group_table_t last_groups();
    group_table_t last;
    last = '0;
    for (int v = 0; v < M_NUM; v++) begin
      for (int g = 0; g < GROUPS; g++) last[v*(1<<GROUP_W)+g] = (g + 1) * E == int'(M_VALUE[v]);
    end
    return last;
  endfunction

  localparam scale_table_t ROW_SCALE = scale_table(1'b0);
  localparam scale_table_t COLUMN_SCALE = scale_table(1'b1);
  localparam group_table_t LAST_GROUP = last_groups();

  // MODE
  logic [GROUP_W-1:0] group;
  logic [ENTRY_W-1:0] entry;
  logic [  POS_W-1:0] m_value;

  assign group = GROUP_W'(i_first >> E_IDX_W);
  assign entry = {i_m_sel, group};

  always_comb begin
    m_value = '0;
    for (int v = 0; v < M_NUM; v++) begin
      if (i_m_sel == M_SEL_W'(v)) m_value = POS_W'(M_VALUE[v]);
    end
  end

  // OWN TERMS
  // A flip adds X^(2s+1) to S_(2s+1), X being its located element. Each odd power is a smaller
  // one times a square X^(2^k), so S7 = X^3 * X^4 is two multiplies deep.
  localparam int SQUARES = $clog2(2 * NUM_S);  // X^(2^k) for k below this

  typedef logic [NUM_S-1:0][GF_M-1:0] powers_t;

  function automatic powers_t odd_powers(logic [GF_M-1:0] x);
    logic [SQUARES-1:0][GF_M-1:0] square;
    powers_t power;
    int k;
    square[0] = x;
    for (int j = 1; j < SQUARES; j++) begin
      square[j] = GF_M'(synd_gf_square(GF_M, GF_POLY, square[j-1]));
    end
    power[0] = x;
    for (int s = 1; s < NUM_S; s++) begin
      k = $clog2(2 * s + 2) - 1;
      power[s] = GF_M'(synd_gf_mul(GF_M, GF_POLY, power[s-(1<<(k-1))], square[k]));
    end
    return power;
  endfunction

  logic [E-1:0][    T_MAX-1:0] own_flip;
  logic [E-1:0][SYND_BITS-1:0] own_synd;

  assign own_flip = i_flip_valid & {(E * T_MAX) {i_valid}};

  for (genvar e = 0; e < E; e++) begin : g_own
    powers_t [T_MAX-1:0] power;

    always_comb begin
      own_synd[e] = '0;
      for (int t = 0; t < T_MAX; t++) begin
        power[t] = odd_powers(i_element[e][t]);
        for (int s = 0; s < NUM_S; s++) begin
          own_synd[e][s*GF_M+:GF_M] ^= power[t][s] & {GF_M{own_flip[e][t]}};
        end
      end
      own_synd[e][SYND_BITS-1] = ^own_flip[e];
    end
  end

  // INPUT STAGE
  // The mode value is registered once per engine, because it feeds the half and index of every
  // flip in the next stage and one copy would drive thousands of pins. Each copy is a process of
  // its own with the keep attribute, because Yosys merges equal flops and a keep on the wire alone
  // does not stop it.
  logic                                            valid_r;
  logic [SLOT_IDX_W-1:0]                           pair_r;
  logic [SLOT_IDX_W-1:0]                           prev_r;
  logic                                            prev_valid_r;
  logic [SLOT_IDX_W-1:0]                           next_r;
  logic                                            next_valid_r;
  logic [   GROUP_W-1:0]                           group_r;
  logic                                            last_group_r;
  logic [         E-1:0][    T_MAX-1:0]            flip_valid_r;
  logic [         E-1:0][    T_MAX-1:0][POS_W-1:0] pos_r;
  logic [         E-1:0][    POS_W-1:0]            m_value_r;
  logic [         E-1:0][SYND_BITS-1:0]            own_synd_r;
  scale_t                                          row_scale_r;
  scale_t                                          column_scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      pair_r       <= '0;
      prev_r       <= '0;
      prev_valid_r <= 1'b0;
      next_r       <= '0;
      next_valid_r <= 1'b0;
      group_r      <= '0;
      last_group_r <= 1'b0;
      flip_valid_r <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        pair_r       <= i_pair;
        prev_r       <= i_prev;
        prev_valid_r <= i_prev_valid;
        next_r       <= i_next;
        next_valid_r <= i_next_valid;
        group_r      <= group;
        last_group_r <= LAST_GROUP[entry];
        flip_valid_r <= i_flip_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pos_r          <= i_pos;
      row_scale_r    <= ROW_SCALE[entry*SCALE_W+:SCALE_W];
      column_scale_r <= COLUMN_SCALE[entry*SCALE_W+:SCALE_W];
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_mode_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (i_valid) m_value_r[e] <= m_value;
    end
  end

  always_ff @(posedge i_clk) begin
    own_synd_r <= own_synd;
  end

  // FLIP DECODE
  logic [E-1:0][T_MAX-1:0]            row_half;
  logic [E-1:0][T_MAX-1:0][ROW_W-1:0] index;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        row_half[e][t] = pos_r[e][t] >= m_value_r[e];
        index[e][t]    = row_half[e][t] ? ROW_W'(pos_r[e][t] - m_value_r[e]) : ROW_W'(pos_r[e][t]);
      end
    end
  end

  // HIT VECTORS
  logic [E-1:0][T_MAX-1:0] flip;

  assign flip = flip_valid_r & {(E * T_MAX) {valid_r}};

  // Positions are decoded in chunks of 64 index units to keep every cell narrow.
  localparam int CHUNK = (M_MAX < 64) ? M_MAX : 64;
  localparam int CHUNK_W = $clog2(CHUNK);
  localparam int CHUNKS = M_MAX / CHUNK;

  for (genvar e = 0; e < E; e++) begin : g_hit
    logic [ T_MAX-1:0][CHUNKS-1:0] chunk_hit;
    logic [ T_MAX-1:0][ CHUNK-1:0] chunk_bit;
    logic [CHUNKS-1:0][ CHUNK-1:0] row_units;
    logic [CHUNKS-1:0][ CHUNK-1:0] column_units;

    always_comb begin
      for (int t = 0; t < T_MAX; t++) begin
        chunk_hit[t] = CHUNKS'(flip[e][t]) << (POS_W'(index[e][t]) >> CHUNK_W);
        chunk_bit[t] = CHUNK'(1) << index[e][t][CHUNK_W-1:0];
      end
    end

    always_comb begin
      row_units = '0;
      column_units = '0;
      for (int c = 0; c < CHUNKS; c++) begin
        for (int t = 0; t < T_MAX; t++) begin
          row_units[c] |= chunk_bit[t] & {CHUNK{chunk_hit[t][c] && row_half[e][t]}};
          column_units[c] |= chunk_bit[t] & {CHUNK{chunk_hit[t][c] && !row_half[e][t]}};
        end
      end
    end

    assign o_row_hits[e] = row_units;
    assign o_column_hits[e] = column_units;
  end

  // The column flip of component m-1 lands on the extended parity bit of the crossing component.
  always_comb begin
    o_column_enable = '1;
    o_column_enable[E-1] = !last_group_r;
  end

  always_comb begin
    o_own_group = '0;
    o_own_group[group_r] = valid_r;
  end

  assign o_own_synd     = own_synd_r;
  assign o_valid        = valid_r;
  assign o_pair         = pair_r;
  assign o_prev         = prev_r;
  assign o_prev_valid   = prev_valid_r;
  assign o_next         = next_r;
  assign o_next_valid   = next_valid_r;
  assign o_row_scale    = row_scale_r;
  assign o_column_scale = column_scale_r;

endmodule
