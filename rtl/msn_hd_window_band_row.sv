// One row of both flip band buffers, with the plane data that lands in it.
module msn_hd_window_band_row #(
    parameter  int M_MAX       = 512,
    parameter  int E           = 64,
    localparam int TILE_W      = 64,
    localparam int TILES       = M_MAX / TILE_W,
    localparam int LINES       = 2 * TILE_W,
    localparam int HALF_LINES  = LINES / 2,
    localparam int FILL_GROUPS = LINES / E,
    localparam int HALF_GROUPS = FILL_GROUPS / 2,
    localparam int GROUPS      = M_MAX / LINES,
    localparam int BAND_W      = $clog2(TILES)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,      // assertions only
    input  logic [            1:0]             i_clear,
    input  logic                               i_land_buf,
    input  logic [     BAND_W-1:0]             i_land_band,
    input  logic [FILL_GROUPS-1:0][GROUPS-1:0] i_col_hit,
    input  logic [            1:0]             i_row_land,   // by half
    input  logic [      LINES-1:0][ TILES-1:0] i_col_bits,   // this bit of every tile
    input  logic [            1:0][ M_MAX-1:0] i_row_rd,     // this line of each half
    output logic [            1:0][ M_MAX-1:0] o_band
);

  // CONTRIBUTIONS
  // Column chunk q of the row comes from half q mod 2 at group q / 2.
  logic [      1:0][HALF_LINES-1:0] col_bits;
  logic [M_MAX-1:0]                 col_row;
  logic [M_MAX-1:0]                 row_row;

  always_comb begin
    for (int l = 0; l < LINES; l++)
    col_bits[l/HALF_LINES][l%HALF_LINES] = i_col_bits[l][i_land_band];
  end

  always_comb begin
    for (int q = 0; q < TILES; q++) begin
      for (int k = 0; k < HALF_GROUPS; k++) begin
        col_row[q*TILE_W+k*E+:E] = col_bits[q%2][k*E+:E] & {E{i_col_hit[(q%2)*HALF_GROUPS+k][q/2]}};
      end
    end
    row_row = '0;
    for (int h = 0; h < 2; h++) begin
      row_row ^= i_row_rd[h] & {M_MAX{i_row_land[h]}};
    end
  end

  // BUFFERS
  // Data, not control: a buffer is cleared at block start and at release, before it is filled.
  logic [1:0][M_MAX-1:0] band_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (i_clear[b]) begin
        band_r[b] <= '0;
      end else if (i_land_buf == 1'(b)) begin
        band_r[b] <= band_r[b] ^ col_row ^ row_row;
      end
    end
  end

  assign o_band = band_r;

  // ASSERTIONS
  // A band takes its rows from one half, so both halves never land together.
`ifndef SYNTHESIS
  row_land_half_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_row_land))
  else $error("rows of both halves landed in one cycle");

  for (genvar g = 0; g < FILL_GROUPS; g++) begin : g_check
    col_hit_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_col_hit[g]))
    else $error("line group %0d landed two column chunks in one cycle", g);
  end
`endif

endmodule
