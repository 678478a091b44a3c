// Stored syndromes of one group of E index units, with their ingest and commit terms.
module msn_hd_synd_group
  import msn_hd_synd_pkg::*;
#(
    parameter  int GF_M      = 10,
    parameter  int GF_POLY   = 'h409,
    parameter  int NUM_S     = 4,
    parameter  int E         = 64,
    parameter  int SLOTS     = 9,
    parameter  int BEAT_ROWS = 8,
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
    input logic [        E-1:0][BEAT_ROWS-1:0]           i_row_hit,
    input logic [BEAT_ROWS-1:0][SYND_BITS-1:0]           i_row_synd,
    input logic [BEAT_ROWS-1:0][        E-1:0]           i_column_bits,
    input logic [BEAT_ROWS-1:0][    NUM_S-1:0][GF_M-1:0] i_column_coef,

    // COMMIT
    input logic i_own_valid,  // slot is in this group
    input logic [E-1:0][SYND_BITS-1:0] i_own_synd,
    input logic [E-1:0][E-1:0] i_cross_row_hits,  // engine, then unit
    input logic [E-1:0][E-1:0] i_cross_column_hits,
    input logic [E-1:0] i_cross_column_enable,  // hits counted in S_k
    input logic [NUM_S-1:0][GF_M-1:0][GF_M-1:0] i_cross_row_scale,  // scale * alpha^i
    input logic [NUM_S-1:0][GF_M-1:0][GF_M-1:0] i_cross_column_scale,

    output logic [E-1:0][SLOTS-1:0][SYND_BITS-1:0] o_synd
);

  // HIT MASKS
  // Bit i of a mapped sum is the parity of the hits whose engine term alpha^(-k*e) has bit i set.
  typedef logic [NUM_S-1:0][GF_M-1:0][E-1:0] hit_mask_t;

  function automatic hit_mask_t hit_masks();
    hit_mask_t masks;
    synd_gf_table_t table_inv;
    for (int s = 0; s < NUM_S; s++) begin
      table_inv = synd_pow_table(GF_M, GF_POLY, -(2 * s + 1));
      for (int i = 0; i < GF_M; i++) begin
        for (int e = 0; e < E; e++) masks[s][i][e] = table_inv[e][i];
      end
    end
    return masks;
  endfunction

  localparam hit_mask_t HIT_MASK = hit_masks();

  // INGEST TERMS
  // Each index unit sums the terms of the beat rows as a chain with one stage per row.
  for (genvar k = 0; k < BEAT_ROWS; k++) begin : g_beat_row
    logic [        E-1:0][SYND_BITS-1:0] row_sum;
    logic [        E-1:0][SYND_BITS-1:0] column_sum;
    logic [SYND_BITS-1:0]                column_word;

    assign column_word = {1'b1, i_column_coef[k]};

    if (k == 0) begin : g_first
      always_comb begin
        for (int u = 0; u < E; u++) begin
          row_sum[u] = i_row_synd[k] & {SYND_BITS{i_row_hit[u][k]}};
          column_sum[u] = column_word & {SYND_BITS{i_column_bits[k][u]}};
        end
      end
    end else begin : g_next
      always_comb begin
        for (int u = 0; u < E; u++) begin
          row_sum[u] = g_beat_row[k-1].row_sum[u] ^ (i_row_synd[k] & {SYND_BITS{i_row_hit[u][k]}});
          column_sum[u] =
              g_beat_row[k-1].column_sum[u] ^ (column_word & {SYND_BITS{i_column_bits[k][u]}});
        end
      end
    end
  end

  // OWN TERMS
  // Unit u takes its own term from engine u when the slot's group is this one.
  logic [E-1:0][SYND_BITS-1:0] own_contrib;

  assign own_contrib = i_own_synd & {(E * SYND_BITS) {i_own_valid}};

  // CROSSING TERMS
  // The crossing terms are built one syndrome bit at a time, as vectors over the units.
  logic [E-1:0][E-1:0] column_units;
  logic [SYND_BITS-1:0][E-1:0] cross_row_terms;
  logic [SYND_BITS-1:0][E-1:0] cross_column_terms;
  logic [NUM_S-1:0][GF_M-1:0][E-1:0] row_mapped;
  logic [NUM_S-1:0][GF_M-1:0][E-1:0] column_mapped;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      column_units[e] = i_cross_column_hits[e] & {E{i_cross_column_enable[e]}};
    end
  end

  for (genvar s = 0; s < NUM_S; s++) begin : g_synd
    for (genvar i = 0; i < GF_M; i++) begin : g_bit
      logic [E-1:0] row_map;
      logic [E-1:0] column_map;
      logic [E-1:0] row_term;
      logic [E-1:0] column_term;

      always_comb begin
        row_map = '0;
        column_map = '0;
        for (int e = 0; e < E; e++) begin
          row_map ^= i_cross_row_hits[e] & {E{HIT_MASK[s][i][e]}};
          column_map ^= column_units[e] & {E{HIT_MASK[s][i][e]}};
        end
      end

      assign row_mapped[s][i] = row_map;
      assign column_mapped[s][i] = column_map;

      always_comb begin
        row_term = '0;
        column_term = '0;
        for (int b = 0; b < GF_M; b++) begin
          row_term ^= row_mapped[s][b] & {E{i_cross_row_scale[s][b][i]}};
          column_term ^= column_mapped[s][b] & {E{i_cross_column_scale[s][b][i]}};
        end
      end

      assign cross_row_terms[s*GF_M+i] = row_term;
      assign cross_column_terms[s*GF_M+i] = column_term;
    end
  end

  // The parity counts every hit, also the ones left out of S_k.
  always_comb begin
    cross_row_terms[SYND_BITS-1] = '0;
    cross_column_terms[SYND_BITS-1] = '0;
    for (int e = 0; e < E; e++) begin
      cross_row_terms[SYND_BITS-1] ^= i_cross_row_hits[e];
      cross_column_terms[SYND_BITS-1] ^= i_cross_column_hits[e];
    end
  end

  logic [E-1:0][SYND_BITS-1:0] cross_row_contrib;
  logic [E-1:0][SYND_BITS-1:0] cross_column_contrib;

  always_comb begin
    for (int u = 0; u < E; u++) begin
      for (int b = 0; b < SYND_BITS; b++) begin
        cross_row_contrib[u][b] = cross_row_terms[b][u];
        cross_column_contrib[u][b] = cross_column_terms[b][u];
      end
    end
  end

  // SLOT UPDATES
  // The store has no reset because a slot is cleared by the first beat that opens its pair.
  logic [E-1:0][SYND_BITS-1:0] row_contrib;
  logic [E-1:0][SYND_BITS-1:0] column_contrib;

  assign row_contrib = g_beat_row[BEAT_ROWS-1].row_sum;
  assign column_contrib = g_beat_row[BEAT_ROWS-1].column_sum;

  for (genvar p = 0; p < SLOTS; p++) begin : g_slot
    logic [E-1:0][SYND_BITS-1:0] synd_r;
    logic [E-1:0][SYND_BITS-1:0] synd_nxt;

    always_comb begin
      for (int u = 0; u < E; u++) begin
        synd_nxt[u] = (synd_r[u] & {SYND_BITS{!i_clear[p]}})
                    ^ (row_contrib[u] & {SYND_BITS{i_row_sel[p]}})
                    ^ (column_contrib[u] & {SYND_BITS{i_column_sel[p]}})
                    ^ (own_contrib[u] & {SYND_BITS{i_own_sel[p]}})
                    ^ (cross_row_contrib[u] & {SYND_BITS{i_cross_row_sel[p]}})
                    ^ (cross_column_contrib[u] & {SYND_BITS{i_cross_column_sel[p]}});
      end
    end

    always_ff @(posedge i_clk) begin
      synd_r <= synd_nxt;
    end

    always_comb begin
      for (int u = 0; u < E; u++) o_synd[u][p] = synd_r[u];
    end
  end

endmodule
