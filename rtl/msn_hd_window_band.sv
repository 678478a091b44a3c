// Double-buffered flip band of 64 rows, filled from both flip planes in cycles commits leave free.
module msn_hd_window_band
  import msn_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // The package holds the product value; the parameter lets a reduced build override it.
    parameter  int M_MAX        = 512,
    // verilator lint_on VARHIDDEN
    parameter  int E            = 64,
    parameter  int SLOTS        = 9,
    localparam int TILE_W       = 64,
    localparam int TILES        = M_MAX / TILE_W,
    localparam int LINES        = 2 * TILE_W,
    localparam int FILL_GROUPS  = LINES / E,
    localparam int FILL_GROUP_W = $clog2(FILL_GROUPS),
    localparam int GROUPS       = M_MAX / LINES,
    localparam int ADDR_W       = $clog2(SLOTS * GROUPS),
    localparam int GROUP_W      = $clog2(GROUPS),
    localparam int SLOT_ID_W    = $clog2(SLOTS),
    localparam int BAND_W       = $clog2(TILES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic [SLOT_ID_W-1:0] i_slot,
    input m_sel_e i_m_sel,
    input logic i_commit_busy,  // commit read this cycle
    input logic [FILL_GROUP_W-1:0] i_commit_group,
    input logic [1:0] i_release,
    input logic [LINES-1:0][M_MAX-1:0] i_row_rd,
    input logic [LINES-1:0][TILES-1:0][TILE_W-1:0] i_col_rd,
    output logic [FILL_GROUPS-1:0] o_row_fill_en,
    output logic [FILL_GROUPS-1:0][ADDR_W-1:0] o_row_fill_addr,
    output logic [TILES-1:0] o_row_fill_tile_en,
    output logic [FILL_GROUPS-1:0] o_col_fill_en,
    output logic [FILL_GROUPS-1:0][ADDR_W-1:0] o_col_fill_addr,
    output logic [TILES-1:0] o_col_fill_tile_en,
    output logic [1:0] o_ready,
    output logic [1:0][BAND_W-1:0] o_band_index,
    output logic [1:0][TILE_W-1:0][M_MAX-1:0] o_band
);

  localparam int OP_W = GROUP_W + 1;
  localparam int BAND_COUNT_W = BAND_W + 1;
  localparam int HALF_LINES = LINES / 2;
  localparam int HALF_GROUPS = FILL_GROUPS / 2;
  localparam logic [FILL_GROUPS-1:0] UPPER_GROUPS = {{HALF_GROUPS{1'b1}}, {HALF_GROUPS{1'b0}}};

  // BLOCK STATE
  logic                              active_r;
  logic [   SLOT_ID_W-1:0]           slot_r;
  logic [BAND_COUNT_W-1:0]           bands_r;
  logic [             1:0][OP_W-1:0] col_target_r;
  logic [BAND_COUNT_W-1:0]           bands;

  assign bands = BAND_COUNT_W'(mode_m(i_m_sel) >> $clog2(TILE_W));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      slot_r <= '0;
      bands_r <= '0;
      col_target_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      slot_r <= i_slot;
      bands_r <= bands;
      col_target_r[0] <= OP_W'((bands + 1'b1) >> 1);
      col_target_r[1] <= OP_W'(bands >> 1);
    end
  end

  // FILL OPERATIONS
  // Every line group keeps its own count, so a commit holds back only the E lines it reads.
  logic [BAND_COUNT_W-1:0]             fill_band_r;
  logic [             1:0]             full_r;
  logic [             1:0]             ready_r;
  logic [             1:0][BAND_W-1:0] band_index_r;
  logic [ FILL_GROUPS-1:0][  OP_W-1:0] col_count_r;
  logic [ FILL_GROUPS-1:0][  OP_W-1:0] col_count_nxt;
  logic [ FILL_GROUPS-1:0]             row_done_r;
  logic [ FILL_GROUPS-1:0]             group_free;
  logic [ FILL_GROUPS-1:0]             col_issue;
  logic [ FILL_GROUPS-1:0]             row_issue;
  logic [ FILL_GROUPS-1:0]             group_done;
  logic                                fill_buf;
  logic                                can_fill;
  logic                                fill_done;
  logic [             1:0]             clear;

  // A buffer can take reads in the cycle its release is issued, because they land after the clear.
  assign fill_buf = fill_band_r[0];
  assign clear = i_start ? 2'b11 : i_release;
  assign can_fill = active_r && (fill_band_r < bands_r) &&
      (!full_r[fill_buf] || i_release[fill_buf]);

  always_comb begin
    for (int g = 0; g < FILL_GROUPS; g++) begin
      group_free[g] = !(i_commit_busy && (i_commit_group == FILL_GROUP_W'(g)));
      col_issue[g] = can_fill && group_free[g] && (col_count_r[g] < col_target_r[UPPER_GROUPS[g]]);
      row_issue[g] = can_fill && group_free[g] && !row_done_r[g];
      col_count_nxt[g] = col_count_r[g] + OP_W'(col_issue[g]);
      group_done[g] = (col_count_nxt[g] == col_target_r[UPPER_GROUPS[g]]) &&
          (row_done_r[g] || row_issue[g]);
    end
    fill_done = can_fill && (&group_done);
  end

  // READ REQUESTS
  always_comb begin
    for (int g = 0; g < FILL_GROUPS; g++) begin
      o_col_fill_en[g]   = col_issue[g];
      o_row_fill_en[g]   = row_issue[g];
      o_col_fill_addr[g] = {slot_r, GROUP_W'(col_count_r[g])};
      o_row_fill_addr[g] = {slot_r, GROUP_W'(fill_band_r >> 1)};
    end
    for (int t = 0; t < TILES; t++) begin
      o_col_fill_tile_en[t] = (fill_band_r == BAND_COUNT_W'(t));
      o_row_fill_tile_en[t] = (BAND_COUNT_W'(t) < bands_r);
    end
  end

  // Band i reads its rows from half i mod 2, so only the groups of that half start with a row read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_band_r <= '0;
      full_r <= '0;
      col_count_r <= '0;
      row_done_r <= UPPER_GROUPS;
      band_index_r <= '0;
    end else if (i_start) begin
      fill_band_r <= '0;
      full_r <= '0;
      col_count_r <= '0;
      row_done_r <= UPPER_GROUPS;
    end else begin
      full_r <= full_r & ~clear;
      if (fill_done) begin
        fill_band_r <= fill_band_r + 1'b1;
        full_r[fill_buf] <= 1'b1;
        band_index_r[fill_buf] <= BAND_W'(fill_band_r);
        col_count_r <= '0;
        row_done_r <= fill_buf ? UPPER_GROUPS : ~UPPER_GROUPS;
      end else begin
        col_count_r <= col_count_nxt;
        row_done_r  <= row_done_r | row_issue;
      end
    end
  end

  // LANDING PIPELINE
  // Plane data is registered twice, so an operation lands in the band two cycles after its read.
  logic [FILL_GROUPS-1:0]              col_land_r;
  logic [FILL_GROUPS-1:0]              col_land_rr;
  logic [FILL_GROUPS-1:0]              row_land_r;
  logic [FILL_GROUPS-1:0]              row_land_rr;
  logic [FILL_GROUPS-1:0][GROUP_W-1:0] col_chunk_r;
  logic [FILL_GROUPS-1:0][GROUP_W-1:0] col_chunk_rr;
  logic                                land_buf_r;
  logic                                land_buf_rr;
  logic [     BAND_W-1:0]              land_band_r;
  logic [     BAND_W-1:0]              land_band_rr;
  logic                                done_r;
  logic                                done_rr;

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
    for (int g = 0; g < FILL_GROUPS; g++) col_chunk_r[g] <= GROUP_W'(col_count_r[g]);
    col_chunk_rr <= col_chunk_r;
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

  // BAND ROWS
  // Band row y is line y of the half that holds the band's rows.
  logic [FILL_GROUPS-1:0][GROUPS-1:0] col_hit;

  always_comb begin
    for (int g = 0; g < FILL_GROUPS; g++) begin
      for (int a = 0; a < GROUPS; a++) begin
        col_hit[g][a] = col_land_rr[g] && (col_chunk_rr[g] == GROUP_W'(a));
      end
    end
  end

  for (genvar y = 0; y < TILE_W; y++) begin : g_band_row
    logic [LINES-1:0][TILES-1:0] col_bits;
    logic [      1:0]            row_land;
    logic [      1:0][M_MAX-1:0] row_rd;
    logic [      1:0][M_MAX-1:0] band;

    always_comb begin
      for (int l = 0; l < LINES; l++) begin
        for (int t = 0; t < TILES; t++) col_bits[l][t] = i_col_rd[l][t][y];
      end
      for (int h = 0; h < 2; h++) begin
        row_land[h] = row_land_rr[(h*HALF_LINES+y)/E];
        row_rd[h]   = i_row_rd[h*HALF_LINES+y];
      end
    end

    msn_hd_window_band_row #(
        .M_MAX(M_MAX),
        .E    (E)
    ) u_row (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (clear),
        .i_land_buf (land_buf_rr),
        .i_land_band(land_band_rr),
        .i_col_hit  (col_hit),
        .i_row_land (row_land),
        .i_col_bits (col_bits),
        .i_row_rd   (row_rd),
        .o_band     (band)
    );

    for (genvar b = 0; b < 2; b++) begin : g_buf
      assign o_band[b][y] = band[b];
    end
  end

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

  fill_group_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((col_issue | row_issue) & ~group_free) == '0)
  else $error("band fill read in the line group a commit reads");

  fill_buffer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (col_issue | row_issue) != '0 |-> !ready_r[fill_buf] || i_release[fill_buf])
  else $error("band fill read for buffer %0d while it holds a band", fill_buf);
`endif

endmodule
