// Beat front end of the syndrome store.
module msn_hd_synd_ingest
  import msn_hd_synd_pkg::*;
#(
    parameter int GF_M = 10,
    parameter int GF_POLY = 'h409,
    parameter int NUM_S = 4,
    parameter int M_MAX = 512,
    parameter int M_NUM = 5,
    parameter int M_STEP = 64,
    parameter int SLOTS = 9,
    parameter int BEAT_ROWS = 8,
    parameter int BEAT_W = 2048,
    localparam int SLOT_IDX_W = $clog2(SLOTS),
    localparam int M_SEL_W = (M_NUM > 1) ? $clog2(M_NUM) : 1,
    localparam int ROW_W = $clog2(M_MAX),
    localparam int SYND_BITS = GF_M * NUM_S + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input logic [SLOT_IDX_W-1:0] i_slot,
    input logic [SLOT_IDX_W-1:0] i_next_slot,
    input logic                  i_first,
    input logic                  i_chain_start,
    input logic [   M_SEL_W-1:0] i_m_sel,
    input logic [     ROW_W-1:0] i_row,
    input logic [    BEAT_W-1:0] i_data,

    output logic                                           o_valid,
    output logic [SLOT_IDX_W-1:0]                          o_slot,
    output logic [SLOT_IDX_W-1:0]                          o_next_slot,
    output logic                                           o_first,
    output logic                                           o_chain_start,
    output logic [     M_MAX-1:0][BEAT_ROWS-1:0]           o_row_hit,
    output logic [ BEAT_ROWS-1:0][SYND_BITS-1:0]           o_row_synd,
    output logic [ BEAT_ROWS-1:0][    M_MAX-1:0]           o_column_bits,
    output logic [ BEAT_ROWS-1:0][    NUM_S-1:0][GF_M-1:0] o_column_coef
);

  // MODE TABLES
  typedef logic [M_NUM-1:0][15:0] mode_table_t;

  function automatic mode_table_t m_values();
    mode_table_t values;
    for (int v = 0; v < M_NUM; v++) values[v] = 16'(synd_m_value(M_MAX, M_STEP, M_NUM, v));
    return values;
  endfunction

  localparam mode_table_t M_VALUE = m_values();

  // FIELD TABLES
  localparam int FIELD_SIZE = 1 << GF_M;
  localparam int ORDER = FIELD_SIZE - 1;
  localparam logic [SYND_GF_M_MAX:0] POLY = (SYND_GF_M_MAX + 1)'(GF_POLY);

  typedef logic [NUM_S-1:0][FIELD_SIZE*GF_M-1:0] pow_tables_t;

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

  localparam pow_tables_t POW = pow_tables();

  // Entry [k][s][b] is alpha^b * alpha^(-(2s+1)k), the image of bit b under the row k scale.
  typedef logic [BEAT_ROWS-1:0][NUM_S-1:0][GF_M-1:0][GF_M-1:0] coef_map_t;

  function automatic coef_map_t coef_maps();
    coef_map_t maps;
    synd_gf_t  scale;
    for (int k = 0; k < BEAT_ROWS; k++) begin
      for (int s = 0; s < NUM_S; s++) begin
        scale = synd_gf_t'(POW[s][((ORDER-k%ORDER)%ORDER)*GF_M+:GF_M]);
        for (int b = 0; b < GF_M; b++) begin
          maps[k][s][b] = GF_M'(synd_gf_mul(GF_M, POLY, scale, synd_gf_t'(POW[0][b*GF_M+:GF_M])));
        end
      end
    end
    return maps;
  endfunction

  localparam coef_map_t COEF_MAP = coef_maps();

  // COLUMN COEFFICIENTS
  // Row r0 + k of the beat is at exponent 2m - 2 - r0 - k in the column half.
  logic [GF_M-1:0] column_exponent;
  logic [NUM_S-1:0][GF_M-1:0] column_power;
  logic [BEAT_ROWS-1:0][NUM_S-1:0][GF_M-1:0] column_coef;

  always_comb begin
    column_exponent = '0;
    for (int v = 0; v < M_NUM; v++) begin
      if (i_m_sel == M_SEL_W'(v)) column_exponent = GF_M'(2 * int'(M_VALUE[v]) - 2) - GF_M'(i_row);
    end
    for (int s = 0; s < NUM_S; s++) column_power[s] = POW[s][column_exponent*GF_M+:GF_M];
  end

  always_comb begin
    column_coef = '0;
    for (int k = 0; k < BEAT_ROWS; k++) begin
      for (int s = 0; s < NUM_S; s++) begin
        for (int b = 0; b < GF_M; b++) begin
          column_coef[k][s] ^= COEF_MAP[k][s][b] & {GF_M{column_power[s][b]}};
        end
      end
    end
  end

  // INPUT STAGE
  logic                                       valid_r;
  logic [SLOT_IDX_W-1:0]                      slot_r;
  logic [SLOT_IDX_W-1:0]                      next_slot_r;
  logic                                       first_r;
  logic                                       chain_start_r;
  logic [   M_SEL_W-1:0]                      m_sel_r;
  logic [     ROW_W-1:0]                      row_r;
  logic [    BEAT_W-1:0]                      data_r;
  logic [ BEAT_ROWS-1:0][NUM_S-1:0][GF_M-1:0] column_coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= 1'b0;
      slot_r        <= '0;
      next_slot_r   <= '0;
      first_r       <= 1'b0;
      chain_start_r <= 1'b0;
      m_sel_r       <= '0;
      row_r         <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        slot_r        <= i_slot;
        next_slot_r   <= i_next_slot;
        first_r       <= i_first;
        chain_start_r <= i_chain_start;
        m_sel_r       <= i_m_sel;
        row_r         <= i_row;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r        <= i_data;
      column_coef_r <= column_coef;
    end
  end

  // ROW UNPACK
  // The reversed copy puts column m-1-c at c, so the row syndrome needs no m-dependent scale.
  logic [    M_NUM-1:0]            mode_hit;
  logic [BEAT_ROWS-1:0][M_MAX-1:0] rows;
  logic [BEAT_ROWS-1:0][M_MAX-1:0] rows_reversed;
  logic [BEAT_ROWS-1:0]            rows_present;

  always_comb begin
    for (int v = 0; v < M_NUM; v++) mode_hit[v] = m_sel_r == M_SEL_W'(v);
  end

  for (genvar k = 0; k < BEAT_ROWS; k++) begin : g_row
    logic [M_NUM-1:0]            present_by_mode;
    logic [M_NUM-1:0][M_MAX-1:0] row_by_mode;
    logic [M_NUM-1:0][M_MAX-1:0] reversed_by_mode;
    logic [M_MAX-1:0]            row;
    logic [M_MAX-1:0]            reversed;

    for (genvar v = 0; v < M_NUM; v++) begin : g_mode
      localparam int MW = synd_m_value(M_MAX, M_STEP, M_NUM, v);
      localparam int KR = synd_rows_per_beat(MW, BEAT_ROWS, BEAT_W);

      if (k < KR) begin : g_used
        logic [M_MAX-1:0] mode_reversed;

        always_comb begin
          mode_reversed = '0;
          for (int c = 0; c < MW; c++) mode_reversed[MW-1-c] = data_r[k*MW+c];
        end

        assign present_by_mode[v] = 1'b1;
        assign row_by_mode[v] = M_MAX'(data_r[k*MW+:MW]);
        assign reversed_by_mode[v] = mode_reversed;
      end else begin : g_unused
        assign present_by_mode[v] = 1'b0;
        assign row_by_mode[v] = '0;
        assign reversed_by_mode[v] = '0;
      end
    end

    always_comb begin
      row = '0;
      reversed = '0;
      for (int v = 0; v < M_NUM; v++) begin
        row |= row_by_mode[v] & {M_MAX{mode_hit[v]}};
        reversed |= reversed_by_mode[v] & {M_MAX{mode_hit[v]}};
      end
    end

    assign rows[k] = row;
    assign rows_reversed[k] = reversed;
    assign rows_present[k] = |(present_by_mode & mode_hit);
  end

  // ROW SYNDROMES
  for (genvar k = 0; k < BEAT_ROWS; k++) begin : g_row_synd
    for (genvar s = 0; s < NUM_S; s++) begin : g_synd
      always_comb begin
        o_row_synd[k][s*GF_M+:GF_M] = '0;
        for (int c = 1; c < M_MAX; c++) begin
          o_row_synd[k][s*GF_M+:GF_M] ^= POW[s][(c-1)*GF_M+:GF_M] & {GF_M{rows_reversed[k][c]}};
        end
      end
    end

    assign o_row_synd[k][SYND_BITS-1] = ^rows_reversed[k];
  end

  // ROUTING TO INDEX UNITS
  // Row k of the beat lands on index unit row_r + k.
  for (genvar k = 0; k < BEAT_ROWS; k++) begin : g_route
    logic [ROW_W:0] row_index;
    logic           row_valid;

    assign row_index = (ROW_W + 1)'(row_r) + (ROW_W + 1)'(k);
    assign row_valid = valid_r && rows_present[k];

    always_comb begin
      for (int j = 0; j < M_MAX; j++) o_row_hit[j][k] = row_valid && (row_index == (ROW_W + 1)'(j));
    end
  end

  assign o_column_bits = rows;

  assign o_valid       = valid_r;
  assign o_slot        = slot_r;
  assign o_next_slot   = next_slot_r;
  assign o_first       = first_r;
  assign o_chain_start = chain_start_r;
  assign o_column_coef = column_coef_r;

endmodule
