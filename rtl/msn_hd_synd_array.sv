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
    input logic [    M_MAX-1:0][BEAT_ROWS-1:0]           i_column_bits,
    input logic [BEAT_ROWS-1:0][    NUM_S-1:0][GF_M-1:0] i_column_coef,

    // COMMIT
    input logic [GROUPS-1:0]                          i_own_group,
    input logic [     E-1:0][SYND_BITS-1:0]           i_own_synd,
    input logic [ M_MAX-1:0][        E-1:0]           i_cross_row_hits,
    input logic [ M_MAX-1:0][        E-1:0]           i_cross_column_hits,
    input logic [     E-1:0]                          i_cross_column_enable,  // hits counted in S_k
    input logic [ NUM_S-1:0][     GF_M-1:0][GF_M-1:0] i_cross_row_scale,      // scale * alpha^i
    input logic [ NUM_S-1:0][     GF_M-1:0][GF_M-1:0] i_cross_column_scale,

    output logic [SLOTS-1:0][SYND_BITS-1:0] o_synd[M_MAX]
);

  // CROSSING MAP
  // A fixed map of the engine hit vector, then the per-slot scale as a matrix.
  function automatic logic [SYND_BITS-1:0] cross_contrib(
      logic [E-1:0] hits, logic [E-1:0] power_enable, logic [NUM_S-1:0][GF_M-1:0][GF_M-1:0] scale);
    logic [NUM_S-1:0][GF_M-1:0] mapped;
    logic [SYND_BITS-1:0] result;
    mapped = '0;
    for (int s = 0; s < NUM_S; s++) begin
      for (int e = 0; e < E; e++) begin
        if (hits[e] && power_enable[e]) mapped[s] = mapped[s] ^ HIT_MAP[s][e];
      end
    end
    result = '0;
    for (int s = 0; s < NUM_S; s++) begin
      for (int i = 0; i < GF_M; i++) begin
        if (mapped[s][i]) result[s*GF_M+:GF_M] = result[s*GF_M+:GF_M] ^ scale[s][i];
      end
    end
    result[SYND_BITS-1] = ^hits;
    return result;
  endfunction

  // INDEX UNITS
  // Index j takes its own term from engine j mod E when the slot's group is j / E.
  logic [SLOTS-1:0][SYND_BITS-1:0] synd_r  [M_MAX];
  logic [SLOTS-1:0][SYND_BITS-1:0] synd_nxt[M_MAX];

  always_comb begin
    logic [SYND_BITS-1:0] row_contrib;
    logic [SYND_BITS-1:0] column_contrib;
    logic [SYND_BITS-1:0] cross_row_contrib;
    logic [SYND_BITS-1:0] cross_column_contrib;
    logic [SYND_BITS-1:0] own_contrib;
    for (int j = 0; j < M_MAX; j++) begin
      row_contrib = '0;
      column_contrib = '0;
      for (int k = 0; k < BEAT_ROWS; k++) begin
        if (i_row_hit[j][k]) row_contrib = row_contrib ^ i_row_synd[k];
        if (i_column_bits[j][k]) column_contrib = column_contrib ^ {1'b1, i_column_coef[k]};
      end
      own_contrib = i_own_group[j/E] ? i_own_synd[j%E] : '0;
      cross_row_contrib = cross_contrib(i_cross_row_hits[j], '1, i_cross_row_scale);
      cross_column_contrib =
          cross_contrib(i_cross_column_hits[j], i_cross_column_enable, i_cross_column_scale);

      for (int p = 0; p < SLOTS; p++) begin
        synd_nxt[j][p] = i_clear[p] ? '0 : synd_r[j][p];
        if (i_row_sel[p]) synd_nxt[j][p] = synd_nxt[j][p] ^ row_contrib;
        if (i_column_sel[p]) synd_nxt[j][p] = synd_nxt[j][p] ^ column_contrib;
        if (i_own_sel[p]) synd_nxt[j][p] = synd_nxt[j][p] ^ own_contrib;
        if (i_cross_row_sel[p]) synd_nxt[j][p] = synd_nxt[j][p] ^ cross_row_contrib;
        if (i_cross_column_sel[p]) synd_nxt[j][p] = synd_nxt[j][p] ^ cross_column_contrib;
      end
    end
  end

  // The store has no reset because a slot is cleared by the first beat that opens its pair.
  always_ff @(posedge i_clk) begin
    synd_r <= synd_nxt;
  end

  assign o_synd = synd_r;

endmodule
