// Beat front end of the syndrome store: row syndromes and column terms of one beat.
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
    output logic [     M_MAX-1:0][BEAT_ROWS-1:0]           o_column_bits,
    output logic [ BEAT_ROWS-1:0][    NUM_S-1:0][GF_M-1:0] o_column_coef
);

  // MODE TABLES
  typedef logic [M_NUM-1:0][15:0] mode_table_t;

  function automatic mode_table_t m_values();
    mode_table_t values;
    for (int v = 0; v < M_NUM; v++) values[v] = 16'(synd_m_value(M_MAX, M_STEP, M_NUM, v));
    return values;
  endfunction

  function automatic mode_table_t rows_values();
    mode_table_t values;
    for (int v = 0; v < M_NUM; v++) begin
      values[v] = 16'(synd_rows_per_beat(synd_m_value(M_MAX, M_STEP, M_NUM, v), BEAT_ROWS, BEAT_W));
    end
    return values;
  endfunction

  localparam mode_table_t M_VALUE = m_values();
  localparam mode_table_t ROWS_VALUE = rows_values();

  // FIELD TABLES
  localparam logic [SYND_GF_M_MAX:0] POLY = (SYND_GF_M_MAX + 1)'(GF_POLY);

  typedef logic [NUM_S-1:0][SYND_GF_SIZE_MAX-1:0][SYND_GF_M_MAX-1:0] pow_tables_t;

  function automatic pow_tables_t pow_tables(int sign);
    pow_tables_t tables;
    for (int s = 0; s < NUM_S; s++) tables[s] = synd_pow_table(GF_M, GF_POLY, sign * (2 * s + 1));
    return tables;
  endfunction

  localparam pow_tables_t POW = pow_tables(1);
  localparam pow_tables_t POW_INV = pow_tables(-1);

  // COLUMN COEFFICIENTS
  // Row r0 + k of the beat is at exponent 2m - 2 - r0 - k in the column half.
  logic [GF_M-1:0] column_exponent;
  logic [BEAT_ROWS-1:0][NUM_S-1:0][GF_M-1:0] column_coef;

  always_comb begin
    column_exponent = '0;
    for (int v = 0; v < M_NUM; v++) begin
      if (i_m_sel == M_SEL_W'(v)) column_exponent = GF_M'(2 * int'(M_VALUE[v]) - 2) - GF_M'(i_row);
    end
    for (int k = 0; k < BEAT_ROWS; k++) begin
      for (int s = 0; s < NUM_S; s++) begin
        column_coef[k][s] = GF_M'(synd_gf_mul(GF_M, POLY, POW[s][column_exponent], POW_INV[s][k]));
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
  logic [BEAT_ROWS-1:0][M_MAX-1:0] rows;
  logic [BEAT_ROWS-1:0][M_MAX-1:0] rows_reversed;
  logic [BEAT_ROWS-1:0]            rows_present;

  always_comb begin
    rows = '0;
    rows_reversed = '0;
    rows_present = '0;
    for (int v = 0; v < M_NUM; v++) begin
      if (m_sel_r == M_SEL_W'(v)) begin
        for (int k = 0; k < int'(ROWS_VALUE[v]); k++) begin
          rows_present[k] = 1'b1;
          for (int c = 0; c < int'(M_VALUE[v]); c++) begin
            rows[k][c] = data_r[k*int'(M_VALUE[v])+c];
            rows_reversed[k][int'(M_VALUE[v])-1-c] = data_r[k*int'(M_VALUE[v])+c];
          end
        end
      end
    end
  end

  // ROW SYNDROMES
  always_comb begin
    o_row_synd = '0;
    for (int k = 0; k < BEAT_ROWS; k++) begin
      for (int c = 1; c < M_MAX; c++) begin
        if (rows_reversed[k][c]) begin
          for (int s = 0; s < NUM_S; s++) begin
            o_row_synd[k][s*GF_M+:GF_M] = o_row_synd[k][s*GF_M+:GF_M] ^ GF_M'(POW[s][c-1]);
          end
        end
      end
      o_row_synd[k][SYND_BITS-1] = ^rows_reversed[k];
    end
  end

  // ROUTING TO INDEX UNITS
  logic [M_MAX-1:0] row_start;

  always_comb begin
    row_start = '0;
    row_start[row_r] = valid_r;
  end

  always_comb begin
    o_row_hit = '0;
    for (int j = 0; j < M_MAX; j++) begin
      for (int k = 0; k < BEAT_ROWS; k++) begin
        if (j >= k) o_row_hit[j][k] = row_start[j-k] & rows_present[k];
        o_column_bits[j][k] = rows[k][j];
      end
    end
  end

  assign o_valid       = valid_r;
  assign o_slot        = slot_r;
  assign o_next_slot   = next_slot_r;
  assign o_first       = first_r;
  assign o_chain_start = chain_start_r;
  assign o_column_coef = column_coef_r;

endmodule
