// Double-buffered flip band of 64 rows, filled from both flip planes in the cycles commits leave free.
module msn_hd_window_band
  import msn_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // The package holds the product value; the parameter lets a reduced build override it.
    parameter  int M_MAX       = 512,
    // verilator lint_on VARHIDDEN
    parameter  int E           = 64,
    parameter  int SLOTS       = 9,
    localparam int TILE_W      = 64,
    localparam int TILES       = M_MAX / TILE_W,
    localparam int LINES       = 2 * E,
    localparam int GROUPS      = M_MAX / LINES,
    localparam int ADDR_W      = $clog2(SLOTS * GROUPS),
    localparam int GROUP_W     = $clog2(GROUPS),
    localparam int SLOT_ID_W   = $clog2(SLOTS),
    localparam int BAND_W      = $clog2(TILES),
    localparam int ROW_SETS    = TILE_W / E,
    localparam int CHUNK_W     = (ROW_SETS > 1) ? $clog2(ROW_SETS) : 1,
    localparam int COL_CHUNKS  = M_MAX / E,
    localparam int COL_CHUNK_W = $clog2(COL_CHUNKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic [SLOT_ID_W-1:0] i_slot,
    input m_sel_e i_m_sel,
    input logic i_commit_busy,  // commit read this cycle
    input logic i_commit_half,
    input logic [1:0] i_release,
    input logic [LINES-1:0][M_MAX-1:0] i_row_rd,
    input logic [LINES-1:0][TILES-1:0][TILE_W-1:0] i_col_rd,
    output logic [1:0] o_row_fill_en,
    output logic [1:0][ADDR_W-1:0] o_row_fill_addr,
    output logic [TILES-1:0] o_row_fill_tile_en,
    output logic [1:0] o_col_fill_en,
    output logic [1:0][ADDR_W-1:0] o_col_fill_addr,
    output logic [TILES-1:0] o_col_fill_tile_en,
    output logic [1:0] o_ready,
    output logic [1:0][BAND_W-1:0] o_band_index,
    output logic [1:0][TILE_W-1:0][M_MAX-1:0] o_band
);

  localparam int OP_W = GROUP_W + 1;
  localparam int BAND_COUNT_W = BAND_W + 1;
  localparam int E_LOG = $clog2(E);
  localparam int HALF_SETS_LOG = (ROW_SETS > 1) ? $clog2(ROW_SETS / 2) : 0;

  // BLOCK STATE
  logic                              active_r;
  logic [   SLOT_ID_W-1:0]           slot_r;
  logic [BAND_COUNT_W-1:0]           bands_r;
  logic [             1:0][OP_W-1:0] col_target_r;
  logic [           M_W:0]           col_sets;

  assign col_sets = (M_W + 1)'(mode_m(i_m_sel) >> E_LOG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      slot_r <= '0;
      bands_r <= '0;
      col_target_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      slot_r <= i_slot;
      bands_r <= BAND_COUNT_W'(mode_m(i_m_sel) >> $clog2(TILE_W));
      col_target_r[0] <= OP_W'((col_sets + 1'b1) >> 1);
      col_target_r[1] <= OP_W'(col_sets >> 1);
    end
  end

  // FILL OPERATIONS
  logic [BAND_COUNT_W-1:0]             fill_band_r;
  logic                                filling_r;
  logic [             1:0][  OP_W-1:0] col_count_r;
  logic [             1:0][  OP_W-1:0] row_count_r;
  logic [             1:0][  OP_W-1:0] col_count_nxt;
  logic [             1:0][  OP_W-1:0] row_count_nxt;
  logic [             1:0][  OP_W-1:0] row_target;
  logic [             1:0]             full_r;
  logic [             1:0]             ready_r;
  logic [             1:0][BAND_W-1:0] band_index_r;
  logic [             1:0]             free;
  logic [             1:0]             col_issue;
  logic [             1:0]             row_issue;
  logic                                fill_buf;
  logic                                start_fill;
  logic                                fill_done;
  logic [             1:0]             clear;

  assign fill_buf = fill_band_r[0];
  assign clear = i_start ? 2'b11 : i_release;
  assign start_fill = active_r && !filling_r && (fill_band_r < bands_r) && !full_r[fill_buf];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      free[h] = !(i_commit_busy && (i_commit_half == 1'(h)));
      if (ROW_SETS == 1) begin
        row_target[h] = OP_W'(fill_band_r[0] == 1'(h));
      end else begin
        row_target[h] = OP_W'(ROW_SETS / 2);
      end
      col_issue[h] = filling_r && (col_count_r[h] < col_target_r[h]) && free[h];
      row_issue[h] = filling_r && (row_count_r[h] < row_target[h]) && free[h];
      col_count_nxt[h] = col_count_r[h] + OP_W'(col_issue[h]);
      row_count_nxt[h] = row_count_r[h] + OP_W'(row_issue[h]);
    end
    fill_done = filling_r && (col_count_nxt == col_target_r) && (row_count_nxt == row_target);
  end

  // READ REQUESTS
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      o_col_fill_en[h]   = col_issue[h];
      o_row_fill_en[h]   = row_issue[h];
      o_col_fill_addr[h] = {slot_r, GROUP_W'(col_count_r[h])};
      if (ROW_SETS == 1) begin
        o_row_fill_addr[h] = {slot_r, GROUP_W'(fill_band_r >> 1)};
      end else begin
        o_row_fill_addr[h] = {
          slot_r, GROUP_W'(GROUP_W'(fill_band_r) << HALF_SETS_LOG) + GROUP_W'(row_count_r[h])
        };
      end
    end
    for (int t = 0; t < TILES; t++) begin
      o_col_fill_tile_en[t] = (fill_band_r == BAND_COUNT_W'(t));
      o_row_fill_tile_en[t] = (BAND_COUNT_W'(t) < bands_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_band_r <= '0;
      filling_r <= 1'b0;
      col_count_r <= '0;
      row_count_r <= '0;
      full_r <= '0;
      band_index_r <= '0;
    end else if (i_start) begin
      fill_band_r <= '0;
      filling_r <= 1'b0;
      col_count_r <= '0;
      row_count_r <= '0;
      full_r <= '0;
    end else begin
      col_count_r <= col_count_nxt;
      row_count_r <= row_count_nxt;
      full_r <= full_r & ~clear;
      if (start_fill) begin
        filling_r <= 1'b1;
        col_count_r <= '0;
        row_count_r <= '0;
        full_r[fill_buf] <= 1'b1;
        band_index_r[fill_buf] <= BAND_W'(fill_band_r);
      end else if (fill_done) begin
        filling_r   <= 1'b0;
        fill_band_r <= fill_band_r + 1'b1;
      end
    end
  end

  // LANDING PIPELINE
  // Plane data is registered twice, so an operation lands in the band two cycles after its read.
  logic [       1:0]                  col_land_r;
  logic [       1:0]                  col_land_rr;
  logic [       1:0]                  row_land_r;
  logic [       1:0]                  row_land_rr;
  logic [       1:0][COL_CHUNK_W-1:0] col_chunk_r;
  logic [       1:0][COL_CHUNK_W-1:0] col_chunk_rr;
  logic [       1:0][    CHUNK_W-1:0] row_chunk_r;
  logic [       1:0][    CHUNK_W-1:0] row_chunk_rr;
  logic                               land_buf_r;
  logic                               land_buf_rr;
  logic [BAND_W-1:0]                  land_band_r;
  logic [BAND_W-1:0]                  land_band_rr;
  logic                               done_r;
  logic                               done_rr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_land_r <= '0;
      col_land_rr <= '0;
      row_land_r <= '0;
      row_land_rr <= '0;
      done_r <= 1'b0;
      done_rr <= 1'b0;
    end else begin
      col_land_r <= col_issue;
      col_land_rr <= col_land_r;
      row_land_r <= row_issue;
      row_land_rr <= row_land_r;
      done_r <= fill_done && !i_start;
      done_rr <= done_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      col_chunk_r[h] <= COL_CHUNK_W'({col_count_r[h], 1'(h)});
      row_chunk_r[h] <= (ROW_SETS == 1) ? '0 : CHUNK_W'({row_count_r[h], 1'(h)});
    end
    col_chunk_rr <= col_chunk_r;
    row_chunk_rr <= row_chunk_r;
    land_buf_r   <= fill_buf;
    land_buf_rr  <= land_buf_r;
    land_band_r  <= BAND_W'(fill_band_r);
    land_band_rr <= land_band_r;
  end

  // READY FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (clear[b]) begin
          ready_r[b] <= 1'b0;
        end else if (done_rr && (land_buf_rr == 1'(b))) begin
          ready_r[b] <= 1'b1;
        end
      end
    end
  end

  assign o_ready = ready_r;
  assign o_band_index = band_index_r;

  // BAND CONTRIBUTIONS
  logic [1:0][TILE_W-1:0][E-1:0] col_transposed;
  logic [TILE_W-1:0][M_MAX-1:0] col_rows;
  logic [TILE_W-1:0][M_MAX-1:0] row_rows;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int y = 0; y < TILE_W; y++) begin
        for (int e = 0; e < E; e++) begin
          col_transposed[h][y][e] = i_col_rd[h*E+e][land_band_rr][y];
        end
      end
    end
    for (int y = 0; y < TILE_W; y++) begin
      for (int q = 0; q < COL_CHUNKS; q++) begin
        if (col_land_rr[q%2] && (col_chunk_rr[q%2] == COL_CHUNK_W'(q))) begin
          col_rows[y][q*E+:E] = col_transposed[q%2][y];
        end else begin
          col_rows[y][q*E+:E] = '0;
        end
      end
      row_rows[y] = '0;
      for (int h = 0; h < 2; h++) begin
        if (row_land_rr[h] && (row_chunk_rr[h] == CHUNK_W'(y / E))) begin
          row_rows[y] = row_rows[y] ^ i_row_rd[h*E+(y%E)];
        end
      end
    end
  end

  // BAND BUFFERS
  // Data, not control: a buffer is cleared at block start and at release, before it is filled.
  logic [1:0][TILE_W-1:0][M_MAX-1:0] band_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int y = 0; y < TILE_W; y++) begin
        if (clear[b]) begin
          band_r[b][y] <= '0;
        end else if (land_buf_rr == 1'(b)) begin
          band_r[b][y] <= band_r[b][y] ^ col_rows[y] ^ row_rows[y];
        end
      end
    end
  end

  assign o_band = band_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  release_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_start && (i_release != '0) |-> (i_release & ~ready_r) == '0)
  else $error("band buffer released before it was filled");

  landing_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (col_land_rr != '0 || row_land_rr != '0) |-> !ready_r[land_buf_rr])
  else $error("fill data landed in a buffer already marked ready");

  fill_half_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((col_issue | row_issue) & ~free) == '0)
  else $error("band fill read in the half a commit reads");
`endif

endmodule
