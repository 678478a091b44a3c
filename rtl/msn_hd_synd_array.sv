// Stored syndromes of every component index and pair slot, in groups of E index units.
module msn_hd_synd_array #(
    parameter int GF_M = 10,
    parameter int GF_POLY = 'h409,
    parameter int NUM_S = 4,
    parameter int M_MAX = 512,
    parameter int E = 64,
    parameter int SLOTS = 9,
    parameter int BEAT_ROWS = 8,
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

  // INDEX GROUPS
  // Group g holds units gE to gE + E - 1, so its own terms come from engines 0 to E - 1 in order.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [        E-1:0][BEAT_ROWS-1:0]                row_hit;
    logic [BEAT_ROWS-1:0][        E-1:0]                column_bits;
    logic [        E-1:0][        E-1:0]                cross_row_hits;
    logic [        E-1:0][        E-1:0]                cross_column_hits;
    logic [        E-1:0][    SLOTS-1:0][SYND_BITS-1:0] synd;

    always_comb begin
      for (int u = 0; u < E; u++) row_hit[u] = i_row_hit[g*E+u];
      for (int k = 0; k < BEAT_ROWS; k++) column_bits[k] = i_column_bits[k][g*E+:E];
      for (int e = 0; e < E; e++) begin
        cross_row_hits[e] = i_cross_row_hits[e][g*E+:E];
        cross_column_hits[e] = i_cross_column_hits[e][g*E+:E];
      end
    end

    msn_hd_synd_group #(
        .GF_M     (GF_M),
        .GF_POLY  (GF_POLY),
        .NUM_S    (NUM_S),
        .E        (E),
        .SLOTS    (SLOTS),
        .BEAT_ROWS(BEAT_ROWS)
    ) u_group (
        .i_clk                (i_clk),
        .i_clear              (i_clear),
        .i_row_sel            (i_row_sel),
        .i_column_sel         (i_column_sel),
        .i_own_sel            (i_own_sel),
        .i_cross_row_sel      (i_cross_row_sel),
        .i_cross_column_sel   (i_cross_column_sel),
        .i_row_hit            (row_hit),
        .i_row_synd           (i_row_synd),
        .i_column_bits        (column_bits),
        .i_column_coef        (i_column_coef),
        .i_own_valid          (i_own_group[g]),
        .i_own_synd           (i_own_synd),
        .i_cross_row_hits     (cross_row_hits),
        .i_cross_column_hits  (cross_column_hits),
        .i_cross_column_enable(i_cross_column_enable),
        .i_cross_row_scale    (i_cross_row_scale),
        .i_cross_column_scale (i_cross_column_scale),
        .o_synd               (synd)
    );

    for (genvar u = 0; u < E; u++) begin : g_unit
      assign o_synd[g*E+u] = synd[u];
    end
  end

endmodule
