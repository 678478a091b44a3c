// Stored syndromes of every component index and pair slot, with their one-cycle update.
module msn_hd_synd_array #(
    parameter int GF_M = 10,
    parameter int NUM_S = 4,
    parameter int M_MAX = 512,
    parameter int E = 64,
    parameter int SLOTS = 9,
    parameter int BEAT_ROWS = 8,
    parameter logic [NUM_S-1:0][E-1:0][GF_M-1:0] HIT_MAP = '0,  // alpha^(-k*e) for S_k
    localparam int GROUPS = M_MAX / E,
    localparam int SYND_BITS = GF_M * NUM_S + 1
) (
    input logic i_clk,

    // SLOT SELECTS
    input logic [SLOTS-1:0] i_clear,
    input logic [SLOTS-1:0] i_row_sel,
    input logic [SLOTS-1:0] i_column_sel,
    input logic [SLOTS-1:0] i_own_sel,
    input logic [SLOTS-1:0] i_cross_row_sel,
    input logic [SLOTS-1:0] i_cross_column_sel,

    // INGEST
    input logic [    M_MAX-1:0][BEAT_ROWS-1:0]           i_row_hit,
    input logic [BEAT_ROWS-1:0][SYND_BITS-1:0]           i_row_synd,
    input logic [BEAT_ROWS-1:0][    M_MAX-1:0]           i_column_bits,
    input logic [BEAT_ROWS-1:0][    NUM_S-1:0][GF_M-1:0] i_column_coef,

    // COMMIT
    input logic [GROUPS-1:0]                          i_own_group,
    input logic [     E-1:0][SYND_BITS-1:0]           i_own_synd,
    input logic [     E-1:0][    M_MAX-1:0]           i_cross_row_hits,       // by engine
    input logic [     E-1:0][    M_MAX-1:0]           i_cross_column_hits,
    input logic [     E-1:0]                          i_cross_column_enable,  // hits counted in S_k
    input logic [ NUM_S-1:0][     GF_M-1:0][GF_M-1:0] i_cross_row_scale,      // scale * alpha^i
    input logic [ NUM_S-1:0][     GF_M-1:0][GF_M-1:0] i_cross_column_scale,

    output logic [SLOTS-1:0][SYND_BITS-1:0] o_synd[M_MAX]
);

  // INGEST TERMS
  // Each index unit sums the terms of the beat rows as a chain with one stage per row.
  for (genvar k = 0; k < BEAT_ROWS; k++) begin : g_beat_row
    logic [SYND_BITS-1:0] row_sum     [M_MAX];
    logic [SYND_BITS-1:0] column_sum  [M_MAX];
    logic [SYND_BITS-1:0] column_word;

    assign column_word = {1'b1, i_column_coef[k]};

    if (k == 0) begin : g_first
      always_comb begin
        for (int j = 0; j < M_MAX; j++) begin
          row_sum[j] = i_row_synd[k] & {SYND_BITS{i_row_hit[j][k]}};
          column_sum[j] = column_word & {SYND_BITS{i_column_bits[k][j]}};
        end
      end
    end else begin : g_next
      always_comb begin
        for (int j = 0; j < M_MAX; j++) begin
          row_sum[j] = g_beat_row[k-1].row_sum[j] ^ (i_row_synd[k] & {SYND_BITS{i_row_hit[j][k]}});
          column_sum[j] =
              g_beat_row[k-1].column_sum[j] ^ (column_word & {SYND_BITS{i_column_bits[k][j]}});
        end
      end
    end
  end

  // OWN TERMS
  // Index j takes its own term from engine j mod E when the slot's group is j / E.
  localparam int E_LOG = $clog2(E);

  logic [SYND_BITS-1:0] own_contrib[M_MAX];

  always_comb begin
    for (int j = 0; j < M_MAX; j++) begin
      own_contrib[j] = i_own_synd[j[E_LOG-1:0]] & {SYND_BITS{i_own_group[j>>E_LOG]}};
    end
  end

  // CROSSING MAP
  // Bit i of a mapped sum is the parity of the hits whose engine term has bit i set.
  typedef logic [NUM_S-1:0][GF_M-1:0][E-1:0] hit_mask_t;

  function automatic hit_mask_t hit_masks();
    hit_mask_t masks;
    for (int s = 0; s < NUM_S; s++) begin
      for (int i = 0; i < GF_M; i++) begin
        for (int e = 0; e < E; e++) masks[s][i][e] = HIT_MAP[s][e][i];
      end
    end
    return masks;
  endfunction

  localparam hit_mask_t HIT_MASK = hit_masks();

  // CROSSING TERMS
  // The crossing terms are built one syndrome bit at a time, as vectors over a chunk of index
  // units. Chunks stay at 64 units, because the elaboration check slows down with the square of
  // the cell width.
  localparam int CHUNK = (M_MAX < 64) ? M_MAX : 64;
  localparam int CHUNKS = M_MAX / CHUNK;

  logic [SYND_BITS-1:0][M_MAX-1:0] cross_row_terms;
  logic [SYND_BITS-1:0][M_MAX-1:0] cross_column_terms;

  for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
    logic [E-1:0][CHUNK-1:0] row_units;
    logic [E-1:0][CHUNK-1:0] column_units;
    logic [NUM_S-1:0][GF_M-1:0][CHUNK-1:0] row_mapped;
    logic [NUM_S-1:0][GF_M-1:0][CHUNK-1:0] column_mapped;

    always_comb begin
      for (int e = 0; e < E; e++) begin
        row_units[e] = i_cross_row_hits[e][c*CHUNK+:CHUNK];
        column_units[e] = i_cross_column_hits[e][c*CHUNK+:CHUNK] & {CHUNK{i_cross_column_enable[e]}};
      end
    end

    for (genvar s = 0; s < NUM_S; s++) begin : g_synd
      for (genvar i = 0; i < GF_M; i++) begin : g_bit
        logic [CHUNK-1:0] row_map;
        logic [CHUNK-1:0] column_map;
        logic [CHUNK-1:0] row_term;
        logic [CHUNK-1:0] column_term;

        always_comb begin
          row_map = '0;
          column_map = '0;
          for (int e = 0; e < E; e++) begin
            row_map ^= row_units[e] & {CHUNK{HIT_MASK[s][i][e]}};
            column_map ^= column_units[e] & {CHUNK{HIT_MASK[s][i][e]}};
          end
        end

        assign row_mapped[s][i] = row_map;
        assign column_mapped[s][i] = column_map;

        always_comb begin
          row_term = '0;
          column_term = '0;
          for (int b = 0; b < GF_M; b++) begin
            row_term ^= row_mapped[s][b] & {CHUNK{i_cross_row_scale[s][b][i]}};
            column_term ^= column_mapped[s][b] & {CHUNK{i_cross_column_scale[s][b][i]}};
          end
        end

        assign cross_row_terms[s*GF_M+i][c*CHUNK+:CHUNK] = row_term;
        assign cross_column_terms[s*GF_M+i][c*CHUNK+:CHUNK] = column_term;
      end
    end

    // The parity counts every hit, also the ones left out of S_k.
    logic [CHUNK-1:0] row_parity;
    logic [CHUNK-1:0] column_parity;

    always_comb begin
      row_parity = '0;
      column_parity = '0;
      for (int e = 0; e < E; e++) begin
        row_parity ^= i_cross_row_hits[e][c*CHUNK+:CHUNK];
        column_parity ^= i_cross_column_hits[e][c*CHUNK+:CHUNK];
      end
    end

    assign cross_row_terms[SYND_BITS-1][c*CHUNK+:CHUNK] = row_parity;
    assign cross_column_terms[SYND_BITS-1][c*CHUNK+:CHUNK] = column_parity;
  end

  logic [SYND_BITS-1:0] cross_row_contrib   [M_MAX];
  logic [SYND_BITS-1:0] cross_column_contrib[M_MAX];

  for (genvar b = 0; b < SYND_BITS; b++) begin : g_cross_bit
    always_comb begin
      for (int j = 0; j < M_MAX; j++) begin
        cross_row_contrib[j][b] = cross_row_terms[b][j];
        cross_column_contrib[j][b] = cross_column_terms[b][j];
      end
    end
  end

  // SLOT UPDATES
  // The store has no reset because a slot is cleared by the first beat that opens its pair.
  logic [SYND_BITS-1:0] row_contrib   [M_MAX];
  logic [SYND_BITS-1:0] column_contrib[M_MAX];

  assign row_contrib = g_beat_row[BEAT_ROWS-1].row_sum;
  assign column_contrib = g_beat_row[BEAT_ROWS-1].column_sum;

  for (genvar p = 0; p < SLOTS; p++) begin : g_slot
    logic [SYND_BITS-1:0] synd_r  [M_MAX];
    logic [SYND_BITS-1:0] synd_nxt[M_MAX];

    always_comb begin
      for (int j = 0; j < M_MAX; j++) begin
        synd_nxt[j] = (synd_r[j] & {SYND_BITS{!i_clear[p]}})
                    ^ (row_contrib[j] & {SYND_BITS{i_row_sel[p]}})
                    ^ (column_contrib[j] & {SYND_BITS{i_column_sel[p]}})
                    ^ (own_contrib[j] & {SYND_BITS{i_own_sel[p]}})
                    ^ (cross_row_contrib[j] & {SYND_BITS{i_cross_row_sel[p]}})
                    ^ (cross_column_contrib[j] & {SYND_BITS{i_cross_column_sel[p]}});
      end
    end

    always_ff @(posedge i_clk) begin
      synd_r <= synd_nxt;
    end

    always_comb begin
      for (int j = 0; j < M_MAX; j++) o_synd[j][p] = synd_r[j];
    end
  end

endmodule
